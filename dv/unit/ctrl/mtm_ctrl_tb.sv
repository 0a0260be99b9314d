// Host register testbench

`timescale 1ns / 1ps

`include "mtm_defs.vh"

module mtm_ctrl_tb;

  localparam BUF_W = 15;
  localparam TIME_W = 10;
  localparam OWNERS = 6;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg rst_n;

  reg s_axil_awvalid;
  wire s_axil_awready;
  reg [11:0] s_axil_awaddr;
  reg s_axil_wvalid;
  wire s_axil_wready;
  reg [31:0] s_axil_wdata;
  reg [3:0] s_axil_wstrb;
  wire s_axil_bvalid;
  reg s_axil_bready;
  wire [1:0] s_axil_bresp;
  reg s_axil_arvalid;
  wire s_axil_arready;
  reg [11:0] s_axil_araddr;
  wire s_axil_rvalid;
  reg s_axil_rready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;

  wire irq;
  wire [8:0] cfg_buffer_base;
  wire [TIME_W-1:0] cfg_age_limit;
  wire [3:0] cfg_alpha;
  wire [TIME_W-1:0] time_now;
  wire dp_stop;
  wire dp_rst;
  reg [5:0] init_done_vec;
  reg [1:0] idle_vec;
  reg [2:0] fatal_vec;
  reg [BUF_W:0] free_buffers;

  wire [3:0] host_req_table;
  wire [3:0] host_req_op;
  wire [7:0] host_req_field;
  wire [15:0] host_req_index;
  wire [63:0] host_req_data;
  wire [OWNERS-1:0] host_req_valid_vec;
  reg [OWNERS-1:0] host_req_ready_vec;
  reg [OWNERS-1:0] host_rsp_valid_vec;
  reg [OWNERS*4-1:0] host_rsp_code_vec;
  reg [OWNERS*64-1:0] host_rsp_data_vec;

  wire [15:0] cfg_lfsr_seed;
  wire lfsr_load;
  wire commit_pulse;
  reg [1:0] shadow_busy;
  wire cfg_scrub_en;
  wire cfg_audit_en;
  wire [1:0] inject_ram;
  wire inject_double;
  wire inject_arm;
  reg inject_done;
  reg [31:0] errlog_head;
  reg [4:0] errlog_count;
  reg errlog_overflow;
  wire errlog_pop;
  reg [31:0] scrub_corrected;
  reg [31:0] scrub_uncorrectable;
  reg [31:0] audit_status;
  reg [31:0] audit_held;
  reg [11:0] irq_event;

  reg meta_error;
  reg enq_count_valid;
  reg sent_valid;
  reg [13:0] sent_length;
  reg [3:0] drop_valid_vec;
  reg [11:0] drop_reason_vec;

  mtm_ctrl #(
      .BUF_W(BUF_W)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .irq               (irq),
      .cfg_buffer_base   (cfg_buffer_base),
      .cfg_age_limit     (cfg_age_limit),
      .cfg_alpha         (cfg_alpha),
      .time_now          (time_now),
      .dp_stop           (dp_stop),
      .dp_rst            (dp_rst),
      .init_done_vec     (init_done_vec),
      .idle_vec          (idle_vec),
      .fatal_vec         (fatal_vec),
      .free_buffers      (free_buffers),
      .host_req_table    (host_req_table),
      .host_req_op       (host_req_op),
      .host_req_field    (host_req_field),
      .host_req_index    (host_req_index),
      .host_req_data     (host_req_data),
      .host_req_valid_vec(host_req_valid_vec),
      .host_req_ready_vec(host_req_ready_vec),
      .host_rsp_valid_vec(host_rsp_valid_vec),
      .host_rsp_code_vec (host_rsp_code_vec),
      .host_rsp_data_vec (host_rsp_data_vec),
      .cfg_lfsr_seed     (cfg_lfsr_seed),
      .lfsr_load         (lfsr_load),
      .commit_pulse      (commit_pulse),
      .shadow_busy       (shadow_busy),
      .cfg_scrub_en      (cfg_scrub_en),
      .cfg_audit_en      (cfg_audit_en),
      .inject_ram        (inject_ram),
      .inject_double     (inject_double),
      .inject_arm        (inject_arm),
      .inject_done       (inject_done),
      .errlog_head       (errlog_head),
      .errlog_count      (errlog_count),
      .errlog_overflow   (errlog_overflow),
      .errlog_pop        (errlog_pop),
      .scrub_corrected   (scrub_corrected),
      .scrub_uncorrectable(scrub_uncorrectable),
      .audit_status      (audit_status),
      .audit_held        (audit_held),
      .irq_event         (irq_event),
      .meta_error        (meta_error),
      .enq_count_valid   (enq_count_valid),
      .sent_valid        (sent_valid),
      .sent_length       (sent_length),
      .drop_valid_vec    (drop_valid_vec),
      .drop_reason_vec   (drop_reason_vec)
  );

  integer errors = 0;
  integer cycle = 0;
  integer bready_percent = 100;
  integer rready_percent = 100;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2000000) begin
      $error("watchdog expired");
      $fatal(1, "TEST FAILED");
    end
  end

  task automatic check(input [31:0] got, input [31:0] expected, input [8*40-1:0] what);
    begin
      if (got !== expected) begin
        $error("%0s: read %h, expected %h", what, got, expected);
        errors = errors + 1;
      end
    end
  endtask

  // Host master: AW and W in a random order with random gaps
  task automatic axil_write(input [11:0] address, input [31:0] data, input [3:0] strobe);
    integer order;
    integer gap;
    reg aw_done;
    reg w_done;
    begin
      order = $urandom % 3;
      gap = $urandom % 4;
      aw_done = 1'b0;
      w_done = 1'b0;
      s_axil_awaddr <= address;
      s_axil_wdata  <= data;
      s_axil_wstrb  <= strobe;
      if (order != 1) s_axil_awvalid <= 1'b1;
      if (order != 0) s_axil_wvalid <= 1'b1;
      while (!aw_done || !w_done) begin
        @(posedge clk);
        if (s_axil_awvalid && s_axil_awready) begin
          aw_done = 1'b1;
          s_axil_awvalid <= 1'b0;
        end
        if (s_axil_wvalid && s_axil_wready) begin
          w_done = 1'b1;
          s_axil_wvalid <= 1'b0;
        end
        if (gap != 0) begin
          gap = gap - 1;
        end else begin
          if (!aw_done && !(s_axil_awvalid && s_axil_awready)) s_axil_awvalid <= 1'b1;
          if (!w_done && !(s_axil_wvalid && s_axil_wready)) s_axil_wvalid <= 1'b1;
        end
      end
      while (!(s_axil_bvalid && s_axil_bready)) begin
        s_axil_bready <= ($urandom % 100) < bready_percent;
        @(posedge clk);
      end
      if (s_axil_bresp != 2'b00) begin
        $error("write response %b", s_axil_bresp);
        errors = errors + 1;
      end
      s_axil_bready <= 1'b0;
    end
  endtask

  task automatic axil_read(input [11:0] address, output [31:0] data);
    begin
      s_axil_araddr  <= address;
      s_axil_arvalid <= 1'b1;
      @(posedge clk);
      while (!s_axil_arready) @(posedge clk);
      s_axil_arvalid <= 1'b0;
      while (!(s_axil_rvalid && s_axil_rready)) begin
        s_axil_rready <= ($urandom % 100) < rready_percent;
        @(posedge clk);
      end
      data = s_axil_rdata;
      if (s_axil_rresp != 2'b00) begin
        $error("read response %b", s_axil_rresp);
        errors = errors + 1;
      end
      s_axil_rready <= 1'b0;
    end
  endtask

  task automatic read_check(input [11:0] address, input [31:0] expected, input [8*40-1:0] what);
    reg [31:0] data;
    begin
      axil_read(address, data);
      check(data, expected, what);
    end
  endtask

  // Owner models: each keeps a small table and answers after a random delay
  reg [63:0] owner_table[0:OWNERS-1][0:15];
  integer owner_busy[0:OWNERS-1];
  integer owner_delay[0:OWNERS-1];
  reg [3:0] owner_code[0:OWNERS-1];
  reg [63:0] owner_data[0:OWNERS-1];
  integer owner_requests[0:OWNERS-1];
  reg [OWNERS-1:0] owner_stall = 6'b000000;
  reg [OWNERS-1:0] owner_mute = 6'b000000;
  reg [3:0] last_table;
  reg [3:0] last_op;
  reg [7:0] last_field;
  reg [15:0] last_index;
  reg [63:0] last_data;

  always @(posedge clk) begin
    integer owner;
    if (!rst_n) begin
      host_req_ready_vec <= 6'd0;
      host_rsp_valid_vec <= 6'd0;
      for (owner = 0; owner < OWNERS; owner = owner + 1) begin
        owner_busy[owner] = 0;
      end
    end else begin
      host_rsp_valid_vec <= 6'd0;
      for (owner = 0; owner < OWNERS; owner = owner + 1) begin
        if (host_req_valid_vec[owner] && host_req_ready_vec[owner]) begin
          owner_requests[owner] = owner_requests[owner] + 1;
          last_table = host_req_table;
          last_op = host_req_op;
          last_field = host_req_field;
          last_index = host_req_index;
          last_data = host_req_data;
          if (host_req_index >= 16) begin
            owner_code[owner] = `MTM_RC_BAD_INDEX;
            owner_data[owner] = 64'd0;
          end else if (host_req_op == `MTM_OP_WRITE) begin
            owner_table[owner][host_req_index] = host_req_data;
            owner_code[owner] = `MTM_RC_OK;
            owner_data[owner] = 64'd0;
          end else if (host_req_op == `MTM_OP_READ) begin
            owner_code[owner] = `MTM_RC_OK;
            owner_data[owner] = owner_table[owner][host_req_index] ^ {56'd0, host_req_field};
          end else begin
            owner_code[owner] = `MTM_RC_BAD_OP;
            owner_data[owner] = 64'd0;
          end
          // An owner that is still initializing answers BUSY
          if (!init_done_vec[owner]) begin
            owner_code[owner] = `MTM_RC_BUSY;
            owner_data[owner] = 64'd0;
          end
          owner_busy[owner]  = 1;
          owner_delay[owner] = $urandom % 6;
        end
        // Hold a muted owner's request until dp_rst, which it answers with BUSY as qman does
        if (owner_busy[owner] != 0 && owner_mute[owner]) begin
          if (dp_rst) begin
            owner_code[owner]  = `MTM_RC_BUSY;
            owner_data[owner]  = 64'd0;
            owner_delay[owner] = 0;
          end else begin
            owner_delay[owner] = 1;
          end
        end
        if (owner_busy[owner] != 0) begin
          if (owner_delay[owner] == 0) begin
            host_rsp_valid_vec[owner] <= 1'b1;
            host_rsp_code_vec[owner*4+:4] <= owner_code[owner];
            host_rsp_data_vec[owner*64+:64] <= owner_data[owner];
            owner_busy[owner] = 0;
          end else begin
            owner_delay[owner] = owner_delay[owner] - 1;
          end
        end
        host_req_ready_vec[owner] <= (($urandom % 3) == 0) && !owner_stall[owner];
      end
    end
  end

  // Counter event model
  reg [63:0] model_sent_pkts;
  reg [63:0] model_sent_bytes;
  reg [63:0] model_enq_pkts;
  reg [31:0] model_meta;
  reg [31:0] model_drop[0:6];
  integer events_on = 0;
  reg meta_pulse = 1'b0;
  integer event_percent = 50;

  always @(posedge clk) begin
    integer source;
    integer reason;
    reg [32:0] sum;
    if (!rst_n || !events_on) begin
      meta_error <= meta_pulse;
      enq_count_valid <= 1'b0;
      sent_valid <= 1'b0;
      drop_valid_vec <= 4'd0;
    end else begin
      meta_error <= ($urandom % 100) < event_percent;
      enq_count_valid <= ($urandom % 100) < event_percent;
      sent_valid <= ($urandom % 100) < event_percent;
      sent_length <= 1 + $urandom % 9216;
      for (source = 0; source < 4; source = source + 1) begin
        drop_valid_vec[source] <= ($urandom % 100) < event_percent;
        drop_reason_vec[source*3+:3] <= ($urandom % 2) ? 3'd5 : $urandom % 7;
      end
    end
  end

  // Follow the events as the block sees them, two cycles after they are driven
  always @(posedge clk) begin
    integer source;
    reg [32:0] sum;
    if (!rst_n) begin
      model_sent_pkts = 64'd0;
      model_sent_bytes = 64'd0;
      model_enq_pkts = 64'd0;
      model_meta = 32'd0;
      for (source = 0; source < 7; source = source + 1) model_drop[source] = 32'd0;
    end else begin
      if (sent_valid) begin
        model_sent_pkts  = model_sent_pkts + 1;
        model_sent_bytes = model_sent_bytes + sent_length;
      end
      if (enq_count_valid) model_enq_pkts = model_enq_pkts + 1;
      if (meta_error && model_meta != 32'hFFFF_FFFF) model_meta = model_meta + 1;
      for (source = 0; source < 4; source = source + 1) begin
        if (drop_valid_vec[source]) begin
          sum = model_drop[drop_reason_vec[source*3+:3]] + 1;
          model_drop[drop_reason_vec[source*3+:3]] = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
        end
      end
    end
  end

  // Start indirect commands and wait for their return codes
  task automatic command(input [3:0] op, input [3:0] table_id, input [7:0] field,
                         input [15:0] index, input [63:0] data, output [3:0] code,
                         output [63:0] result);
    reg [31:0] word;
    integer polls;
    begin
      axil_write(`MTM_REG_IND_INDEX, {16'd0, index}, 4'hF);
      read_check(`MTM_REG_IND_INDEX, {16'd0, index}, "IND_INDEX");
      axil_write(`MTM_REG_IND_DATA0, data[31:0], 4'hF);
      axil_write(`MTM_REG_IND_DATA1, data[63:32], 4'hF);
      axil_write(`MTM_REG_IND_CMD, {8'd0, field, 4'd0, table_id, 4'd0, op}, 4'hF);
      polls = 0;
      word  = 32'h8000_0000;
      while (word[31]) begin
        axil_read(`MTM_REG_IND_RC, word);
        polls = polls + 1;
        if (polls > 100) begin
          $error("command never finished");
          $fatal(1, "TEST FAILED");
        end
      end
      code = word[3:0];
      axil_read(`MTM_REG_IND_DATA0, word);
      result[31:0] = word;
      axil_read(`MTM_REG_IND_DATA1, word);
      result[63:32] = word;
    end
  endtask

  function integer owner_of(input [3:0] table_id);
    case (table_id)
      `MTM_TBL_ADMIT_QUEUE, `MTM_TBL_BEAM_CAP, `MTM_TBL_GROUP, `MTM_TBL_WRED: owner_of = 0;
      `MTM_TBL_SCHED_QUEUE, `MTM_TBL_SCHED_BEAM: owner_of = 1;
      `MTM_TBL_QUEUE_STATE: owner_of = 2;
      `MTM_TBL_SHAPE_BEAM, `MTM_TBL_SHAPE_QUEUE, `MTM_TBL_SHAPE_LINK: owner_of = 3;
      `MTM_TBL_POLICER: owner_of = 4;
      `MTM_TBL_STATS_QUEUE, `MTM_TBL_STATS_BEAM: owner_of = 5;
      default: owner_of = -1;
    endcase
  endfunction

  // The low word read latches the high word, so a later carry must not show
  task automatic check_latch;
    reg [31:0] low;
    reg [31:0] high;
    reg [63:0] snapshot;
    begin
      s_axil_araddr  <= `MTM_REG_ENQ_PKTS_LO;
      s_axil_arvalid <= 1'b1;
      @(posedge clk);
      while (!s_axil_arready) @(posedge clk);
      s_axil_arvalid <= 1'b0;
      @(posedge clk);
      snapshot = u_dut.u_counters.wide_value[2];
      s_axil_rready <= 1'b1;
      @(posedge clk);
      while (!s_axil_rvalid) @(posedge clk);
      low = s_axil_rdata;
      s_axil_rready <= 1'b0;
      repeat (5) @(posedge clk);
      axil_read(`MTM_REG_ENQ_PKTS_HI, high);
      check(low, snapshot[31:0], "ENQ_PKTS_LO in traffic");
      check(high, snapshot[63:32], "ENQ_PKTS_HI latched in traffic");
    end
  endtask

  task automatic check_counters;
    integer reason;
    begin
      check(u_dut.u_counters.wide_value[0][31:0], model_sent_pkts[31:0], "sent packets");
      check(u_dut.u_counters.wide_value[0][63:32], model_sent_pkts[63:32],
            "sent packets high");
      check(u_dut.u_counters.wide_value[1][31:0], model_sent_bytes[31:0], "sent bytes");
      check(u_dut.u_counters.wide_value[1][63:32], model_sent_bytes[63:32], "sent bytes high");
      check(u_dut.u_counters.wide_value[2][31:0], model_enq_pkts[31:0], "enqueued packets");
      check(u_dut.u_counters.wide_value[2][63:32], model_enq_pkts[63:32],
            "enqueued packets high");
      check(u_dut.u_counters.narrow_value[7], model_meta, "metadata errors");
      for (reason = 0; reason < 7; reason = reason + 1) begin
        check(u_dut.u_counters.narrow_value[reason], model_drop[reason], "drop counter");
      end
    end
  endtask

  // Load a counter and the plus-one copies of its upper 16-bit pieces
  task automatic preset_wide(input integer index, input [63:0] value);
    begin
      u_dut.u_counters.wide_count_reg[index] = value;
      u_dut.u_counters.wide_plus_reg[index] = {
        value[63:48] + 16'd1, value[47:32] + 16'd1, value[31:16] + 16'd1
      };
    end
  endtask

  task automatic preset_narrow(input integer index, input [31:0] value);
    begin
      u_dut.u_counters.narrow_count_reg[index] = value;
      u_dut.u_counters.narrow_plus_reg[index] = value[31:16] + 16'd1;
    end
  endtask

  // Read every counter through the bus while events are stopped
  task automatic read_counters;
    reg [31:0] low;
    reg [31:0] high;
    integer reason;
    begin
      axil_read(`MTM_REG_SENT_PKTS_LO, low);
      axil_read(`MTM_REG_SENT_PKTS_HI, high);
      check(low, model_sent_pkts[31:0], "SENT_PKTS_LO");
      check(high, model_sent_pkts[63:32], "SENT_PKTS_HI");
      axil_read(`MTM_REG_SENT_BYTES_LO, low);
      axil_read(`MTM_REG_SENT_BYTES_HI, high);
      check(low, model_sent_bytes[31:0], "SENT_BYTES_LO");
      check(high, model_sent_bytes[63:32], "SENT_BYTES_HI");
      axil_read(`MTM_REG_ENQ_PKTS_LO, low);
      axil_read(`MTM_REG_ENQ_PKTS_HI, high);
      check(low, model_enq_pkts[31:0], "ENQ_PKTS_LO");
      check(high, model_enq_pkts[63:32], "ENQ_PKTS_HI");
      read_check(`MTM_REG_META_ERRORS, model_meta, "META_ERRORS");
      for (reason = 0; reason < 7; reason = reason + 1) begin
        read_check(`MTM_REG_DROP_BASE + 4 * reason, model_drop[reason], "DROP");
      end
    end
  endtask

  // Drops pass one more register than the other events before they are counted
  task automatic stop_events;
    begin
      events_on = 0;
      repeat (6) @(posedge clk);
    end
  endtask

  // Offer AW, W and AR through the reset, which must accept none of them and answer
  // nothing, and take them at once in the first cycle after it
  task automatic hard_reset;
    integer cycle_in_reset;
    begin
      events_on = 0;
      rst_n <= 1'b0;
      s_axil_awaddr <= `MTM_REG_AGE_LIMIT;
      s_axil_wdata <= 32'h155;
      s_axil_wstrb <= 4'hF;
      s_axil_araddr <= `MTM_REG_ID;
      s_axil_awvalid <= 1'b1;
      s_axil_wvalid <= 1'b1;
      s_axil_arvalid <= 1'b1;
      s_axil_bready <= 1'b1;
      s_axil_rready <= 1'b1;
      for (cycle_in_reset = 0; cycle_in_reset < 3; cycle_in_reset = cycle_in_reset + 1) begin
        @(negedge clk);
        check({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid}, 0,
              "handshake while in reset");
        @(posedge clk);
      end
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid <= 1'b0;
      s_axil_arvalid <= 1'b0;
      s_axil_bready <= 1'b0;
      s_axil_rready <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
      check({s_axil_awready, s_axil_wready, s_axil_arready}, 3'b111,
            "ready in the first cycle after reset");
      @(posedge clk);
    end
  endtask

  // Wait for the soft reset pulse, and fail if it comes too early or not at all
  task automatic expect_reset_pulse(input integer earliest, input integer latest,
                                    input [8*48-1:0] what);
    integer waited;
    begin
      waited = 0;
      while (!dp_rst && waited <= latest) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (!dp_rst) begin
        $error("%0s: no dp_rst within %0d cycles", what, latest);
        errors = errors + 1;
      end else if (waited < earliest) begin
        $error("%0s: dp_rst after %0d cycles, expected %0d or more", what, waited, earliest);
        errors = errors + 1;
      end
      @(posedge clk);
    end
  endtask

  // Run the rest of a soft reset once dp_rst has been seen, and check the return code
  // that the pending command was given
  task automatic finish_soft_reset(input [3:0] code_expected, input [8*48-1:0] what);
    begin
      init_done_vec <= 6'b000000;
      idle_vec <= 2'b00;
      repeat (20) @(posedge clk);
      read_check(`MTM_REG_IND_RC, code_expected, what);
      read_check(`MTM_REG_IRQ_STATUS, 32'h20, "command done interrupt of the pending command");
      read_check(`MTM_REG_STATUS, 32'h2, "STATUS while initializing");
      init_done_vec <= 6'b111111;
      repeat (5) @(posedge clk);
      read_check(`MTM_REG_STATUS, 32'h1, "STATUS after the soft reset");
      read_check(`MTM_REG_CTRL, 32'h0, "CTRL after the soft reset");
      axil_write(`MTM_REG_IRQ_STATUS, 32'hFFF, 4'hF);
    end
  endtask

  // Count the one-cycle pulses that the block sends to the other units
  integer errlog_pops = 0;
  integer commit_pulses = 0;
  integer lfsr_loads = 0;

  always @(posedge clk) begin
    if (errlog_pop) errlog_pops = errlog_pops + 1;
    if (commit_pulse) commit_pulses = commit_pulses + 1;
    if (lfsr_load) lfsr_loads = lfsr_loads + 1;
  end

  task automatic integrity_registers;
    reg [31:0] data;
    integer pops;
    begin
      $display("mtm_ctrl_tb: integrity registers and error injection");
      errlog_head <= 32'h9100_0ABC;
      errlog_count <= 5'd17;
      errlog_overflow <= 1'b1;
      scrub_corrected <= 32'h0000_0123;
      scrub_uncorrectable <= 32'hFFFF_FFFF;
      audit_status <= 32'hC000_7FFE;
      audit_held <= 32'h0000_0002;
      @(posedge clk);
      read_check(`MTM_REG_ERRLOG_STATUS, 32'h111, "ERRLOG_STATUS");
      read_check(`MTM_REG_SCRUB_CORRECTED, 32'h123, "SCRUB_CORRECTED");
      read_check(`MTM_REG_SCRUB_UNCORRECTABLE, 32'hFFFF_FFFF, "SCRUB_UNCORRECTABLE");
      read_check(`MTM_REG_AUDIT_STATUS, 32'hC000_7FFE, "AUDIT_STATUS");
      read_check(`MTM_REG_AUDIT_HELD, 2, "AUDIT_HELD");
      if (errlog_pops != 0) begin
        $error("error log popped by reads of other registers");
        errors = errors + 1;
      end
      pops = errlog_pops;
      read_check(`MTM_REG_ERRLOG_DATA, 32'h9100_0ABC, "ERRLOG_DATA");
      read_check(`MTM_REG_ERRLOG_DATA, 32'h9100_0ABC, "ERRLOG_DATA again");
      check(errlog_pops - pops, 2, "one pop per ERRLOG_DATA read");
      errlog_count <= 5'd0;
      errlog_overflow <= 1'b0;
      errlog_head <= 32'd0;

      axil_write(`MTM_REG_INTEG_CFG, 32'hFFFF_FFFE, 4'hF);
      read_check(`MTM_REG_INTEG_CFG, 2, "INTEG_CFG");
      check({cfg_audit_en, cfg_scrub_en}, 2'b10, "scrub and audit enables");
      axil_write(`MTM_REG_INTEG_CFG, 32'h1, 4'hF);
      check({cfg_audit_en, cfg_scrub_en}, 2'b01, "scrub and audit enables");
      axil_write(`MTM_REG_INTEG_CFG, 32'h3, 4'hF);

      axil_write(`MTM_REG_ECC_INJECT, 32'hFFFF_FE12, 4'hF);
      read_check(`MTM_REG_ECC_INJECT, 32'h0000_0012, "ECC_INJECT not armed");
      axil_write(`MTM_REG_ECC_INJECT, 32'h0000_0100, 4'b0010);
      read_check(`MTM_REG_ECC_INJECT, 32'h0000_0112, "ECC_INJECT armed by its second byte");
      check({inject_arm, inject_double, 2'b00, inject_ram}, 32'h0000_0012 | 32'h20,
            "injection outputs");
      @(posedge clk);
      inject_done <= 1'b1;
      @(posedge clk);
      inject_done <= 1'b0;
      @(posedge clk);
      read_check(`MTM_REG_ECC_INJECT, 32'h0000_0012, "ECC_INJECT after its use");
      check(inject_arm, 0, "inject_arm after inject_done");
      axil_write(`MTM_REG_ECC_INJECT, 32'h0000_0000, 4'hF);

      pops = lfsr_loads;
      axil_write(`MTM_REG_LFSR_SEED, 32'h1234, 4'hF);
      repeat (2) @(posedge clk);
      check(lfsr_loads - pops, 1, "one LFSR load per seed write");
      check(cfg_lfsr_seed, 32'h1234, "seed output");
      axil_write(`MTM_REG_IRQ_STATUS, 32'hFFF, 4'hF);
    end
  endtask

  task automatic commit_sequence;
    reg [31:0] data;
    integer polls;
    begin
      $display("mtm_ctrl_tb: shadow bank commit");
      axil_write(`MTM_REG_IRQ_STATUS, 32'hFFF, 4'hF);
      commit_pulses = 0;
      axil_write(`MTM_REG_COMMIT, 32'h0, 4'hF);
      repeat (6) @(posedge clk);
      check(commit_pulses, 0, "commit pulses for a write of 0");
      read_check(`MTM_REG_COMMIT, 0, "COMMIT after a write of 0");
      fork
        axil_write(`MTM_REG_COMMIT, 32'h1, 4'hF);
        begin
          @(posedge commit_pulse);
          @(posedge clk);
          shadow_busy <= 2'b10;
        end
      join
      read_check(`MTM_REG_COMMIT, 32'h3, "COMMIT pending on bank 1");
      axil_write(`MTM_REG_COMMIT, 32'h1, 4'hF);
      repeat (20) @(posedge clk);
      read_check(`MTM_REG_COMMIT, 32'h3, "COMMIT still pending");
      check(commit_pulses, 1, "no pulse while a commit is pending");
      read_check(`MTM_REG_IRQ_STATUS, 32'h20 & 32'h0, "no commit interrupt while busy");
      shadow_busy <= 2'b01;
      repeat (20) @(posedge clk);
      read_check(`MTM_REG_COMMIT, 32'h3, "COMMIT pending while the shaper is busy");
      shadow_busy <= 2'b00;
      repeat (6) @(posedge clk);
      read_check(`MTM_REG_COMMIT, 32'h2, "COMMIT done on bank 1");
      read_check(`MTM_REG_IRQ_STATUS, 32'h800, "commit interrupt");
      axil_write(`MTM_REG_IRQ_STATUS, 32'h800, 4'hF);

      // Owners that never raise busy still finish the commit
      axil_write(`MTM_REG_COMMIT, 32'h1, 4'hF);
      repeat (8) @(posedge clk);
      read_check(`MTM_REG_COMMIT, 32'h0, "COMMIT done on bank 0");
      check(commit_pulses, 2, "commit pulses");
      read_check(`MTM_REG_IRQ_STATUS, 32'h800, "commit interrupt again");
      axil_write(`MTM_REG_IRQ_STATUS, 32'h800, 4'hF);
    end
  endtask

  // Raise an event in the cycle that the W1C write reaches the status register. The
  // event passes one register first, so it is driven in the cycle before the write.
  task automatic clear_meets_event(input integer source);
    begin
      fork
        axil_write(`MTM_REG_IRQ_STATUS, 32'h1 << source, 4'hF);
        begin
          @(negedge clk);
          while (!((u_dut.aw_held_reg || u_dut.aw_fire) && (u_dut.w_held_reg || u_dut.w_fire) &&
                   !u_dut.write_go))
            @(negedge clk);
          irq_event[source] <= 1'b1;
          @(negedge clk);
          irq_event[source] <= 1'b0;
          check(u_dut.write_go && u_dut.irq_event_reg[source], 1, "event meets the clear");
        end
      join
    end
  endtask

  task automatic interrupt_sources;
    integer source;
    reg [31:0] data;
    begin
      $display("mtm_ctrl_tb: interrupt events raised, masked, cleared and raised again");
      axil_write(`MTM_REG_IRQ_STATUS, 32'hFFF, 4'hF);
      axil_write(`MTM_REG_IRQ_ENABLE, 32'h0, 4'hF);
      for (source = 3; source < 11; source = source + 1) begin
        if (source == `MTM_IRQ_CMD_DONE) continue;
        @(posedge clk);
        irq_event[source] <= 1'b1;
        @(posedge clk);
        irq_event[source] <= 1'b0;
        repeat (4) @(posedge clk);
        read_check(`MTM_REG_IRQ_STATUS, 32'h1 << source, "event sets its bit");
        check(irq, 0, "irq with the source masked");
        axil_write(`MTM_REG_IRQ_ENABLE, 32'h1 << source, 4'hF);
        repeat (2) @(posedge clk);
        check(irq, 1, "irq with the source enabled");
        axil_write(`MTM_REG_IRQ_STATUS, ~(32'h1 << source), 4'hF);
        read_check(`MTM_REG_IRQ_STATUS, 32'h1 << source, "clear of other bits");
        axil_write(`MTM_REG_IRQ_STATUS, 32'h1 << source, 4'hF);
        repeat (2) @(posedge clk);
        read_check(`MTM_REG_IRQ_STATUS, 0, "clear");
        check(irq, 0, "irq after the clear");
        irq_event[source] <= 1'b1;
        @(posedge clk);
        irq_event[source] <= 1'b0;
        repeat (4) @(posedge clk);
        read_check(`MTM_REG_IRQ_STATUS, 32'h1 << source, "event sets its bit again");
        check(irq, 1, "irq raised again");
        clear_meets_event(source);
        repeat (3) @(posedge clk);
        read_check(`MTM_REG_IRQ_STATUS, 32'h1 << source, "clear that meets a new event");
        axil_write(`MTM_REG_IRQ_STATUS, 32'h1 << source, 4'hF);
        repeat (2) @(posedge clk);
        read_check(`MTM_REG_IRQ_STATUS, 0, "clear after the event");
        axil_write(`MTM_REG_IRQ_ENABLE, 32'h0, 4'hF);
      end
      axil_write(`MTM_REG_IRQ_ENABLE, 32'hFF, 4'hF);
    end
  endtask

  reg [31:0] word;
  reg [63:0] result;
  reg [3:0] code;
  integer index;
  integer start_time;
  integer start_cycle;
  integer owner;
  integer table_id;
  integer pass;
  integer wait_cycles;
  reg [31:0] value;

  initial begin
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    init_done_vec <= 6'd0;
    idle_vec <= 2'd0;
    fatal_vec <= 3'd0;
    free_buffers <= 16'd32768;
    shadow_busy <= 2'b00;
    inject_done <= 1'b0;
    errlog_head <= 32'd0;
    errlog_count <= 5'd0;
    errlog_overflow <= 1'b0;
    scrub_corrected <= 32'd0;
    scrub_uncorrectable <= 32'd0;
    audit_status <= 32'd0;
    audit_held <= 32'd0;
    irq_event <= 12'd0;
    for (owner = 0; owner < OWNERS; owner = owner + 1) begin
      owner_requests[owner] = 0;
      for (index = 0; index < 16; index = index + 1) begin
        owner_table[owner][index] = {owner[15:0], index[15:0], 32'hA5C3_0000 + index};
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("mtm_ctrl_tb: reset values and commands before init done");
    read_check(`MTM_REG_ID, `MTM_ID_VALUE, "ID");
    read_check(`MTM_REG_CTRL, 0, "CTRL");
    read_check(`MTM_REG_STATUS, 0, "STATUS before init");
    read_check(`MTM_REG_BUFFER_BASE, 0, "BUFFER_BASE");
    read_check(`MTM_REG_AGE_LIMIT, 0, "AGE_LIMIT");
    read_check(`MTM_REG_TIME_TICK, 96, "TIME_TICK");
    read_check(`MTM_REG_ADMIT_CFG, 6, "ADMIT_CFG");
    read_check(`MTM_REG_LFSR_SEED, 1, "LFSR_SEED");
    read_check(`MTM_REG_IRQ_STATUS, 0, "IRQ_STATUS");
    read_check(`MTM_REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
    read_check(`MTM_REG_FREE_BUFFERS, 32768, "FREE_BUFFERS");
    read_check(`MTM_REG_IND_RC, 0, "IND_RC");
    read_check(`MTM_REG_COMMIT, 0, "COMMIT");
    read_check(`MTM_REG_IND_INDEX, 0, "IND_INDEX");
    read_check(`MTM_REG_INTEG_CFG, 3, "INTEG_CFG");
    read_check(`MTM_REG_ECC_INJECT, 0, "ECC_INJECT");
    read_check(`MTM_REG_ERRLOG_STATUS, 0, "ERRLOG_STATUS");
    // VERSION reads 0.9 before release 1.0 is declared and 1.0 after it
    axil_read(12'h02C, value);
    if (value != 32'h0000_0009 && value != 32'h0000_0100) begin
      $error("VERSION reads 0x%08h, neither 0.9 nor 1.0", value);
      errors = errors + 1;
    end
    read_check(12'h04C, 0, "unmapped below the drop counters");
    read_check(12'h06C, 0, "unmapped past the drop counters");
    read_check(12'hFFC, 0, "unmapped top");
    command(`MTM_OP_READ, `MTM_TBL_SCHED_QUEUE, 0, 3, 0, code, result);
    check(code, `MTM_RC_BUSY, "command before init done");
    if (owner_requests[1] != 0) begin
      $error("a command reached its owner before init done");
      errors = errors + 1;
    end

    $display("mtm_ctrl_tb: init done and its interrupt");
    axil_write(`MTM_REG_IRQ_ENABLE, 32'hFF, 4'hF);
    init_done_vec <= 6'b011111;
    repeat (5) @(posedge clk);
    read_check(`MTM_REG_STATUS, 0, "STATUS with one unit still initializing");
    init_done_vec <= 6'b111111;
    repeat (3) @(posedge clk);
    read_check(`MTM_REG_STATUS, 1, "STATUS after init");
    read_check(`MTM_REG_IRQ_STATUS, 32'h21, "init done and BUSY command interrupts");
    if (!irq) begin
      $error("irq low with init done pending and enabled");
      errors = errors + 1;
    end
    axil_write(`MTM_REG_IRQ_STATUS, 32'h1, 4'hF);
    read_check(`MTM_REG_IRQ_STATUS, 32'h20, "IRQ_STATUS after clearing bit 0");
    axil_write(`MTM_REG_IRQ_STATUS, 32'h20, 4'hF);
    repeat (2) @(posedge clk);
    read_check(`MTM_REG_IRQ_STATUS, 0, "IRQ_STATUS after clear");
    if (irq) begin
      $error("irq high after clear");
      errors = errors + 1;
    end

    $display("mtm_ctrl_tb: read-write registers with byte strobes");
    bready_percent = 40;
    rready_percent = 40;
    axil_write(`MTM_REG_BUFFER_BASE, 32'hFFFF_FFFF, 4'hF);
    read_check(`MTM_REG_BUFFER_BASE, 32'hFF80_0000, "BUFFER_BASE");
    if (cfg_buffer_base != 9'h1FF) begin
      $error("cfg_buffer_base %h", cfg_buffer_base);
      errors = errors + 1;
    end
    axil_write(`MTM_REG_BUFFER_BASE, 32'h0280_0000, 4'b1000);
    read_check(`MTM_REG_BUFFER_BASE, 32'h0280_0000 | 32'h0080_0000, "BUFFER_BASE high byte");
    axil_write(`MTM_REG_AGE_LIMIT, 32'hFFFF_F3A5, 4'hF);
    read_check(`MTM_REG_AGE_LIMIT, 32'h3A5, "AGE_LIMIT");
    axil_write(`MTM_REG_AGE_LIMIT, 32'h0000_0012, 4'b0001);
    read_check(`MTM_REG_AGE_LIMIT, 32'h312, "AGE_LIMIT low byte");
    if (cfg_age_limit != 10'h312) begin
      $error("cfg_age_limit %h", cfg_age_limit);
      errors = errors + 1;
    end
    axil_write(`MTM_REG_LFSR_SEED, 32'h1234_BEEF, 4'hF);
    read_check(`MTM_REG_LFSR_SEED, 32'hBEEF, "LFSR_SEED");
    for (index = 0; index < 16; index = index + 1) begin
      axil_write(`MTM_REG_ADMIT_CFG, index, 4'hF);
      read_check(`MTM_REG_ADMIT_CFG, index, "ADMIT_CFG");
      if (cfg_alpha != ((index > 9) ? 9 : index)) begin
        $error("ADMIT_CFG %0d gives cfg_alpha %0d", index, cfg_alpha);
        errors = errors + 1;
      end
    end
    axil_write(`MTM_REG_ID, 32'h0, 4'hF);
    read_check(`MTM_REG_ID, `MTM_ID_VALUE, "ID after a write");
    axil_write(`MTM_REG_FREE_BUFFERS, 32'h0, 4'hF);
    read_check(`MTM_REG_FREE_BUFFERS, 32768, "FREE_BUFFERS after a write");
    axil_write(`MTM_REG_STATUS, 32'h0, 4'hF);
    read_check(`MTM_REG_STATUS, 1, "STATUS after a write");
    free_buffers <= 16'd1234;
    read_check(`MTM_REG_FREE_BUFFERS, 1234, "FREE_BUFFERS");

    $display("mtm_ctrl_tb: time base");
    for (pass = 0; pass < 4; pass = pass + 1) begin
      value = (pass == 0) ? 96 : (pass == 1) ? 5 : (pass == 2) ? 1 : 0;
      axil_write(`MTM_REG_TIME_TICK, value, 4'hF);
      @(posedge clk);
      start_time  = time_now;
      start_cycle = cycle;
      repeat (960) @(posedge clk);
      index = (time_now - start_time) & 10'h3FF;
      wait_cycles = cycle - start_cycle;
      if (index < wait_cycles / ((value <= 1) ? 1 : value) - 1 ||
          index > wait_cycles / ((value <= 1) ? 1 : value) + 1) begin
        $error("TIME_TICK %0d: time advanced %0d in %0d cycles", value, index, wait_cycles);
        errors = errors + 1;
      end
    end
    axil_write(`MTM_REG_TIME_TICK, 96, 4'hF);

    $display("mtm_ctrl_tb: indirect commands to every owner");
    for (pass = 0; pass < 60; pass = pass + 1) begin
      table_id = $urandom % 16;
      index = $urandom % 20;
      value = $urandom;
      owner = owner_of(table_id);
      command((pass % 2) ? `MTM_OP_READ : `MTM_OP_WRITE, table_id, pass % 3, index, {value, ~value},
              code, result);
      if (owner < 0) begin
        check(code, `MTM_RC_BAD_TABLE, "unknown table");
      end else if (index >= 16) begin
        check(code, `MTM_RC_BAD_INDEX, "index past the table");
      end else begin
        check(code, `MTM_RC_OK, "command");
        check({last_table, last_op, last_field, last_index}, {
              table_id[3:0], (pass % 2) ? `MTM_OP_READ : `MTM_OP_WRITE, 8'(pass % 3), index[15:0]},
              "request fields");
        if (pass % 2) begin
          check(result[31:0], owner_table[owner][index][31:0] ^ (pass % 3), "read data low");
          check(result[63:32], owner_table[owner][index][63:32], "read data high");
        end else begin
          check(last_data[31:0], ~value, "write data low");
          check(last_data[63:32], value, "write data high");
          check(result[31:0], ~value, "IND_DATA0 kept after a write");
        end
      end
      read_check(`MTM_REG_IRQ_STATUS, 32'h20, "command done interrupt");
      axil_write(`MTM_REG_IRQ_STATUS, 32'h20, 4'hF);
    end
    command(`MTM_OP_FLUSH, `MTM_TBL_QUEUE_STATE, 0, 5, 0, code, result);
    check(code, `MTM_RC_BAD_OP, "FLUSH on the model");

    // A second command while one is pending is ignored
    owner_requests[2] = 0;
    owner_stall = 6'b000100;
    axil_write(`MTM_REG_IND_CMD, {8'd0, 8'd1, 4'd0, 4'(`MTM_TBL_QUEUE_STATE), 4'd0, 4'd0}, 4'hF);
    axil_write(`MTM_REG_IND_CMD, {8'd0, 8'd2, 4'd0, 4'(`MTM_TBL_ADMIT_QUEUE), 4'd0, 4'd0}, 4'hF);
    repeat (30) @(posedge clk);
    read_check(`MTM_REG_IND_RC, 32'h8000_0000 | `MTM_RC_BAD_OP, "IND_RC while pending");
    owner_stall = 6'b000000;
    repeat (30) @(posedge clk);
    read_check(`MTM_REG_IND_CMD, {8'd0, 8'd1, 4'd0, 4'(`MTM_TBL_QUEUE_STATE), 4'd0, 4'd0},
               "IND_CMD after an ignored write");
    if (owner_requests[2] != 1 || last_field != 8'd1) begin
      $error("second command while pending was not ignored");
      errors = errors + 1;
    end

    integrity_registers();
    commit_sequence();
    interrupt_sources();

    $display("mtm_ctrl_tb: counters with up to four drops in one cycle");
    bready_percent = 100;
    rready_percent = 100;
    events_on = 1;
    repeat (3000) begin
      @(posedge clk);
      if ($urandom % 500 == 0) check_latch();
    end
    stop_events();
    check_counters();
    read_counters();

    $display("mtm_ctrl_tb: saturation and carries");
    preset_narrow(5, 32'hFFFF_FFF0);
    model_drop[5] = 32'hFFFF_FFF0;
    preset_narrow(7, 32'hFFFF_FFF8);
    model_meta = 32'hFFFF_FFF8;
    preset_wide(1, 64'h0000_0000_FFFF_F000);
    model_sent_bytes = 64'h0000_0000_FFFF_F000;
    preset_wide(2, 64'h0000_FFFF_FFFF_FFF0);
    model_enq_pkts = 64'h0000_FFFF_FFFF_FFF0;
    events_on = 1;
    event_percent = 80;
    repeat (5) check_latch();
    repeat (100) @(posedge clk);
    stop_events();
    check_counters();
    read_counters();
    check(model_drop[5], 32'hFFFF_FFFF, "error drops saturated");
    check(model_meta, 32'hFFFF_FFFF, "metadata errors saturated");

    $display("mtm_ctrl_tb: metadata error and fatal interrupts");
    axil_write(`MTM_REG_IRQ_STATUS, 32'hFFF, 4'hF);
    repeat (2) @(posedge clk);
    read_check(`MTM_REG_IRQ_STATUS, 0, "IRQ_STATUS cleared");
    axil_write(`MTM_REG_IRQ_ENABLE, 32'h02, 4'hF);
    @(posedge clk);
    meta_pulse = 1'b1;
    @(posedge clk);
    meta_pulse = 1'b0;
    repeat (4) @(posedge clk);
    read_check(`MTM_REG_IRQ_STATUS, 32'h02, "metadata error interrupt");
    if (!irq) begin
      $error("irq low with a metadata error enabled");
      errors = errors + 1;
    end
    axil_write(`MTM_REG_IRQ_ENABLE, 32'h00, 4'hF);
    repeat (3) @(posedge clk);
    if (irq) begin
      $error("irq high with nothing enabled");
      errors = errors + 1;
    end
    fatal_vec <= 3'b010;
    repeat (3) @(posedge clk);
    read_check(`MTM_REG_STATUS, 32'h5, "STATUS with a fatal error");
    read_check(`MTM_REG_IRQ_STATUS, 32'h06, "fatal interrupt");
    fatal_vec <= 3'b000;
    axil_write(`MTM_REG_IRQ_STATUS, 32'h06, 4'hF);

    $display("mtm_ctrl_tb: soft reset sequence");
    axil_write(`MTM_REG_AGE_LIMIT, 32'h55, 4'hF);
    axil_write(`MTM_REG_CTRL, 32'h2, 4'hF);
    @(posedge clk);
    if (!dp_stop) begin
      $error("dp_stop low after SOFT_RESET");
      errors = errors + 1;
    end
    read_check(`MTM_REG_STATUS, 32'h2, "STATUS while stopping");
    read_check(`MTM_REG_CTRL, 32'h2, "CTRL while resetting");
    command(`MTM_OP_READ, `MTM_TBL_SCHED_QUEUE, 0, 1, 0, code, result);
    check(code, `MTM_RC_BUSY, "command while resetting");
    idle_vec <= 2'b01;
    repeat (50) @(posedge clk);
    if (dp_rst) begin
      $error("dp_rst before both units were idle");
      errors = errors + 1;
    end
    idle_vec <= 2'b11;
    wait_cycles = 0;
    while (!dp_rst && wait_cycles < 20) begin
      @(posedge clk);
      wait_cycles = wait_cycles + 1;
    end
    if (!dp_rst) begin
      $error("no dp_rst after the units went idle");
      errors = errors + 1;
    end
    @(posedge clk);
    if (dp_rst) begin
      $error("dp_rst longer than one cycle");
      errors = errors + 1;
    end
    init_done_vec <= 6'b000000;
    idle_vec <= 2'b00;
    repeat (100) @(posedge clk);
    read_check(`MTM_REG_STATUS, 32'h2, "STATUS while initializing again");
    if (!dp_stop) begin
      $error("dp_stop fell before init done");
      errors = errors + 1;
    end
    init_done_vec <= 6'b111111;
    repeat (5) @(posedge clk);
    if (dp_stop) begin
      $error("dp_stop still high after init done");
      errors = errors + 1;
    end
    read_check(`MTM_REG_STATUS, 32'h1, "STATUS after the soft reset");
    read_check(`MTM_REG_CTRL, 32'h0, "CTRL after the soft reset");
    read_check(`MTM_REG_IRQ_STATUS, 32'h21, "init done interrupt after the soft reset");
    read_check(`MTM_REG_AGE_LIMIT, 32'h55, "AGE_LIMIT kept");
    read_counters();
    command(`MTM_OP_READ, `MTM_TBL_ADMIT_QUEUE, 1, 2, 0, code, result);
    check(code, `MTM_RC_OK, "command after the soft reset");

    $display("mtm_ctrl_tb: soft reset over a FLUSH that waits for the datapath");
    axil_write(`MTM_REG_IRQ_STATUS, 32'hFFF, 4'hF);
    owner_requests[2] = 0;
    owner_mute <= 6'b000100;
    axil_write(`MTM_REG_IND_INDEX, 32'd5, 4'hF);
    axil_write(`MTM_REG_IND_CMD, {
               8'd0, 8'd0, 4'd0, 4'(`MTM_TBL_QUEUE_STATE), 4'd0, 4'(`MTM_OP_FLUSH)}, 4'hF);
    repeat (40) @(posedge clk);
    read_check(`MTM_REG_IND_RC, 32'h8000_0000, "FLUSH pending before the soft reset");
    axil_write(`MTM_REG_CTRL, 32'h2, 4'hF);
    idle_vec <= 2'b11;
    expect_reset_pulse(0, 20, "FLUSH pending");
    finish_soft_reset(`MTM_RC_BUSY, "FLUSH cut off by the soft reset");
    if (owner_requests[2] != 1) begin
      $error("the FLUSH reached qman %0d times", owner_requests[2]);
      errors = errors + 1;
    end
    owner_mute <= 6'b000000;
    command(`MTM_OP_READ, `MTM_TBL_QUEUE_STATE, 1, 4, 0, code, result);
    check(code, `MTM_RC_OK, "queue-state command after the cut FLUSH");
    axil_write(`MTM_REG_IRQ_STATUS, 32'hFFF, 4'hF);

    $display("mtm_ctrl_tb: soft reset over a queue-state command not yet taken");
    owner_stall <= 6'b000100;
    axil_write(`MTM_REG_IND_CMD, {
               8'd0, 8'd1, 4'd0, 4'(`MTM_TBL_QUEUE_STATE), 4'd0, 4'(`MTM_OP_READ)}, 4'hF);
    axil_write(`MTM_REG_CTRL, 32'h2, 4'hF);
    idle_vec <= 2'b11;
    expect_reset_pulse(0, 20, "queue-state request waiting");
    owner_stall <= 6'b000000;
    finish_soft_reset(`MTM_RC_BUSY, "queue-state read taken while initializing");

    $display("mtm_ctrl_tb: a command to another owner holds the soft reset until it returns");
    owner_stall <= 6'b000010;
    axil_write(`MTM_REG_IND_CMD, {
               8'd0, 8'd0, 4'd0, 4'(`MTM_TBL_SCHED_QUEUE), 4'd0, 4'(`MTM_OP_READ)}, 4'hF);
    axil_write(`MTM_REG_CTRL, 32'h2, 4'hF);
    idle_vec <= 2'b11;
    fork
      begin
        repeat (60) @(posedge clk);
        owner_stall <= 6'b000000;
      end
      expect_reset_pulse(60, 100, "scheduler command pending");
    join
    finish_soft_reset(`MTM_RC_OK, "scheduler command answered before the pulse");

    $display("mtm_ctrl_tb: hard reset in mid-traffic");
    events_on = 1;
    fork
      begin
        repeat (20) axil_write(`MTM_REG_IND_DATA1, $urandom, 4'hF);
      end
      begin
        repeat (37) @(posedge clk);
      end
    join_any
    // Stop the writer before the reset, so that no write of it lands afterwards
    disable fork;
    hard_reset();
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b0;
    repeat (3) @(posedge clk);
    read_check(`MTM_REG_AGE_LIMIT, 0, "AGE_LIMIT after rst_n");
    read_check(`MTM_REG_IND_DATA1, 0, "IND_DATA1 after rst_n");
    read_check(`MTM_REG_SENT_PKTS_LO, 0, "SENT_PKTS after rst_n");
    read_check(`MTM_REG_STATUS, 1, "STATUS after rst_n");
    read_check(`MTM_REG_TIME_TICK, 96, "TIME_TICK after rst_n");

    $display("mtm_ctrl_tb: %0d errors", errors);
    if (errors != 0) begin
      $error("TEST FAILED with %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
