// Malaga-TM admission copies and WRED lookup

`include "mtm_defs.vh"

module mtm_admit_copies #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W,
    parameter BUF_W   = `MTM_BUF_W,
    parameter GROUP_W = `MTM_GROUP_W
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       dp_rst,
    input  wire       running,
    input  wire [5:0] phase,
    output wire       init_done,

    input  wire                    hdr_valid,
    output wire                    hdr_ready,
    input  wire [     QUEUE_W-1:0] hdr_queue,
    input  wire                    hdr_mcast,
    input  wire [     GROUP_W-1:0] hdr_group,
    input  wire [`MTM_COLOR_W-1:0] hdr_color,
    input  wire [  `MTM_LEN_W-1:0] hdr_length,
    input  wire                    hdr_policed,
    input  wire [             3:0] hdr_ip_version,
    input  wire [             1:0] hdr_ecn,

    output wire                    e_valid,
    input  wire                    e_take,
    output wire [     QUEUE_W-1:0] e_queue,
    output wire [`MTM_COLOR_W-1:0] e_color,
    output wire [  `MTM_LEN_W-1:0] e_length,
    output wire                    e_first,
    output wire                    e_last,
    output wire                    e_pseudo,
    output wire                    e_policed,
    output wire                    e_capable,
    output wire                    e_rewrite4,
    output wire                    e_rewrite6,

    input wire [        3:0] q_profile,
    input wire [    BUF_W:0] q_level,
    input wire               a_real,
    input wire [QUEUE_W-1:0] a_queue,
    input wire [    BUF_W:0] a_level_new,

    output wire        w_below,
    output wire        w_above,
    output wire        w_select,
    output wire        w_ecn,
    output wire [ 3:0] w_shift,
    input  wire        w_draw,
    input  wire [15:0] lfsr_seed,
    input  wire        lfsr_load,

    input  wire                    host_access,
    input  wire [`MTM_TABLE_W-1:0] host_table,
    input  wire                    host_write,
    input  wire [             3:0] host_field,
    input  wire [             7:0] host_index,
    input  wire [            31:0] host_data,
    output wire [            31:0] host_read
);

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam COLOR_W = `MTM_COLOR_W;
  localparam CNT_W = BUF_W + 1;
  localparam LEVEL_W = 16;
  localparam PRODUCT_W = LEVEL_W + 8;

  // Group and WRED RAM: groups in the lower half, then eight words per profile set,
  // two per color and the shift word in place of a fourth color
  localparam CFG_DEPTH = 512;
  localparam CFG_ADDR_W = 9;
  localparam CFG_W = 32;
  localparam [LEVEL_W-1:0] LEVEL_NEVER = 16'h8000;

  localparam P_ARRIVAL = 0;
  localparam P_OTHER = 1;
  localparam P_CAPTURE = 2;
  localparam P_CHECK = 3;
  localparam P_DECIDE = 4;
  localparam P_COMMIT = 5;

  localparam [3:0] IP_VERSION_4 = 4'd4;
  localparam [3:0] IP_VERSION_6 = 4'd6;
  localparam [LEN_W-1:0] IP4_HEADER = 20;
  localparam [LEN_W-1:0] IP6_HEADER = 40;

  function [BEAM_W-1:0] lowest_beam;
    input [NUM_BEAMS-1:0] mask;
    integer beam;
    begin
      lowest_beam = {BEAM_W{1'b0}};
      for (beam = NUM_BEAMS - 1; beam >= 0; beam = beam - 1) begin
        if (mask[beam]) begin
          lowest_beam = beam[BEAM_W-1:0];
        end
      end
    end
  endfunction

  function [LEVEL_W-1:0] as_level;
    input [CNT_W-1:0] count;
    integer bit_index;
    begin
      as_level = {LEVEL_W{1'b0}};
      for (bit_index = 0; bit_index < CNT_W; bit_index = bit_index + 1) begin
        as_level[bit_index] = count[bit_index];
      end
    end
  endfunction

  function [CFG_ADDR_W-1:0] wred_addr;
    input [3:0] set;
    input [1:0] color;
    input half;
    begin
      wred_addr = {1'b1, 1'b0, set, color, half};
    end
  endfunction

  // Initialize the group and WRED RAM after rst_n only, because it holds settings
  reg cfg_init_active_reg;
  reg [CFG_ADDR_W-1:0] cfg_init_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_init_active_reg <= 1'b1;
      cfg_init_index_reg  <= {CFG_ADDR_W{1'b0}};
    end else if (cfg_init_active_reg) begin
      cfg_init_index_reg <= cfg_init_index_reg + 1'b1;
      if (&cfg_init_index_reg) begin
        cfg_init_active_reg <= 1'b0;
      end
    end
  end

  assign init_done = !cfg_init_active_reg;

  wire local_rst_n = rst_n && !dp_rst;
  wire [CFG_W-1:0] cfg_rdata;

  // Fan-out register: one header, its remaining beams and the next copy
  reg fan_valid_reg;
  reg fan_lookup_reg;
  reg [NUM_BEAMS-1:0] fan_mask_reg;
  reg [QUEUE_W-1:0] fan_queue_reg;
  reg [COLOR_W-1:0] fan_color_reg;
  reg [LEN_W-1:0] fan_length_reg;
  reg fan_first_reg;
  reg fan_pseudo_reg;
  reg fan_policed_reg;
  reg fan_capable_reg;
  reg fan_rewrite4_reg;
  reg fan_rewrite6_reg;

  reg e_valid_reg;

  // Find the next beam and the beams after it a cycle after the mask changes. The
  // mask changes only in the other and capture phases, so these registers are
  // current when the next copy moves, and hdr_ready needs no carry chain.
  reg [BEAM_W-1:0] fan_beam_reg;
  reg [NUM_BEAMS-1:0] fan_rest_reg;
  reg fan_single_reg;

  wire [NUM_BEAMS-1:0] mask_rest = fan_mask_reg & (fan_mask_reg - 1'b1);

  always @(posedge clk) begin
    fan_beam_reg   <= lowest_beam(fan_mask_reg);
    fan_rest_reg   <= mask_rest;
    fan_single_reg <= (mask_rest == {NUM_BEAMS{1'b0}});
  end

  wire [BEAM_W-1:0] fan_beam = fan_beam_reg;
  wire [NUM_BEAMS-1:0] fan_rest = fan_rest_reg;
  wire fan_last = fan_pseudo_reg || fan_single_reg;
  wire fan_move = running && phase[P_OTHER] && fan_valid_reg && !fan_lookup_reg && !e_valid_reg;
  wire fan_free = !fan_valid_reg || (fan_move && fan_last);

  assign hdr_ready = running && phase[P_OTHER] && fan_free;

  wire hdr_take = hdr_valid && hdr_ready;
  wire hdr_lookup = hdr_take && hdr_mcast && !hdr_policed;
  wire [BEAM_W-1:0] hdr_beam = hdr_queue[QUEUE_W-1:CLASS_W];
  wire [NUM_BEAMS-1:0] hdr_beam_bit = {{(NUM_BEAMS - 1) {1'b0}}, 1'b1} << hdr_beam;

  // A packet is ECN-capable only with a whole IP header in its first beat
  wire hdr_ip4 = (hdr_ip_version == IP_VERSION_4) && (hdr_length >= IP4_HEADER);
  wire hdr_ip6 = (hdr_ip_version == IP_VERSION_6) && (hdr_length >= IP6_HEADER);
  wire hdr_ect = (hdr_ecn != 2'b00);
  wire hdr_ce = (hdr_ecn == 2'b11);

  wire lookup_empty = (cfg_rdata[NUM_BEAMS-1:0] == {NUM_BEAMS{1'b0}});

  always @(posedge clk) begin
    if (!local_rst_n) begin
      fan_valid_reg  <= 1'b0;
      fan_lookup_reg <= 1'b0;
    end else begin
      if (hdr_take) begin
        fan_valid_reg  <= 1'b1;
        fan_lookup_reg <= hdr_lookup;
      end else if (fan_move && fan_last) begin
        fan_valid_reg <= 1'b0;
      end
      if (fan_lookup_reg && phase[P_CAPTURE]) begin
        fan_lookup_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (hdr_take) begin
      fan_mask_reg     <= hdr_beam_bit;
      fan_queue_reg    <= hdr_queue;
      fan_color_reg    <= hdr_color;
      fan_length_reg   <= hdr_length;
      fan_first_reg    <= 1'b1;
      fan_pseudo_reg   <= hdr_policed;
      fan_policed_reg  <= hdr_policed;
      fan_capable_reg  <= (hdr_ip4 || hdr_ip6) && hdr_ect;
      fan_rewrite4_reg <= hdr_ip4 && hdr_ect && !hdr_ce;
      fan_rewrite6_reg <= hdr_ip6 && hdr_ect && !hdr_ce;
    end else if (fan_move) begin
      fan_mask_reg  <= fan_rest;
      fan_first_reg <= 1'b0;
    end else if (fan_lookup_reg && phase[P_CAPTURE]) begin
      // An empty group drops as one copy on the TUSER queue. The mask is taken
      // whether empty or not, because a copy that stands for the packet never
      // reads it, and the macro output leaves no time for the test.
      fan_mask_reg   <= cfg_rdata[NUM_BEAMS-1:0];
      fan_pseudo_reg <= lookup_empty;
    end
  end

  // Copy being looked up, one frame ahead of its decision
  reg [QUEUE_W-1:0] e_queue_reg;
  reg [COLOR_W-1:0] e_color_reg;
  reg [LEN_W-1:0] e_length_reg;
  reg e_first_reg;
  reg e_last_reg;
  reg e_pseudo_reg;
  reg e_policed_reg;
  reg e_capable_reg;
  reg e_rewrite4_reg;
  reg e_rewrite6_reg;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      e_valid_reg <= 1'b0;
    end else if (fan_move) begin
      e_valid_reg <= 1'b1;
    end else if (e_take) begin
      e_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fan_move) begin
      e_queue_reg    <= fan_pseudo_reg ? fan_queue_reg : {fan_beam, fan_queue_reg[CLASS_W-1:0]};
      e_color_reg    <= fan_color_reg;
      e_length_reg   <= fan_length_reg;
      e_first_reg    <= fan_first_reg;
      e_last_reg     <= fan_last;
      e_pseudo_reg   <= fan_pseudo_reg;
      e_policed_reg  <= fan_policed_reg;
      e_capable_reg  <= fan_capable_reg;
      e_rewrite4_reg <= fan_rewrite4_reg;
      e_rewrite6_reg <= fan_rewrite6_reg;
    end
  end

  assign e_valid = e_valid_reg;
  assign e_queue = e_queue_reg;
  assign e_color = e_color_reg;
  assign e_length = e_length_reg;
  assign e_first = e_first_reg;
  assign e_last = e_last_reg;
  assign e_pseudo = e_pseudo_reg;
  assign e_policed = e_policed_reg;
  assign e_capable = e_capable_reg;
  assign e_rewrite4 = e_rewrite4_reg;
  assign e_rewrite6 = e_rewrite6_reg;

  // Take the profile set and the average of the copy's queue. The arrival in the
  // same frame writes its average after this read, so its new average is taken
  // instead when it names the same queue.
  reg [3:0] e_profile_reg;
  reg [CNT_W-1:0] e_read_level_reg;

  // Compare the queues in the frame's last cycle, because both are settled by then
  // and the compare would otherwise come before the subtraction below
  reg e_same_queue_reg;

  always @(posedge clk) begin
    if (phase[P_COMMIT]) begin
      e_same_queue_reg <= (a_queue == e_queue_reg);
    end
  end

  wire e_forward = a_real && e_same_queue_reg;
  wire [LEVEL_W-1:0] e_level = as_level(e_forward ? a_level_new : e_read_level_reg);

  always @(posedge clk) begin
    if (phase[P_CHECK]) begin
      e_profile_reg    <= q_profile;
      e_read_level_reg <= q_level;
    end
  end

  // Compare the level with the thresholds, then form the probability. The macro of this
  // RAM is slow, so its words pass through at most a mux before a register. When both
  // the excess and the slope reach 256 the product is at least 65,536 and every draw
  // selects, so only a 16 x 8 product is needed. The excess, the factors, two 16 x 4
  // halves of the product and the test against the draw each take a cycle, because
  // two carry chains in one cycle miss the clock.
  reg [LEVEL_W-1:0] level_min_reg;
  reg [LEVEL_W-1:0] level_max_reg;
  reg below_reg;
  reg above_reg;
  reg ecn_reg;
  reg [3:0] shift_reg;
  reg [LEVEL_W-1:0] excess_reg;
  reg [LEVEL_W-1:0] slope_reg;
  reg [LEVEL_W-1:0] factor_reg;
  reg [7:0] multiplier_reg;
  reg product_big_reg;
  reg [PRODUCT_W-5:0] product_low_reg;
  reg [PRODUCT_W-5:0] product_high_reg;
  reg select_reg;

  wire [15:0] draw;
  wire [LEVEL_W:0] excess = {1'b0, e_level} - {1'b0, level_min_reg};
  wire excess_small = (excess_reg[LEVEL_W-1:8] == 8'd0);

  // Draw below the product, as the sign of product - draw - 1
  wire [PRODUCT_W:0] draw_margin = {5'd0, product_low_reg} + {1'b0, product_high_reg, 4'd0} -
      {{(PRODUCT_W - 15) {1'b0}}, draw} - 1'b1;

  always @(posedge clk) begin
    if (phase[P_COMMIT]) begin
      level_min_reg <= cfg_rdata[LEVEL_W-1:0];
      level_max_reg <= cfg_rdata[CFG_W-1:LEVEL_W];
    end
    if (phase[P_ARRIVAL]) begin
      ecn_reg    <= cfg_rdata[LEVEL_W];
      slope_reg  <= cfg_rdata[LEVEL_W-1:0];
      excess_reg <= excess[LEVEL_W-1:0];
      below_reg  <= excess[LEVEL_W];
      above_reg  <= e_level >= level_max_reg;
    end
    if (phase[P_OTHER]) begin
      shift_reg       <= cfg_rdata[3:0];
      factor_reg      <= excess_small ? slope_reg : excess_reg;
      multiplier_reg  <= excess_small ? excess_reg[7:0] : slope_reg[7:0];
      product_big_reg <= !excess_small && (slope_reg[LEVEL_W-1:8] != 8'd0);
    end
    if (phase[P_CAPTURE]) begin
      product_low_reg  <= factor_reg * multiplier_reg[3:0];
      product_high_reg <= factor_reg * multiplier_reg[7:4];
    end
    if (phase[P_CHECK]) begin
      select_reg <= product_big_reg || !draw_margin[PRODUCT_W];
    end
  end

  assign w_below  = below_reg;
  assign w_above  = above_reg;
  assign w_select = select_reg;
  assign w_ecn    = ecn_reg;
  assign w_shift  = shift_reg;

  mtm_lfsr #(
      .WIDTH(16)
  ) u_lfsr (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (lfsr_load),
      .seed   (lfsr_seed),
      .advance(w_draw),
      .state  (draw)
  );

  // Host fields: WRED field 4c + k picks color c and kind k, and the shift (field
  // 12) falls on color 3, kind 0
  wire host_group = (host_table == `MTM_TBL_GROUP);
  wire [1:0] host_kind = host_field[1:0];
  wire [15:0] host_level = (host_data > {16'd0, LEVEL_NEVER}) ? LEVEL_NEVER : host_data[15:0];
  wire [CFG_ADDR_W-1:0] host_addr = host_group ? {1'b0, host_index} : wred_addr(
      host_index[3:0], host_field[3:2], host_kind[1]
  );

  reg [CFG_W-1:0] host_wdata;
  reg [CFG_W-1:0] host_wmask;

  always @(*) begin
    host_wdata = host_data;
    host_wmask = {CFG_W{1'b1}};
    if (!host_group) begin
      case (host_kind)
        2'd0: begin
          host_wdata = (host_field[3:2] == 2'd3) ? {28'd0, host_data[3:0]} : {16'd0, host_level};
          host_wmask = 32'h0000FFFF;
        end
        2'd1: begin
          host_wdata = {host_level, 16'd0};
          host_wmask = 32'hFFFF0000;
        end
        2'd2: begin
          host_wdata = {16'd0, host_data[15:0]};
          host_wmask = 32'h0000FFFF;
        end
        default: begin
          host_wdata = {15'd0, host_data[0], 16'd0};
          host_wmask = 32'h00010000;
        end
      endcase
    end
  end

  // The host read is taken in cycle 4, before the next read of the RAM changes its data
  reg [CFG_W-1:0] host_field_value;

  always @(*) begin
    if (host_group) begin
      host_field_value = cfg_rdata;
    end else begin
      case (host_kind)
        2'd0: host_field_value = {16'd0, cfg_rdata[15:0]};
        2'd1: host_field_value = {16'd0, cfg_rdata[31:16]};
        2'd2: host_field_value = {16'd0, cfg_rdata[15:0]};
        default: host_field_value = {31'd0, cfg_rdata[16]};
      endcase
    end
  end

  assign host_read = host_field_value;

  // Drive the group and WRED RAM: the header lookup, the host access and the three
  // profile reads of the copy each have a cycle of the frame
  reg cfg_en;
  reg cfg_we;
  reg [CFG_ADDR_W-1:0] cfg_addr;
  reg [CFG_W-1:0] cfg_wdata;
  reg [CFG_W-1:0] cfg_wmask;

  wire cfg_init_wred = cfg_init_index_reg[CFG_ADDR_W-1] && !cfg_init_index_reg[0] &&
      (cfg_init_index_reg[2:1] != 2'd3);

  wire [CFG_ADDR_W-1:0] group_addr = {{(CFG_ADDR_W - GROUP_W) {1'b0}}, hdr_group};

  always @(*) begin
    cfg_en    = 1'b0;
    cfg_we    = 1'b0;
    cfg_addr  = group_addr;
    cfg_wdata = host_wdata;
    cfg_wmask = host_wmask;
    if (cfg_init_active_reg) begin
      cfg_en    = 1'b1;
      cfg_we    = 1'b1;
      cfg_addr  = cfg_init_index_reg;
      cfg_wdata = cfg_init_wred ? {LEVEL_NEVER, LEVEL_NEVER} : {CFG_W{1'b0}};
      cfg_wmask = {CFG_W{1'b1}};
    end else if (phase[P_OTHER]) begin
      cfg_en = hdr_lookup;
    end else if (phase[P_CAPTURE]) begin
      cfg_en   = host_access;
      cfg_we   = host_write;
      cfg_addr = host_addr;
    end else if (phase[P_DECIDE]) begin
      cfg_en   = running && e_valid_reg;
      cfg_addr = wred_addr(e_profile_reg, e_color_reg, 1'b0);
    end else if (phase[P_COMMIT]) begin
      cfg_en   = running && e_valid_reg;
      cfg_addr = wred_addr(e_profile_reg, e_color_reg, 1'b1);
    end else if (phase[P_ARRIVAL]) begin
      cfg_en   = running && e_valid_reg;
      cfg_addr = wred_addr(e_profile_reg, 2'd3, 1'b0);
    end
  end

  mtm_ram_sp #(
      .DEPTH(CFG_DEPTH),
      .WIDTH(CFG_W)
  ) u_config_ram (
      .clk  (clk),
      .en   (cfg_en),
      .we   (cfg_we),
      .addr (cfg_addr),
      .wdata(cfg_wdata),
      .wmask(cfg_wmask),
      .rdata(cfg_rdata)
  );

endmodule
