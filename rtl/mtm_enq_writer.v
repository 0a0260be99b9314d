// Packet buffer writer

`include "mtm_defs.vh"

module mtm_enq_writer #(
    parameter QUEUE_W   = `MTM_QUEUE_W,
    parameter BEAM_W    = `MTM_BEAM_W,
    parameter BUF_W     = `MTM_BUF_W,
    parameter CLASS_W   = QUEUE_W - BEAM_W,
    parameter NUM_BEAMS = 1 << BEAM_W
) (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire dp_stop,
    input wire flush,
    input wire done_abandon,
    input wire [8:0] cfg_buffer_base,

    input  wire                     pk_valid,
    output wire                     pk_ready,
    input  wire [  `MTM_DATA_W-1:0] pk_data,
    input  wire [  `MTM_KEEP_W-1:0] pk_keep,
    input  wire                     pk_last,
    input  wire                     pk_len_error,
    input  wire                     pk_first,
    input  wire [      CLASS_W-1:0] pk_class,
    input  wire [    NUM_BEAMS-1:0] pk_copy_mask,
    input  wire [`MTM_REFCNT_W-1:0] pk_copies,
    input  wire [      QUEUE_W-1:0] pk_owner,
    input  wire [   `MTM_LEN_W-1:0] pk_length,
    input  wire [ `MTM_COLOR_W-1:0] pk_color,
    input  wire                     pk_marked,

    input  wire             ab_valid,
    output wire             ab_ready,
    input  wire [BUF_W-1:0] ab_buffer,

    output wire             lw_valid,
    input  wire             lw_ready,
    output wire [BUF_W-1:0] lw_buffer,
    output wire [BUF_W-1:0] lw_next,

    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `MTM_AXI_ID_W-1:0] m_axi_awid,
    output wire [`MTM_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [    `MTM_DATA_W-1:0] m_axi_wdata,
    output wire [    `MTM_KEEP_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [  `MTM_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,

    output wire                        done_valid,
    input  wire                        done_ready,
    output wire                        done_ok,
    output wire [           BUF_W-1:0] done_head,
    output wire [           BUF_W-1:0] done_tail,
    output wire [`MTM_BUF_COUNT_W-1:0] done_count,
    output wire [      `MTM_LEN_W-1:0] done_length,
    output wire [   `MTM_REFCNT_W-1:0] done_copies,
    output wire [       NUM_BEAMS-1:0] done_mask,
    output wire [         CLASS_W-1:0] done_class,
    output wire [         QUEUE_W-1:0] done_owner,
    output wire [    `MTM_COLOR_W-1:0] done_color,
    output wire                        done_marked,

    output wire busy,
    output wire stream_busy
);

  localparam LEN_W = `MTM_LEN_W;
  localparam DATA_W = `MTM_DATA_W;
  localparam KEEP_W = `MTM_KEEP_W;
  localparam CNT_W = `MTM_BUF_COUNT_W;
  localparam REFCNT_W = `MTM_REFCNT_W;
  localparam COLOR_W = `MTM_COLOR_W;
  localparam BEAT_W = LEN_W - 4;
  localparam BURST_BEATS_W = 4;
  localparam MAX_OUTSTANDING = 32;
  localparam OUTSTANDING_W = 6;
  localparam PACKET_DEPTH = 64;
  localparam STARVE_W = 5;
  localparam [STARVE_W-1:0] STARVE_LIMIT = 16;

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_DATA = 2'd1;
  localparam [1:0] MODE_DISCARD = 2'd2;
  localparam [1:0] MODE_FILL = 2'd3;

  localparam AW_W = BUF_W + BURST_BEATS_W;
  localparam W_W = DATA_W + KEEP_W + 1;
  localparam LW_W = 2 * BUF_W;
  localparam PACKET_W = 2 * BUF_W + CNT_W + 1 + LEN_W + REFCNT_W + NUM_BEAMS + CLASS_W + QUEUE_W +
      COLOR_W + 1;

  reg [1:0] mode_reg;
  reg [BEAT_W-1:0] after_reg;
  reg [BURST_BEATS_W-1:0] lane_reg;
  reg [BUF_W-1:0] head_reg;
  reg [BUF_W-1:0] buffer_reg;
  reg [CNT_W-1:0] count_reg;
  reg [BURST_BEATS_W-1:0] fill_left_reg;
  reg [OUTSTANDING_W-1:0] outstanding_reg;
  reg [CNT_W-1:0] bresp_count_reg;
  reg bresp_error_reg;
  reg bresp_taken_reg;
  reg bresp_fault_reg;
  reg [STARVE_W-1:0] starve_count_reg;

  reg done_valid_reg;
  reg done_ok_reg;
  reg [PACKET_W-1:0] done_packet_reg;

  wire aw_push_ready;
  wire w_push_ready;
  wire lw_push_ready;
  wire packet_push_ready;
  wire lw_pending;
  wire aw_pending;
  wire w_pending;

  wire [1:0] aw_fifo_count;
  wire [1:0] lw_fifo_count;
  wire [6:0] packet_fifo_count;
  wire packet_valid;
  wire packet_pop;
  wire [PACKET_W-1:0] packet_data;

  // Position of the offered beat
  wire first_beat = (mode_reg == MODE_IDLE);

  // Count the beats still to come after the offered one, from the TUSER length
  wire [LEN_W-1:0] length_less = pk_length - 1'b1;
  wire [BEAT_W-1:0] after_first = length_less[LEN_W-1:BURST_BEATS_W];
  wire [BEAT_W-1:0] beats_after = first_beat ? after_first : after_reg;
  wire [BURST_BEATS_W-1:0] lane_in_burst = first_beat ? {BURST_BEATS_W{1'b0}} : lane_reg;
  wire buffer_start = (lane_in_burst == {BURST_BEATS_W{1'b0}});

  // Compare the length of a first beat directly, which keeps the subtraction off the flags
  wire first_single = (pk_length != {LEN_W{1'b0}}) && (pk_length <= `MTM_BEAT_BYTES);
  wire first_many = (pk_length == {LEN_W{1'b0}}) || (pk_length > `MTM_BUF_BYTES);
  wire at_last_index = first_beat ? first_single : (after_reg == {BEAT_W{1'b0}});
  wire burst_end = (lane_in_burst == {BURST_BEATS_W{1'b1}}) || at_last_index;
  wire many_after = first_beat ? first_many :
      (after_reg[BEAT_W-1:BURST_BEATS_W] != {(BEAT_W - BURST_BEATS_W) {1'b0}});
  wire [BURST_BEATS_W-1:0] burst_len = many_after ? {BURST_BEATS_W{1'b1}} :
      beats_after[BURST_BEATS_W-1:0];

  // Beats needed to close the open burst after a short packet
  wire [BURST_BEATS_W-1:0] lanes_after = ~lane_in_burst;
  wire [BURST_BEATS_W-1:0] fill_beats = (!many_after &&
      (beats_after[BURST_BEATS_W-1:0] < lanes_after)) ? beats_after[BURST_BEATS_W-1:0] : lanes_after;

  // Decide whether the offered beat can move
  wire outstanding_ok = (outstanding_reg < MAX_OUTSTANDING);
  wire buffer_ok = ab_valid && aw_push_ready && outstanding_ok && (first_beat || lw_push_ready);
  wire data_ok = w_push_ready && packet_push_ready && (!buffer_start || buffer_ok);
  reg beat_ready;

  always @(*) begin
    case (mode_reg)
      MODE_IDLE:    beat_ready = enable && !dp_stop && data_ok;
      MODE_DATA:    beat_ready = data_ok;
      MODE_DISCARD: beat_ready = packet_push_ready;
      default:      beat_ready = 1'b0;
    endcase
  end

  // Give up a packet that waits for a buffer while the datapath stops. After FATAL the
  // free list may never offer one, and the soft reset would then wait for ever.
  wire buffer_wait = (mode_reg == MODE_DATA) && buffer_start && pk_valid && !ab_valid;
  wire starved = (starve_count_reg == STARVE_LIMIT);
  wire give_up = buffer_wait && starved;

  always @(posedge clk) begin
    if (!rst_n) begin
      starve_count_reg <= {STARVE_W{1'b0}};
    end else if (dp_stop && buffer_wait) begin
      if (!starved) begin
        starve_count_reg <= starve_count_reg + 1'b1;
      end
    end else begin
      starve_count_reg <= {STARVE_W{1'b0}};
    end
  end

  wire beat_take = pk_valid && beat_ready;
  wire writing = (mode_reg == MODE_IDLE) || (mode_reg == MODE_DATA);
  wire take_buffer = beat_take && writing && buffer_start;
  wire fill_push = (mode_reg == MODE_FILL) && w_push_ready;
  wire w_push = (beat_take && writing) || fill_push;
  wire packet_push = beat_take && pk_last;
  wire bresp_take = m_axi_bvalid && m_axi_bready;

  // Advance through the packet
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg      <= MODE_IDLE;
      after_reg     <= {BEAT_W{1'b0}};
      lane_reg      <= {BURST_BEATS_W{1'b0}};
      fill_left_reg <= {BURST_BEATS_W{1'b0}};
    end else begin
      case (mode_reg)
        MODE_IDLE, MODE_DATA: begin
          if (give_up) begin
            mode_reg <= MODE_DISCARD;
          end else if (beat_take) begin
            after_reg <= beats_after - 1'b1;
            lane_reg  <= lane_in_burst + 1'b1;
            if (pk_last) begin
              if (burst_end) begin
                mode_reg <= MODE_IDLE;
              end else begin
                mode_reg      <= MODE_FILL;
                fill_left_reg <= fill_beats;
              end
            end else if (at_last_index) begin
              mode_reg <= MODE_DISCARD;
            end else begin
              mode_reg <= MODE_DATA;
            end
          end
        end
        MODE_DISCARD: begin
          if (beat_take && pk_last) begin
            mode_reg <= MODE_IDLE;
          end
        end
        default: begin
          if (fill_push) begin
            fill_left_reg <= fill_left_reg - 1'b1;
            if (fill_left_reg == 1) begin
              mode_reg <= MODE_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Track the chain of the open packet
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg   <= {BUF_W{1'b0}};
      buffer_reg <= {BUF_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else if (take_buffer) begin
      buffer_reg <= ab_buffer;
      if (first_beat) begin
        head_reg  <= ab_buffer;
        count_reg <= {{(CNT_W - 1) {1'b0}}, 1'b1};
      end else begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  // Count writes without a response
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else if (take_buffer != bresp_take) begin
      outstanding_reg <= take_buffer ? outstanding_reg + 1'b1 : outstanding_reg - 1'b1;
    end
  end

  // Queue write addresses
  wire [ AW_W-1:0] aw_data;
  wire [BUF_W-1:0] aw_buffer = aw_data[AW_W-1:BURST_BEATS_W];

  mtm_fifo #(
      .WIDTH(AW_W),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(take_buffer),
      .s_ready(aw_push_ready),
      .s_data ({ab_buffer, burst_len}),
      .m_valid(aw_pending),
      .m_ready(m_axi_awready),
      .m_data (aw_data),
      .count  (aw_fifo_count)
  );

  assign m_axi_awvalid = aw_pending;
  assign m_axi_awid = {`MTM_AXI_ID_W{1'b0}};
  assign m_axi_awaddr = {cfg_buffer_base, 23'd0} |
      ({{(`MTM_AXI_ADDR_W - BUF_W) {1'b0}}, aw_buffer} << 8);
  assign m_axi_awlen = {4'd0, aw_data[BURST_BEATS_W-1:0]};
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;

  // Queue write data, filler beats carry no strobes
  wire [W_W-1:0] w_data_in = fill_push ?
      {{DATA_W{1'b0}}, {KEEP_W{1'b0}}, fill_left_reg == 1} : {pk_data, pk_keep, burst_end};

  // Drive W from an output register with one skid entry behind it, so that no read mux
  // sits in front of the W outputs
  reg w_out_valid_reg;
  reg w_skid_valid_reg;
  reg [W_W-1:0] w_out_reg;
  reg [W_W-1:0] w_skid_reg;
  wire w_out_free = !w_out_valid_reg || m_axi_wready;

  assign w_push_ready = !w_skid_valid_reg;
  assign w_pending = w_out_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_out_valid_reg  <= 1'b0;
      w_skid_valid_reg <= 1'b0;
    end else if (w_out_free) begin
      w_out_valid_reg  <= w_skid_valid_reg || w_push;
      w_skid_valid_reg <= 1'b0;
    end else if (w_push) begin
      w_skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (w_out_free) begin
      w_out_reg <= w_skid_valid_reg ? w_skid_reg : w_data_in;
    end else if (w_push) begin
      w_skid_reg <= w_data_in;
    end
  end

  assign m_axi_wvalid = w_out_valid_reg;
  assign m_axi_wdata  = w_out_reg[W_W-1:KEEP_W+1];
  assign m_axi_wstrb  = w_out_reg[KEEP_W:1];
  assign m_axi_wlast  = w_out_reg[0];

  // Queue link writes for every buffer after the first
  wire [LW_W-1:0] lw_data;

  mtm_fifo #(
      .WIDTH(LW_W),
      .DEPTH(2)
  ) u_lw_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(take_buffer && !first_beat),
      .s_ready(lw_push_ready),
      .s_data ({buffer_reg, ab_buffer}),
      .m_valid(lw_pending),
      .m_ready(lw_ready),
      .m_data (lw_data),
      .count  (lw_fifo_count)
  );

  assign lw_valid  = lw_pending;
  assign lw_buffer = lw_data[LW_W-1:BUF_W];
  assign lw_next   = lw_data[BUF_W-1:0];

  // Hold each written packet until its last response
  wire packet_short = !at_last_index;
  wire packet_error = pk_len_error || (mode_reg == MODE_DISCARD) || packet_short;
  wire [BUF_W-1:0] packet_tail = (writing && buffer_start) ? ab_buffer : buffer_reg;
  wire [CNT_W-1:0] packet_count = !writing ? count_reg :
      first_beat ? {{(CNT_W - 1) {1'b0}}, 1'b1} : buffer_start ? count_reg + 1'b1 : count_reg;
  wire [BUF_W-1:0] packet_head = first_beat ? ab_buffer : head_reg;

  // Stage each finished packet for a cycle, which keeps the beat handshake off the write
  // enables of the packet queue
  reg packet_stage_valid_reg;
  reg [PACKET_W-1:0] packet_stage_reg;
  wire packet_queue_ready;

  assign packet_push_ready = !packet_stage_valid_reg || packet_queue_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_stage_valid_reg <= 1'b0;
    end else if (packet_push_ready) begin
      packet_stage_valid_reg <= packet_push;
    end
  end

  always @(posedge clk) begin
    if (packet_push) begin
      packet_stage_reg <= {
        packet_head,
        packet_tail,
        packet_count,
        packet_error,
        pk_length,
        pk_copies,
        pk_copy_mask,
        pk_class,
        pk_owner,
        pk_color,
        pk_marked
      };
    end
  end

  mtm_fifo_ram #(
      .WIDTH(PACKET_W),
      .DEPTH(PACKET_DEPTH)
  ) u_packet_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(packet_stage_valid_reg),
      .s_ready(packet_queue_ready),
      .s_data(packet_stage_reg),
      .m_valid(packet_valid),
      .m_ready(packet_pop),
      .m_data(packet_data),
      .count(packet_fifo_count)
  );

  // Collect write responses of the oldest packet
  localparam COUNT_LSB = PACKET_W - 2 * BUF_W - CNT_W;
  wire [CNT_W-1:0] packet_bursts = packet_data[COUNT_LSB+:CNT_W];
  wire             packet_len_error = packet_data[COUNT_LSB-1];
  wire             head_complete = packet_valid && (bresp_count_reg == packet_bursts);

  // Take no response while the oldest packet is still in the stage, because it would be
  // counted against no packet. Hand a packet on only once the record engine has taken the
  // previous one, which keeps done_ready off the packet queue. A packet is dropped instead
  // while flush is high, so that the responses behind it are still taken.
  assign m_axi_bready = enable && !head_complete && (packet_valid || !packet_stage_valid_reg);
  assign packet_pop   = head_complete && (flush || (!done_valid_reg && !lw_pending));

  always @(posedge clk) begin
    if (!rst_n) begin
      bresp_count_reg <= {CNT_W{1'b0}};
    end else if (packet_pop) begin
      bresp_count_reg <= {CNT_W{1'b0}};
    end else if (bresp_take) begin
      bresp_count_reg <= bresp_count_reg + 1'b1;
    end
  end

  // Register the take and the response code apart before they join the packet's error.
  // The code has a short path that needs hold delay on its D pin, and BVALID would
  // otherwise pass through it. A response taken in the cycle before a pop belongs to the
  // popped packet, because B is never taken while the head is complete.
  wire bresp_failed = bresp_error_reg || (bresp_taken_reg && bresp_fault_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      bresp_taken_reg <= 1'b0;
      bresp_error_reg <= 1'b0;
    end else begin
      bresp_taken_reg <= bresp_take;
      bresp_error_reg <= bresp_failed && !packet_pop;
    end
  end

  always @(posedge clk) begin
    bresp_fault_reg <= (m_axi_bresp != `MTM_RESP_OKAY);
  end

  // Hand the resolved packet on
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg  <= 1'b0;
      done_ok_reg     <= 1'b0;
      done_packet_reg <= {PACKET_W{1'b0}};
    end else if (packet_pop && !flush) begin
      done_valid_reg  <= 1'b1;
      done_ok_reg     <= !bresp_failed && !packet_len_error;
      done_packet_reg <= packet_data;
    end else begin
      if (done_ready) begin
        done_valid_reg <= 1'b0;
      end
      if (done_abandon) begin
        done_ok_reg <= 1'b0;
      end
    end
  end

  assign done_valid = done_valid_reg;
  assign done_ok = done_ok_reg;
  assign {done_head, done_tail, done_count} = done_packet_reg[PACKET_W-1:COUNT_LSB];
  assign {done_length, done_copies, done_mask, done_class, done_owner, done_color, done_marked} =
      done_packet_reg[COUNT_LSB-2:0];

  assign pk_ready = beat_ready;
  assign ab_ready = take_buffer;

  // Flag writes and link writes still on their way
  assign stream_busy = (mode_reg != MODE_IDLE) || (outstanding_reg != 0) || aw_pending ||
      w_pending || lw_pending;

  // Count the packet queue by its fill, because a packet read from its RAM shows on
  // packet_valid two cycles after it was written
  assign busy = (mode_reg != MODE_IDLE) || (outstanding_reg != 0) || packet_stage_valid_reg ||
      (packet_fifo_count != 7'd0) || packet_valid || done_valid_reg || aw_pending || w_pending ||
      lw_pending;

  wire unused_ok = &{
    1'b0,
    pk_first,
    m_axi_bid,
    length_less[BURST_BEATS_W-1:0],
    done_packet_reg[COUNT_LSB-1],
    aw_fifo_count,
    lw_fifo_count
  };

endmodule
