// Malaga-TM host registers

`include "mtm_defs.vh"

module mtm_ctrl #(
    parameter BUF_W = `MTM_BUF_W
) (
    input wire clk,
    input wire rst_n,

    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`MTM_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`MTM_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,

    output wire irq,

    output wire [            8:0] cfg_buffer_base,
    output wire [`MTM_TIME_W-1:0] cfg_age_limit,
    output wire [            3:0] cfg_alpha,
    output wire [`MTM_TIME_W-1:0] time_now,
    output wire                   dp_stop,
    output wire                   dp_rst,
    input  wire [            5:0] init_done_vec,
    input  wire [            1:0] idle_vec,
    input  wire [            2:0] fatal_vec,
    input  wire [        BUF_W:0] free_buffers,

    output wire [15:0] cfg_lfsr_seed,
    output wire        lfsr_load,

    output wire       commit_pulse,
    input  wire [1:0] shadow_busy,

    output wire [         `MTM_TABLE_W-1:0] host_req_table,
    output wire [            `MTM_OP_W-1:0] host_req_op,
    output wire [         `MTM_FIELD_W-1:0] host_req_field,
    output wire [                     15:0] host_req_index,
    output wire [                     63:0] host_req_data,
    output wire [          `MTM_OWNERS-1:0] host_req_valid_vec,
    input  wire [          `MTM_OWNERS-1:0] host_req_ready_vec,
    input  wire [          `MTM_OWNERS-1:0] host_rsp_valid_vec,
    input  wire [`MTM_OWNERS*`MTM_RC_W-1:0] host_rsp_code_vec,
    input  wire [       `MTM_OWNERS*64-1:0] host_rsp_data_vec,

    output wire                      cfg_scrub_en,
    output wire                      cfg_audit_en,
    output wire [`MTM_ERR_RAM_W-1:0] inject_ram,
    output wire                      inject_double,
    output wire                      inject_arm,
    input  wire                      inject_done,
    input  wire [              31:0] errlog_head,
    input  wire [               4:0] errlog_count,
    input  wire                      errlog_overflow,
    output wire                      errlog_pop,
    input  wire [              31:0] scrub_corrected,
    input  wire [              31:0] scrub_uncorrectable,
    input  wire [              31:0] audit_status,
    input  wire [              31:0] audit_held,

    input wire [`MTM_IRQ_W-1:0] irq_event,

    input wire                     meta_error,
    input wire                     enq_count_valid,
    input wire                     sent_valid,
    input wire [   `MTM_LEN_W-1:0] sent_length,
    input wire [              3:0] drop_valid_vec,
    input wire [4*`MTM_DROP_W-1:0] drop_reason_vec
);

  localparam TIME_W = `MTM_TIME_W;
  localparam RC_W = `MTM_RC_W;
  localparam OWNERS = `MTM_OWNERS;
  localparam DROP_REASONS = 7;
  localparam IRQ_W = `MTM_IRQ_W;

  localparam [OWNERS-1:0] OWNER_ADMIT = 1 << `MTM_OWNER_ADMIT;
  localparam [OWNERS-1:0] OWNER_SCHED = 1 << `MTM_OWNER_SCHED;
  localparam [OWNERS-1:0] OWNER_QMAN = 1 << `MTM_OWNER_QMAN;
  localparam [OWNERS-1:0] OWNER_SHAPE = 1 << `MTM_OWNER_SHAPE;
  localparam [OWNERS-1:0] OWNER_INTAKE = 1 << `MTM_OWNER_INTAKE;
  localparam [OWNERS-1:0] OWNER_STATS = 1 << `MTM_OWNER_STATS;

  // ECC_INJECT bits
  localparam INJECT_DOUBLE_BIT = 4;
  localparam INJECT_ARM_BIT = 8;

  localparam [2:0] RESET_IDLE = 3'd0;
  localparam [2:0] RESET_STOP = 3'd1;
  localparam [2:0] RESET_PULSE = 3'd2;
  localparam [2:0] RESET_SETTLE = 3'd3;
  localparam [2:0] RESET_INIT = 3'd4;

  localparam [1:0] IND_IDLE = 2'd0;
  localparam [1:0] IND_REQ = 2'd1;
  localparam [1:0] IND_WAIT = 2'd2;

  localparam [`MTM_AXIL_ADDR_W-1:0] DROP_BASE = `MTM_REG_DROP_BASE;

  // Release in VERSION, major in bits 15:8 and minor in bits 7:0. It reads 0.9 until
  // release 1.0 is declared, and then 0x0100.
  localparam [31:0] VERSION_VALUE = 32'h0000_0009;

  // Write channel: hold AW and W until both are in
  reg                        aw_held_reg;
  reg [`MTM_AXIL_ADDR_W-1:0] aw_addr_reg;
  reg                        w_held_reg;
  reg [                31:0] w_data_reg;
  reg [                 3:0] w_strb_reg;
  reg                        b_valid_reg;

  // Gate the handshakes with rst_n, because the registers clear only at the next edge
  assign s_axil_awready = rst_n && !aw_held_reg && !b_valid_reg;
  assign s_axil_wready  = rst_n && !w_held_reg && !b_valid_reg;
  assign s_axil_bvalid  = rst_n && b_valid_reg;
  assign s_axil_bresp   = `MTM_RESP_OKAY;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire write_go = aw_held_reg && w_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_held_reg <= 1'b1;
      end else if (write_go) begin
        aw_held_reg <= 1'b0;
      end
      if (w_fire) begin
        w_held_reg <= 1'b1;
      end else if (write_go) begin
        w_held_reg <= 1'b0;
      end
      if (write_go) begin
        b_valid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_reg <= {s_axil_awaddr[`MTM_AXIL_ADDR_W-1:2], 2'b00};
    end
    if (w_fire) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  wire [31:0] w_mask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };
  wire [1:0] w_bits = w_data_reg[1:0] & w_mask[1:0];

  // Read channel: address in one cycle, data the next
  reg ar_held_reg;
  reg [`MTM_AXIL_ADDR_W-1:0] ar_addr_reg;
  reg r_valid_reg;
  reg [31:0] r_data_reg;

  assign s_axil_arready = rst_n && !ar_held_reg && !r_valid_reg;
  assign s_axil_rvalid  = rst_n && r_valid_reg;
  assign s_axil_rdata   = r_data_reg;
  assign s_axil_rresp   = `MTM_RESP_OKAY;

  wire ar_fire = s_axil_arvalid && s_axil_arready;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_held_reg <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      if (ar_fire) begin
        ar_held_reg <= 1'b1;
      end else if (ar_held_reg) begin
        ar_held_reg <= 1'b0;
      end
      if (ar_held_reg) begin
        r_valid_reg <= 1'b1;
      end else if (s_axil_rready) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      ar_addr_reg <= {s_axil_araddr[`MTM_AXIL_ADDR_W-1:2], 2'b00};
    end
  end

  wire write_at_ctrl = write_go && (aw_addr_reg == `MTM_REG_CTRL);
  wire write_at_ind_cmd = write_go && (aw_addr_reg == `MTM_REG_IND_CMD);
  wire read_at_sent_pkts = ar_held_reg && (ar_addr_reg == `MTM_REG_SENT_PKTS_LO);
  wire read_at_sent_bytes = ar_held_reg && (ar_addr_reg == `MTM_REG_SENT_BYTES_LO);
  wire read_at_enq_pkts = ar_held_reg && (ar_addr_reg == `MTM_REG_ENQ_PKTS_LO);

  // Configuration registers
  reg [8:0] buffer_base_reg;
  reg [TIME_W-1:0] age_limit_reg;
  reg [15:0] time_tick_reg;
  reg [3:0] admit_cfg_reg;
  reg [15:0] lfsr_seed_reg;
  reg [`MTM_IRQ_W-1:0] irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_base_reg <= 9'd0;
      age_limit_reg   <= {TIME_W{1'b0}};
      time_tick_reg   <= 16'd96;
      admit_cfg_reg   <= 4'd6;
      lfsr_seed_reg   <= 16'd1;
      irq_enable_reg  <= {`MTM_IRQ_W{1'b0}};
    end else if (write_go) begin
      case (aw_addr_reg)
        `MTM_REG_BUFFER_BASE:
        buffer_base_reg <= (buffer_base_reg & ~w_mask[31:23]) | (w_data_reg[31:23] & w_mask[31:23]);
        `MTM_REG_AGE_LIMIT:
        age_limit_reg <= (age_limit_reg & ~w_mask[TIME_W-1:0]) |
            (w_data_reg[TIME_W-1:0] & w_mask[TIME_W-1:0]);
        `MTM_REG_TIME_TICK:
        time_tick_reg <= (time_tick_reg & ~w_mask[15:0]) | (w_data_reg[15:0] & w_mask[15:0]);
        `MTM_REG_ADMIT_CFG:
        admit_cfg_reg <= (admit_cfg_reg & ~w_mask[3:0]) | (w_data_reg[3:0] & w_mask[3:0]);
        `MTM_REG_LFSR_SEED:
        lfsr_seed_reg <= (lfsr_seed_reg & ~w_mask[15:0]) | (w_data_reg[15:0] & w_mask[15:0]);
        `MTM_REG_IRQ_ENABLE:
        irq_enable_reg <= (irq_enable_reg & ~w_mask[`MTM_IRQ_W-1:0]) |
            (w_data_reg[`MTM_IRQ_W-1:0] & w_mask[`MTM_IRQ_W-1:0]);
        default: ;
      endcase
    end
  end

  assign cfg_buffer_base = buffer_base_reg;
  assign cfg_age_limit   = age_limit_reg;
  assign cfg_lfsr_seed   = lfsr_seed_reg;

  // Load the WRED LFSR with the seed just written
  reg lfsr_load_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_load_reg <= 1'b0;
    end else begin
      lfsr_load_reg <= write_go && (aw_addr_reg == `MTM_REG_LFSR_SEED);
    end
  end

  assign lfsr_load = lfsr_load_reg;

  // Integrity configuration and error injection
  reg [1:0] integ_cfg_reg;
  reg [`MTM_ERR_RAM_W-1:0] inject_ram_reg;
  reg inject_double_reg;
  reg inject_arm_reg;

  wire [31:0] inject_word = {
    {(31 - INJECT_ARM_BIT) {1'b0}},
    inject_arm_reg,
    {(INJECT_ARM_BIT - INJECT_DOUBLE_BIT - 1) {1'b0}},
    inject_double_reg,
    {(INJECT_DOUBLE_BIT - `MTM_ERR_RAM_W) {1'b0}},
    inject_ram_reg
  };
  wire [31:0] inject_written = (inject_word & ~w_mask) | (w_data_reg & w_mask);
  wire write_at_inject = write_go && (aw_addr_reg == `MTM_REG_ECC_INJECT);

  always @(posedge clk) begin
    if (!rst_n) begin
      integ_cfg_reg     <= 2'b11;
      inject_ram_reg    <= {`MTM_ERR_RAM_W{1'b0}};
      inject_double_reg <= 1'b0;
      inject_arm_reg    <= 1'b0;
    end else begin
      if (write_go && (aw_addr_reg == `MTM_REG_INTEG_CFG)) begin
        integ_cfg_reg <= (integ_cfg_reg & ~w_mask[1:0]) | (w_data_reg[1:0] & w_mask[1:0]);
      end
      if (write_at_inject) begin
        inject_ram_reg    <= inject_written[`MTM_ERR_RAM_W-1:0];
        inject_double_reg <= inject_written[INJECT_DOUBLE_BIT];
        inject_arm_reg    <= inject_written[INJECT_ARM_BIT];
      end else if (inject_done) begin
        inject_arm_reg <= 1'b0;
      end
    end
  end

  assign cfg_scrub_en  = integ_cfg_reg[0];
  assign cfg_audit_en  = integ_cfg_reg[1];
  assign inject_ram    = inject_ram_reg;
  assign inject_double = inject_double_reg;
  assign inject_arm    = inject_arm_reg;

  // Shadow bank commit
  reg commit_pulse_reg;
  reg commit_pending_reg;
  reg active_bank_reg;
  reg [1:0] commit_wait_reg;
  reg shadow_busy_reg;
  reg commit_done;

  wire commit_start = write_go && (aw_addr_reg == `MTM_REG_COMMIT) && w_bits[0] &&
      !commit_pending_reg;

  // Owners raise busy the cycle after the pulse, and busy is registered here, so
  // wait two cycles before taking a low busy as the end of the sweep.
  always @(*) begin
    commit_done = commit_pending_reg && (commit_wait_reg == 2'd0) && !shadow_busy_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_pulse_reg   <= 1'b0;
      commit_pending_reg <= 1'b0;
      active_bank_reg    <= 1'b0;
      commit_wait_reg    <= 2'd0;
      shadow_busy_reg    <= 1'b0;
    end else begin
      commit_pulse_reg <= commit_start;
      shadow_busy_reg  <= |shadow_busy;
      if (commit_start) begin
        commit_pending_reg <= 1'b1;
        active_bank_reg    <= !active_bank_reg;
        commit_wait_reg    <= 2'd3;
      end else if (commit_done) begin
        commit_pending_reg <= 1'b0;
      end else if (commit_wait_reg != 2'd0) begin
        commit_wait_reg <= commit_wait_reg - 1'b1;
      end
    end
  end

  assign commit_pulse = commit_pulse_reg;

  // Exponents above 9 read back as written and act as 9
  assign cfg_alpha    = (admit_cfg_reg > 4'd9) ? 4'd9 : admit_cfg_reg;

  // Arrival time base
  reg [15:0] tick_count_reg;
  reg [TIME_W-1:0] time_now_reg;
  wire tick_due = (time_tick_reg <= 16'd1) || (tick_count_reg >= time_tick_reg - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_count_reg <= 16'd0;
      time_now_reg   <= {TIME_W{1'b0}};
    end else if (tick_due) begin
      tick_count_reg <= 16'd0;
      time_now_reg   <= time_now_reg + 1'b1;
    end else begin
      tick_count_reg <= tick_count_reg + 1'b1;
    end
  end

  assign time_now = time_now_reg;

  // Soft reset sequence
  reg [2:0] reset_state_reg;
  reg [1:0] settle_count_reg;
  reg dp_rst_reg;
  reg init_done_all_reg;
  reg idle_all_reg;
  reg fatal_reg;
  wire ind_busy;
  wire ind_holds_reset;

  wire resetting = (reset_state_reg != RESET_IDLE);
  wire soft_reset_write = write_at_ctrl && w_bits[`MTM_CTRL_SOFT_RESET];

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_all_reg <= 1'b0;
      idle_all_reg      <= 1'b0;
      fatal_reg         <= 1'b0;
    end else begin
      init_done_all_reg <= &init_done_vec;
      idle_all_reg      <= &idle_vec;
      fatal_reg         <= |fatal_vec;
    end
  end

  // Hold dp_rst back until a pending indirect command has been answered, so that no
  // owner loses a request half way through its own reset. A command to qman does not
  // hold it, because a FLUSH can wait for a pop that the stopped datapath never answers.
  // qman answers such a command with BUSY in the cycle after dp_rst.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_state_reg  <= RESET_IDLE;
      settle_count_reg <= 2'd0;
      dp_rst_reg       <= 1'b0;
    end else begin
      dp_rst_reg <= 1'b0;
      case (reset_state_reg)
        RESET_IDLE: begin
          if (soft_reset_write) begin
            reset_state_reg <= RESET_STOP;
          end
        end
        RESET_STOP: begin
          if (idle_all_reg && !ind_holds_reset) begin
            reset_state_reg <= RESET_PULSE;
            dp_rst_reg      <= 1'b1;
          end
        end
        RESET_PULSE: begin
          reset_state_reg  <= RESET_SETTLE;
          settle_count_reg <= 2'd3;
        end
        RESET_SETTLE: begin
          if (settle_count_reg == 2'd0) begin
            reset_state_reg <= RESET_INIT;
          end else begin
            settle_count_reg <= settle_count_reg - 1'b1;
          end
        end
        default: begin
          if (init_done_all_reg) begin
            reset_state_reg <= RESET_IDLE;
          end
        end
      endcase
    end
  end

  assign dp_stop = resetting;
  assign dp_rst  = dp_rst_reg;

  wire status_init_done = init_done_all_reg && !resetting;

  // Indirect commands
  reg [1:0] ind_state_reg;
  reg [OWNERS-1:0] ind_owner_reg;
  reg [`MTM_OP_W-1:0] ind_op_reg;
  reg [`MTM_TABLE_W-1:0] ind_table_reg;
  reg [`MTM_FIELD_W-1:0] ind_field_reg;
  reg [15:0] ind_index_reg;
  reg [31:0] ind_data0_reg;
  reg [31:0] ind_data1_reg;
  reg [RC_W-1:0] ind_rc_reg;
  reg [`MTM_OP_W-1:0] req_op_reg;
  reg [`MTM_TABLE_W-1:0] req_table_reg;
  reg [`MTM_FIELD_W-1:0] req_field_reg;
  reg [15:0] req_index_reg;
  reg [63:0] req_data_reg;
  reg [OWNERS-1:0] req_valid_reg;

  assign ind_busy = (ind_state_reg != IND_IDLE);
  assign ind_holds_reset = ind_busy && (ind_owner_reg != OWNER_QMAN);

  wire [`MTM_OP_W-1:0] op_mask = w_mask[`MTM_IND_OP_MSB:`MTM_IND_OP_LSB];
  wire [`MTM_TABLE_W-1:0] table_mask = w_mask[`MTM_IND_TABLE_MSB:`MTM_IND_TABLE_LSB];
  wire [`MTM_FIELD_W-1:0] field_mask = w_mask[`MTM_IND_FIELD_MSB:`MTM_IND_FIELD_LSB];
  wire [`MTM_OP_W-1:0] cmd_op = (ind_op_reg & ~op_mask) |
      (w_data_reg[`MTM_IND_OP_MSB:`MTM_IND_OP_LSB] & op_mask);
  wire [`MTM_TABLE_W-1:0] cmd_table = (ind_table_reg & ~table_mask) |
      (w_data_reg[`MTM_IND_TABLE_MSB:`MTM_IND_TABLE_LSB] & table_mask);
  wire [`MTM_FIELD_W-1:0] cmd_field = (ind_field_reg & ~field_mask) |
      (w_data_reg[`MTM_IND_FIELD_MSB:`MTM_IND_FIELD_LSB] & field_mask);
  wire cmd_start = write_at_ind_cmd && !ind_busy;
  wire [15:0] ind_index_word = (ind_index_reg & ~w_mask[15:0]) | (w_data_reg[15:0] & w_mask[15:0]);
  wire [31:0] ind_data0_word = (ind_data0_reg & ~w_mask) | (w_data_reg & w_mask);
  wire [31:0] ind_data1_word = (ind_data1_reg & ~w_mask) | (w_data_reg & w_mask);

  reg cmd_known;
  reg [OWNERS-1:0] cmd_owner;

  always @(*) begin
    cmd_known = 1'b1;
    cmd_owner = OWNER_ADMIT;
    case (cmd_table)
      `MTM_TBL_ADMIT_QUEUE: cmd_owner = OWNER_ADMIT;
      `MTM_TBL_BEAM_CAP:    cmd_owner = OWNER_ADMIT;
      `MTM_TBL_SCHED_QUEUE: cmd_owner = OWNER_SCHED;
      `MTM_TBL_QUEUE_STATE: cmd_owner = OWNER_QMAN;
      `MTM_TBL_SCHED_BEAM:  cmd_owner = OWNER_SCHED;
      `MTM_TBL_SHAPE_BEAM:  cmd_owner = OWNER_SHAPE;
      `MTM_TBL_SHAPE_QUEUE: cmd_owner = OWNER_SHAPE;
      `MTM_TBL_SHAPE_LINK:  cmd_owner = OWNER_SHAPE;
      `MTM_TBL_GROUP:       cmd_owner = OWNER_ADMIT;
      `MTM_TBL_WRED:        cmd_owner = OWNER_ADMIT;
      `MTM_TBL_POLICER:     cmd_owner = OWNER_INTAKE;
      `MTM_TBL_STATS_QUEUE: cmd_owner = OWNER_STATS;
      `MTM_TBL_STATS_BEAM:  cmd_owner = OWNER_STATS;
      default:              cmd_known = 1'b0;
    endcase
  end

  // Select the owner of the command
  wire owner_ready = |(host_req_ready_vec & ind_owner_reg);
  wire owner_answer = |(host_rsp_valid_vec & ind_owner_reg);
  reg [RC_W-1:0] owner_code;
  reg [63:0] owner_data;
  integer owner;

  always @(*) begin
    owner_code = {RC_W{1'b0}};
    owner_data = 64'd0;
    for (owner = 0; owner < OWNERS; owner = owner + 1) begin
      if (ind_owner_reg[owner]) begin
        owner_code = owner_code | host_rsp_code_vec[owner*RC_W+:RC_W];
        owner_data = owner_data | host_rsp_data_vec[owner*64+:64];
      end
    end
  end

  // Register the answer before it reaches the host registers, because the owners
  // drive it from logic
  reg answer_valid_reg;
  reg [RC_W-1:0] answer_code_reg;
  reg [63:0] answer_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_valid_reg <= 1'b0;
    end else begin
      answer_valid_reg <= ind_busy && owner_answer;
    end
  end

  always @(posedge clk) begin
    if (owner_answer) begin
      answer_code_reg <= owner_code;
      answer_data_reg <= owner_data;
    end
  end

  wire owner_done = (ind_state_reg == IND_WAIT) && answer_valid_reg;
  wire cmd_refused = cmd_start && (!status_init_done || !cmd_known);
  wire ind_done = cmd_refused || owner_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      ind_state_reg <= IND_IDLE;
      ind_owner_reg <= OWNER_ADMIT;
      req_valid_reg <= {OWNERS{1'b0}};
      ind_rc_reg    <= `MTM_RC_OK;
    end else begin
      case (ind_state_reg)
        IND_IDLE: begin
          if (cmd_start) begin
            if (!status_init_done) begin
              ind_rc_reg <= `MTM_RC_BUSY;
            end else if (!cmd_known) begin
              ind_rc_reg <= `MTM_RC_BAD_TABLE;
            end else begin
              ind_state_reg <= IND_REQ;
              ind_owner_reg <= cmd_owner;
              req_valid_reg <= cmd_owner;
            end
          end
        end
        IND_REQ: begin
          if (owner_ready) begin
            req_valid_reg <= {OWNERS{1'b0}};
            ind_state_reg <= IND_WAIT;
          end
        end
        default: begin
          if (owner_done) begin
            ind_state_reg <= IND_IDLE;
            ind_rc_reg    <= answer_code_reg;
          end
        end
      endcase
    end
  end

  // Requests carry a copy of the command, so the host may rewrite the data registers
  always @(posedge clk) begin
    if (cmd_start) begin
      req_op_reg    <= cmd_op;
      req_table_reg <= cmd_table;
      req_field_reg <= cmd_field;
      req_index_reg <= ind_index_reg;
      req_data_reg  <= {ind_data1_reg, ind_data0_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ind_op_reg    <= {`MTM_OP_W{1'b0}};
      ind_table_reg <= {`MTM_TABLE_W{1'b0}};
      ind_field_reg <= {`MTM_FIELD_W{1'b0}};
      ind_index_reg <= 16'd0;
      ind_data0_reg <= 32'd0;
      ind_data1_reg <= 32'd0;
    end else begin
      if (cmd_start) begin
        ind_op_reg    <= cmd_op;
        ind_table_reg <= cmd_table;
        ind_field_reg <= cmd_field;
      end
      if (write_go && (aw_addr_reg == `MTM_REG_IND_INDEX)) begin
        ind_index_reg <= ind_index_word;
      end
      if (owner_done && (req_op_reg == `MTM_OP_READ) && (answer_code_reg == `MTM_RC_OK)) begin
        ind_data0_reg <= answer_data_reg[31:0];
        ind_data1_reg <= answer_data_reg[63:32];
      end else begin
        if (write_go && (aw_addr_reg == `MTM_REG_IND_DATA0)) begin
          ind_data0_reg <= ind_data0_word;
        end
        if (write_go && (aw_addr_reg == `MTM_REG_IND_DATA1)) begin
          ind_data1_reg <= ind_data1_word;
        end
      end
    end
  end

  assign host_req_table     = req_table_reg;
  assign host_req_op        = req_op_reg;
  assign host_req_field     = req_field_reg;
  assign host_req_index     = req_index_reg;
  assign host_req_data      = req_data_reg;
  assign host_req_valid_vec = req_valid_reg;

  // Interrupts
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_event_reg;
  reg init_done_seen_reg;
  reg fatal_seen_reg;
  reg meta_error_reg;
  reg irq_reg;
  reg [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_write_bits = w_data_reg[IRQ_W-1:0] & w_mask[IRQ_W-1:0];
  wire [IRQ_W-1:0] irq_clear = (write_go && (aw_addr_reg == `MTM_REG_IRQ_STATUS)) ?
      irq_write_bits : {IRQ_W{1'b0}};

  always @(*) begin
    irq_set = irq_event_reg;
    irq_set[`MTM_IRQ_INIT_DONE] = status_init_done && !init_done_seen_reg;
    irq_set[`MTM_IRQ_META_ERROR] = meta_error_reg;
    irq_set[`MTM_IRQ_FATAL] = fatal_reg && !fatal_seen_reg;
    irq_set[`MTM_IRQ_CMD_DONE] = ind_done;
    irq_set[`MTM_IRQ_COMMIT] = commit_done;
  end

  // A set in the same cycle as a clear wins, so that no event is lost
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg     <= {IRQ_W{1'b0}};
      irq_event_reg      <= {IRQ_W{1'b0}};
      init_done_seen_reg <= 1'b0;
      fatal_seen_reg     <= 1'b0;
      meta_error_reg     <= 1'b0;
      irq_reg            <= 1'b0;
    end else begin
      irq_status_reg     <= (irq_status_reg & ~irq_clear) | irq_set;
      irq_event_reg      <= irq_event;
      init_done_seen_reg <= status_init_done;
      fatal_seen_reg     <= fatal_reg;
      meta_error_reg     <= meta_error;
      irq_reg            <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign irq = irq_reg;

  // Global counters
  wire [31:0] sent_pkts_lo;
  wire [31:0] sent_pkts_hi;
  wire [31:0] sent_bytes_lo;
  wire [31:0] sent_bytes_hi;
  wire [31:0] enq_pkts_lo;
  wire [31:0] enq_pkts_hi;
  wire [31:0] meta_errors;
  wire [DROP_REASONS*32-1:0] drop_counts;

  mtm_ctrl_counters u_counters (
      .clk             (clk),
      .rst_n           (rst_n),
      .meta_error      (meta_error),
      .enq_count_valid (enq_count_valid),
      .sent_valid      (sent_valid),
      .sent_length     (sent_length),
      .drop_valid_vec  (drop_valid_vec),
      .drop_reason_vec (drop_reason_vec),
      .latch_sent_pkts (read_at_sent_pkts),
      .latch_sent_bytes(read_at_sent_bytes),
      .latch_enq_pkts  (read_at_enq_pkts),
      .sent_pkts_lo    (sent_pkts_lo),
      .sent_pkts_hi    (sent_pkts_hi),
      .sent_bytes_lo   (sent_bytes_lo),
      .sent_bytes_hi   (sent_bytes_hi),
      .enq_pkts_lo     (enq_pkts_lo),
      .enq_pkts_hi     (enq_pkts_hi),
      .meta_errors     (meta_errors),
      .drop_counts     (drop_counts)
  );

  // Read data
  reg [31:0] read_word;
  // Pad the drop counters to a power of two so that every index reads a defined word
  wire [8*32-1:0] drop_words = {32'd0, drop_counts};
  wire [`MTM_AXIL_ADDR_W-3:0] drop_offset = ar_addr_reg[`MTM_AXIL_ADDR_W-1:2] -
      DROP_BASE[`MTM_AXIL_ADDR_W-1:2];

  always @(*) begin
    read_word = 32'd0;
    case (ar_addr_reg)
      `MTM_REG_ID: read_word = `MTM_ID_VALUE;
      `MTM_REG_CTRL: read_word[`MTM_CTRL_SOFT_RESET] = resetting;
      `MTM_REG_STATUS: begin
        read_word[`MTM_STATUS_INIT_DONE] = status_init_done;
        read_word[`MTM_STATUS_RESETTING] = resetting;
        read_word[`MTM_STATUS_FATAL] = fatal_reg;
      end
      `MTM_REG_BUFFER_BASE: read_word[31:23] = buffer_base_reg;
      `MTM_REG_AGE_LIMIT: read_word[TIME_W-1:0] = age_limit_reg;
      `MTM_REG_TIME_TICK: read_word[15:0] = time_tick_reg;
      `MTM_REG_ADMIT_CFG: read_word[3:0] = admit_cfg_reg;
      `MTM_REG_LFSR_SEED: read_word[15:0] = lfsr_seed_reg;
      `MTM_REG_IRQ_STATUS: read_word[IRQ_W-1:0] = irq_status_reg;
      `MTM_REG_IRQ_ENABLE: read_word[IRQ_W-1:0] = irq_enable_reg;
      `MTM_REG_FREE_BUFFERS: read_word[BUF_W:0] = free_buffers;
      `MTM_REG_VERSION: read_word = VERSION_VALUE;
      `MTM_REG_SENT_PKTS_LO: read_word = sent_pkts_lo;
      `MTM_REG_SENT_PKTS_HI: read_word = sent_pkts_hi;
      `MTM_REG_SENT_BYTES_LO: read_word = sent_bytes_lo;
      `MTM_REG_SENT_BYTES_HI: read_word = sent_bytes_hi;
      `MTM_REG_ENQ_PKTS_LO: read_word = enq_pkts_lo;
      `MTM_REG_ENQ_PKTS_HI: read_word = enq_pkts_hi;
      `MTM_REG_META_ERRORS: read_word = meta_errors;
      `MTM_REG_IND_CMD: begin
        read_word[`MTM_IND_OP_MSB:`MTM_IND_OP_LSB] = ind_op_reg;
        read_word[`MTM_IND_TABLE_MSB:`MTM_IND_TABLE_LSB] = ind_table_reg;
        read_word[`MTM_IND_FIELD_MSB:`MTM_IND_FIELD_LSB] = ind_field_reg;
      end
      `MTM_REG_IND_INDEX: read_word[15:0] = ind_index_reg;
      `MTM_REG_IND_DATA0: read_word = ind_data0_reg;
      `MTM_REG_IND_DATA1: read_word = ind_data1_reg;
      `MTM_REG_IND_RC: begin
        read_word[`MTM_IND_RC_PENDING] = ind_busy;
        read_word[RC_W-1:0] = ind_rc_reg;
      end
      `MTM_REG_COMMIT: begin
        read_word[0] = commit_pending_reg;
        read_word[1] = active_bank_reg;
      end
      `MTM_REG_ERRLOG_STATUS: begin
        read_word[4:0] = errlog_count;
        read_word[8]   = errlog_overflow;
      end
      `MTM_REG_ERRLOG_DATA: read_word = errlog_head;
      `MTM_REG_SCRUB_CORRECTED: read_word = scrub_corrected;
      `MTM_REG_SCRUB_UNCORRECTABLE: read_word = scrub_uncorrectable;
      `MTM_REG_AUDIT_STATUS: read_word = audit_status;
      `MTM_REG_AUDIT_HELD: read_word = audit_held;
      `MTM_REG_INTEG_CFG: read_word[1:0] = integ_cfg_reg;
      `MTM_REG_ECC_INJECT: read_word = inject_word;
      default: begin
        if (drop_offset < DROP_REASONS) begin
          read_word = drop_words[drop_offset[2:0]*32+:32];
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (ar_held_reg) begin
      r_data_reg <= read_word;
    end
  end

  // Remove the error log entry that this read returns
  assign errlog_pop = ar_held_reg && (ar_addr_reg == `MTM_REG_ERRLOG_DATA);

endmodule
