// Malaga-TM top-level testbench

`include "mtm_defs.vh"

module tb_top;
  import mtm_tb_pkg::*;

  localparam int BEAMS = 32;
  localparam longint DEFAULT_CYCLE_LIMIT = 5_000_000;
  localparam int STALL_LIMIT = 200_000;
  localparam int POLL_LIMIT = 200_000;
  localparam int DRAIN_QUIET = 2000;
  localparam int RESET_CYCLES = 16;
  localparam int BUFFER_COUNT = 32768;
  localparam int RACE_LEAD = 16;
  localparam logic [31:0] DEFAULT_BUFFER_BASE = 32'h8000_0000;

  // Clock and reset. Time units are left to the simulator, because every check
  // and every file counts clock cycles.
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Packet input
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [`MTM_DATA_W-1:0] s_axis_tdata;
  logic [`MTM_KEEP_W-1:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic [`MTM_TUSER_IN_W-1:0] s_axis_tuser;

  // Packet output
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [`MTM_DATA_W-1:0] m_axis_tdata;
  logic [`MTM_KEEP_W-1:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [`MTM_TDEST_W-1:0] m_axis_tdest;
  logic [`MTM_TUSER_OUT_W-1:0] m_axis_tuser;
  logic [BEAMS-1:0] xoff;

  // Packet buffer memory
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [`MTM_AXI_ID_W-1:0] m_axi_awid;
  logic [`MTM_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [`MTM_DATA_W-1:0] m_axi_wdata;
  logic [`MTM_KEEP_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [`MTM_AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [`MTM_AXI_ID_W-1:0] m_axi_arid;
  logic [`MTM_AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [`MTM_AXI_ID_W-1:0] m_axi_rid;
  logic [`MTM_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  // Host registers
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [`MTM_AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [`MTM_AXIL_ADDR_W-1:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  mtm_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tdest  (m_axis_tdest),
      .m_axis_tuser  (m_axis_tuser),
      .xoff          (xoff),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  mtm_tb_source u_source (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata),
      .tkeep (s_axis_tkeep),
      .tlast (s_axis_tlast),
      .tuser (s_axis_tuser)
  );

  mtm_tb_sink #(
      .BEAMS(BEAMS)
  ) u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tkeep (m_axis_tkeep),
      .tlast (m_axis_tlast),
      .tdest (m_axis_tdest),
      .tuser (m_axis_tuser),
      .xoff  (xoff)
  );

  mtm_tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  mtm_tb_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  // Run settings
  string       case_dir;
  string       out_dir;
  int unsigned seed;
  longint      cycle_limit = DEFAULT_CYCLE_LIMIT;
  bit          base_in_script;
  bit          init_seen;
  bit          finishing;
  int          resets_fd;
  bit          audit_at_end;
  int          stats_fd;
  int          errlog_fd;
  int          irq_fd;
  int          irq_read_fd;
  int          runs_fd;
  int          host_log_fd;
  longint      command_cycle;

  // Activity seen at the ports
  int unsigned     quiet_cycles;
  int unsigned     stall_cycles;
  longint unsigned w_idle_cycles;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // Watch the data ports for progress, quiet periods and W gaps
  always @(posedge clk) begin
    bit datapath;
    bit host;
    datapath = (s_axis_tvalid && s_axis_tready) || (m_axis_tvalid && m_axis_tready) ||
               (m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready) ||
               (m_axi_bvalid && m_axi_bready) || (m_axi_arvalid && m_axi_arready) ||
               (m_axi_rvalid && m_axi_rready);
    host = (s_axil_bvalid && s_axil_bready) || (s_axil_rvalid && s_axil_rready);

    if (datapath || u_mem.outstanding() != 0) quiet_cycles <= 0;
    else quiet_cycles <= quiet_cycles + 1;

    if (datapath || host || !rst_n) stall_cycles <= 0;
    else if (s_axis_tvalid || u_mem.outstanding() != 0) stall_cycles <= stall_cycles + 1;
    else stall_cycles <= 0;

    if (rst_n && init_seen && !m_axi_wvalid && u_source.beats_sent > u_mem.w_beats)
      w_idle_cycles <= w_idle_cycles + 1;
  end

  // Count first beats on s_axis and remember the last rise of irq
  bit     in_packet;
  longint sop_count;
  longint sop_cycle;
  longint irq_rise_cycle = -1;
  logic   irq_seen;
  longint axil_aw_cycle;
  longint axil_w_cycle;
  longint axil_ar_cycle;

  always @(posedge clk) begin
    if (!rst_n) in_packet <= 1'b0;
    else if (s_axis_tvalid && s_axis_tready) begin
      if (!in_packet) begin
        sop_count <= sop_count + 1;
        sop_cycle <= now_cycle();
      end
      in_packet <= !s_axis_tlast;
    end
    irq_seen <= irq;
    if (s_axil_awvalid && s_axil_awready) axil_aw_cycle <= now_cycle();
    if (s_axil_wvalid && s_axil_wready) axil_w_cycle <= now_cycle();
    if (s_axil_arvalid && s_axil_arready) axil_ar_cycle <= now_cycle();
    if (irq && !irq_seen) irq_rise_cycle <= now_cycle();
  end

  // Keep the last HISTORY cycles of irq, m_axis and s_axis for the exact-cycle checks,
  // indexed by cycle_count so that cycles before cycle 0 have a slot too
  localparam int HISTORY = 256;
  localparam int EDGE_SPAN = 64;
  localparam int INIT_WATCH = 40000;
  localparam int RREADY_WATCH = 1000;
  bit     irq_at[HISTORY];
  bit     m_beat_at[HISTORY];
  bit     m_ready_at[HISTORY];
  bit     m_valid_at[HISTORY];
  bit     m_last_at[HISTORY];
  bit     m_error_at[HISTORY];
  bit     m_open_at[HISTORY];
  bit     s_offer_at[HISTORY];
  bit     s_first_at[HISTORY];
  bit     m_open;
  bit     s_offering;

  function automatic int slot(input longint cycle);
    return int'((cycle + cycle_base) % HISTORY);
  endfunction

  always @(posedge clk) begin
    int index;
    bit first_offer;
    index = slot(now_cycle());
    first_offer = rst_n && s_axis_tvalid && !in_packet;
    irq_at[index] = irq;
    m_valid_at[index] = rst_n && m_axis_tvalid;
    m_ready_at[index] = m_axis_tready;
    m_beat_at[index] = rst_n && m_axis_tvalid && m_axis_tready;
    m_last_at[index] = m_axis_tlast;
    m_error_at[index] = m_axis_tuser[0];
    m_open_at[index] = m_open;
    s_offer_at[index] = first_offer && !s_offering;
    s_first_at[index] = first_offer && s_axis_tready;
    if (!rst_n) m_open = 1'b0;
    else if (m_axis_tvalid && m_axis_tready) m_open = !m_axis_tlast;
    s_offering = first_offer && !s_axis_tready;
  end

  // Log runs of back-to-back beats of one beam on m_axis, for the shaping window checks
  longint      run_first = -1;
  longint      run_last;
  logic [4:0]  run_beam;
  longint      run_bytes;

  always @(posedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      if (run_first >= 0 && run_beam == m_axis_tdest && run_last == now_cycle() - 1) begin
        run_last = now_cycle();
        run_bytes += lanes(m_axis_tkeep);
      end else begin
        write_run();
        run_first = now_cycle();
        run_last  = now_cycle();
        run_beam  = m_axis_tdest;
        run_bytes = lanes(m_axis_tkeep);
      end
    end
  end

  function automatic void write_run();
    if (run_first >= 0 && runs_fd != 0)
      $fwrite(runs_fd, "%0d %0d %0d %0d\n", run_first, run_last, run_beam, run_bytes);
    run_first = -1;
  endfunction

  // Stop a run that hangs or runs past its limit
  always @(posedge clk) begin
    if (!finishing && stall_cycles > STALL_LIMIT) begin
      fail($sformatf("no progress at any port for %0d cycles (s_axis_tvalid %0d, %0d AXI4 bursts open)",
                     STALL_LIMIT, s_axis_tvalid, u_mem.outstanding()));
      finish_run(1'b0);
    end
    if (!finishing && init_seen && now_cycle() > cycle_limit) begin
      fail($sformatf("run passed its cycle limit of %0d", cycle_limit));
      finish_run(1'b0);
    end
    if (!finishing && error_count >= error_limit) begin
      note("too many errors, stopping");
      finish_run(1'b0);
    end
  end

  // Register access with the side effects the testbench tracks
  task automatic reg_write(input logic [11:0] address, input logic [31:0] data);
    u_host.write(address, data);
    if (address == `MTM_REG_BUFFER_BASE) u_mem.base = data & 32'hFF80_0000;
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data);
    u_host.read(address, data);
  endtask

  task automatic read64(input logic [11:0] address, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(address, low);
    reg_read(address + 12'h4, high);
    value = {high, low};
  endtask

  // Poll STATUS until INIT_DONE reads 1
  task automatic wait_init(input bit set_base);
    logic [31:0] status;
    int waited = 0;
    forever begin
      reg_read(`MTM_REG_STATUS, status);
      if (status[`MTM_STATUS_INIT_DONE]) break;
      if (waited > POLL_LIMIT) begin
        fail($sformatf("STATUS.INIT_DONE still 0 after %0d cycles", waited));
        finish_run(1'b0);
      end
      repeat (16) @(posedge clk);
      waited += 16;
    end
    note($sformatf("INIT_DONE read as 1 (STATUS 0x%08h), %0d cycles after the clock started",
                   status, cycle_count));
    if (set_base) cycle_base = cycle_count + 1;
    init_seen = 1'b1;
    if (!base_in_script) reg_write(`MTM_REG_BUFFER_BASE, DEFAULT_BUFFER_BASE);
  endtask

  // Hardware reset counts and checks
  bit          check_reset_ports;
  bit          reset_check;
  int unsigned reset_low_cycles;
  int unsigned reset_open_bursts;
  int unsigned reset_input_cuts;
  int unsigned reset_lite_lost;

  // Hardware reset of the block and the memory. With words "wr <addr> <data>" or
  // "rd <addr>" after "rst", that access is started first and the reset falls in the
  // cycle after its address handshake, so the access has no response yet.
  task automatic hard_reset(input int cycles, input string words[$]);
    longint start;
    int unsigned accesses;
    bit access_open;

    // Start the access that the reset will cut
    accesses = u_host.accesses;
    if (words.size() > 2 && (words[1] == "wr" || words[1] == "rd")) begin
      logic [11:0] address = 12'(hex(words[2]));
      logic [31:0] data = (words.size() > 3) ? 32'(hex(words[3])) : '0;
      access_open = 1'b1;
      if (words[1] == "wr")
        fork
          u_host.write(address, data, 1'b1);
        join_none
      else
        fork
          begin
            logic [31:0] ignored;
            u_host.read(address, ignored);
          end
        join_none
      do @(posedge clk);
      while (!((s_axil_awvalid && s_axil_awready) || (s_axil_arvalid && s_axil_arready)));
    end

    rst_n <= 1'b0;
    start = now_cycle() + 1;
    reset_check = check_reset_ports;
    reset_low_cycles = 0;
    if (u_mem.outstanding() != 0 || m_axi_awvalid || m_axi_arvalid || m_axi_wvalid)
      reset_open_bursts++;
    if (in_packet || (s_axis_tvalid && !s_axis_tlast)) reset_input_cuts++;
    u_host.idle();
    u_mem.base = 32'h0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    if (resets_fd != 0) $fwrite(resets_fd, "%0d %0d hard\n", start, now_cycle());

    // Check that the cut access got no response
    if (access_open) begin
      @(posedge clk);
      if (u_host.accesses != accesses)
        fail($sformatf("s_axil %s cut by rst_n got a response", words[1]));
      else reset_lite_lost++;
    end
  endtask

  // Check the ports while rst_n is low. The master outputs are checked from the
  // second cycle, because they fall at the first edge that samples rst_n low.
  always @(posedge clk) begin
    if (!rst_n && reset_check) begin
      reset_low_cycles <= reset_low_cycles + 1;
      if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0 ||
          s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0)
        fail($sformatf("s_axil ready or valid not low in reset (AW %b W %b AR %b B %b R %b)",
                       s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid,
                       s_axil_rvalid));
      if (reset_low_cycles > 0) begin
        if (s_axis_tready !== 1'b0) fail("s_axis_tready not low in reset");
        if (m_axis_tvalid !== 1'b0) fail("m_axis_tvalid not low in reset");
        if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_arvalid !== 1'b0 ||
            m_axi_bready !== 1'b0 || m_axi_rready !== 1'b0)
          fail("memory master valid or ready not low in reset");
      end
    end
    if (rst_n) reset_check <= 1'b0;
  end

  int unsigned soft_first_beats;
  int unsigned soft_quiet_checks;

  // Cycles from the CTRL write to the waiting first beat in the last aimed soft reset
  localparam int NO_AIM = -100000;
  localparam int AIM_MEASURE = -99999;
  longint soft_zero_last = -1;

  // Check for m_axis beats and memory requests between a soft reset and the next
  // first beat
  bit soft_quiet;

  always @(posedge clk) begin
    if (soft_quiet && rst_n) begin
      if (s_axis_tvalid && s_axis_tready && !in_packet) soft_quiet <= 1'b0;
      else if (m_axis_tvalid || m_axi_awvalid || m_axi_arvalid || m_axi_wvalid)
        fail($sformatf("after the soft reset, %s before any packet was taken",
                       m_axis_tvalid ? "m_axis_tvalid" : "a memory request"));
    end
  end

  // Datapath reset through CTRL.SOFT_RESET, polled every poll_cycles. With a
  // sop_offset of 0 or more, the write starts that many cycles after the next first
  // beat taken on s_axis, with AW and W together.
  task automatic soft_reset(input int poll_cycles = 16, input int sop_offset = -1,
                            input bit ports = 1'b0, input int release_percent = -1,
                            input int bound = POLL_LIMIT, input int write_bound = -1,
                            input int lead = -1, input bit edges = 1'b0,
                            input int aim = NO_AIM, input int aim_expected = 0);
    logic [31:0] status;
    logic [31:0] control;
    longint start;
    longint first_beats;
    longint set_read;
    longint clear_read;
    longint write_beats;
    longint write_cycle;
    longint beats_sample;
    bit waiting;
    bit waiting_sample;
    int waited = 0;
    logic [31:0] placed = '0;
    longint placed_at = -1;
    longint aim_target = -1;

    // Place the write after a first beat
    if (sop_offset >= 0) begin
      first_beats = sop_count;
      while (sop_count == first_beats) begin
        if (waited > POLL_LIMIT) begin
          fail($sformatf("no first beat on s_axis within %0d cycles for softrst", waited));
          finish_run(1'b0);
        end
        @(posedge clk);
        waited++;
      end
      repeat (sop_offset) @(posedge clk);
      waited = 0;
    end

    // Place the write lead cycles before the next first beat that the source offers
    if (lead >= 0) wait_sop_lead(-lead);

    start = now_cycle() + 1;
    u_host.write(`MTM_REG_CTRL, 32'h1 << `MTM_CTRL_SOFT_RESET, sop_offset >= 0 || lead >= 0);
    command_cycle = u_host.write_cycle;
    write_cycle = u_host.write_cycle;
    write_beats = sop_count;
    if (edges) check_edges(write_cycle, lead);
    reg_read(`MTM_REG_STATUS, status);
    reg_read(`MTM_REG_CTRL, control);
    if (!status[`MTM_STATUS_RESETTING])
      fail($sformatf("STATUS 0x%08h right after CTRL.SOFT_RESET, RESETTING not set", status));
    if (status[`MTM_STATUS_RESETTING] && !control[`MTM_CTRL_SOFT_RESET])
      fail($sformatf("CTRL 0x%08h reads SOFT_RESET 0 while RESETTING is set", control));

    // Release a stalled sink only once the reset has been seen to start
    if (release_percent >= 0) begin
      u_sink.set_ready(-1, 32'(release_percent));
      note($sformatf("sinks take beats at %0d%% from cycle %0d", release_percent, now_cycle()));
    end

    // Check that an indirect command is refused while the datapath is in reset
    if (ports && status[`MTM_STATUS_RESETTING]) begin
      string busy_words[$] = '{"ind", "READ", "SCHED_QUEUE", "QUANTUM", "0", "0", "BUSY"};
      indirect(busy_words);
      reg_read(`MTM_REG_STATUS, status);
      if (!status[`MTM_STATUS_RESETTING])
        fail("RESETTING cleared during the BUSY check, so the check proves nothing");
    end

    // Sample the source just before each read of STATUS, and keep the sample of the
    // last read that found RESETTING set. A sample taken after that read returns
    // can miss a first beat that the block took while the read completed.
    set_read = u_host.read_cycle;
    waiting = s_axis_tvalid && !in_packet;
    first_beats = sop_count;

    // Place one STATUS read from the first beat of the previous aimed soft reset. It
    // counts as a poll, so a RESETTING set that it sees moves the bracket.
    if (aim > AIM_MEASURE && soft_zero_last >= 0) begin
      aim_target = write_cycle + soft_zero_last + aim;
      while (now_cycle() + 1 < aim_target) @(posedge clk);
      waiting_sample = s_axis_tvalid && !in_packet;
      beats_sample = sop_count;
      reg_read(`MTM_REG_STATUS, placed);
      placed_at = u_host.read_cycle;
      status = placed;
      if (placed[`MTM_STATUS_RESETTING]) begin
        set_read = placed_at;
        waiting = waiting_sample;
        first_beats = beats_sample;
      end
    end
    while (status[`MTM_STATUS_RESETTING]) begin
      if (waited > bound) begin
        fail($sformatf("STATUS.RESETTING still set %0d cycles after soft reset", waited));
        finish_run(1'b0);
      end
      set_read = u_host.read_cycle;
      repeat (poll_cycles) @(posedge clk);
      waited += poll_cycles;
      waiting_sample = s_axis_tvalid && !in_packet;
      beats_sample = sop_count;
      reg_read(`MTM_REG_STATUS, status);
      if (status[`MTM_STATUS_RESETTING]) begin
        waiting = waiting_sample;
        first_beats = beats_sample;
      end
    end
    clear_read = u_host.read_cycle;

    // Bound the clear from the CTRL write. A read returns the register as it is in the
    // cycle after its AR handshake, so the clear lies after the last read that found
    // RESETTING set and no later than the first that found it clear.
    note($sformatf("RESETTING cleared %0d to %0d cycles after the CTRL write of cycle %0d",
                   set_read + 2 - write_cycle, clear_read + 1 - write_cycle, write_cycle));
    if (write_bound >= 0 && clear_read + 1 - write_cycle > write_bound)
      fail($sformatf("RESETTING cleared %0d to %0d cycles after the CTRL write, bound %0d",
                     set_read + 2 - write_cycle, clear_read + 1 - write_cycle, write_bound));

    // Arm the quiet check unless a first beat came after the sample of the last read
    // of RESETTING set. That beat can belong to a packet taken once the reset ended,
    // while a beat taken earlier in the reset belongs to a packet the reset discards.
    if (ports && sop_count == first_beats) begin
      soft_quiet = 1'b1;
      soft_quiet_checks++;
      note($sformatf("quiet ports checked from cycle %0d until the next first beat (%0d first beats since the write)",
                     now_cycle(), sop_count - write_beats));
    end else if (ports) begin
      note("a first beat was taken as the reset ended, so the ports are not checked for quiet");
    end

    // Check that the packet open at the write ended within the reset
    if (ports && in_packet && sop_cycle < set_read + 2)
      fail($sformatf("s_axis packet of first beat %0d still open when RESETTING read clear for cycle %0d",
                     sop_cycle, clear_read + 1));

    // Check that a first beat that waited is taken in cycle 0, which lies after the
    // last read of RESETTING set and no later than the cycle the first clear read returned
    if (ports && poll_cycles == 1 && waiting && !status[`MTM_STATUS_FATAL]) begin
      repeat (4) @(posedge clk);
      if (sop_count == first_beats)
        fail($sformatf("no first beat taken by cycle %0d, though one waited and RESETTING read clear for cycle %0d",
                       now_cycle(), clear_read + 1));
      else if (sop_cycle < set_read + 2 || sop_cycle > clear_read + 1)
        fail($sformatf("first beat after the soft reset taken in cycle %0d, expected %0d to %0d",
                       sop_cycle, set_read + 2, clear_read + 1));
      else begin
        soft_first_beats++;
        note($sformatf("waiting first beat taken in cycle %0d, RESETTING read set for %0d and clear for %0d",
                       sop_cycle, set_read + 1, clear_read + 1));
      end
    end else if (ports && poll_cycles == 1) begin
      note("no first beat waited through the soft reset");
    end

    // Check the placed read against the cycle in which the waiting first beat was taken
    if (aim != NO_AIM) begin
      longint zero = (sop_count != write_beats) ? sop_cycle - write_cycle : -1;
      if (aim == AIM_MEASURE)
        note($sformatf("softrst aim: waiting first beat taken in h + %0d", zero));
      else if (soft_zero_last < 0)
        fail("softrst aim: no earlier aimed soft reset to place the read from");
      else if (placed_at != aim_target || zero != soft_zero_last)
        fail($sformatf("softrst aim: AR in h + %0d with the first beat in h + %0d, aimed at h + %0d from h + %0d",
                       placed_at - write_cycle, zero, aim_target - write_cycle, soft_zero_last));
      else if (32'(placed[`MTM_STATUS_RESETTING]) != 32'(aim_expected))
        fail($sformatf("softrst aim: STATUS 0x%08h with AR %0d cycles from the first beat taken in h + %0d, expected RESETTING %0d",
                       placed, aim, zero, aim_expected));
      else
        note($sformatf("softrst aim: STATUS 0x%08h with AR %0d cycles from the first beat taken in h + %0d",
                       placed, aim, zero));
      if (zero >= 0) soft_zero_last = zero;
    end
    reg_read(`MTM_REG_CTRL, control);
    if (control[`MTM_CTRL_SOFT_RESET])
      fail($sformatf("CTRL 0x%08h reads SOFT_RESET 1 after RESETTING cleared", control));
    if (resets_fd != 0) $fwrite(resets_fd, "%0d %0d soft\n", start, now_cycle());
    note("soft reset done");
  endtask

  // Indirect command names
  function automatic int code_of(input string kind, input string name, input int table_id);
    int value;
    string upper = name.toupper();
    if ($sscanf(name, "%d", value) == 1 && name[0] >= "0" && name[0] <= "9") return value;
    case (kind)
      "op":
      case (upper)
        "READ": return int'(`MTM_OP_READ);
        "WRITE": return int'(`MTM_OP_WRITE);
        "FLUSH": return int'(`MTM_OP_FLUSH);
        "RESUME": return int'(`MTM_OP_RESUME);
        "SNAPSHOT": return int'(`MTM_OP_SNAPSHOT);
        "SNAPSHOT_CLEAR": return int'(`MTM_OP_SNAPSHOT_CLEAR);
        default: ;
      endcase
      "table":
      case (upper)
        "ADMIT_QUEUE": return int'(`MTM_TBL_ADMIT_QUEUE);
        "BEAM_CAP": return int'(`MTM_TBL_BEAM_CAP);
        "SCHED_QUEUE": return int'(`MTM_TBL_SCHED_QUEUE);
        "QUEUE_STATE": return int'(`MTM_TBL_QUEUE_STATE);
        "STATS_QUEUE": return int'(`MTM_TBL_STATS_QUEUE);
        "STATS_BEAM": return int'(`MTM_TBL_STATS_BEAM);
        "SCHED_BEAM": return int'(`MTM_TBL_SCHED_BEAM);
        "SHAPE_BEAM": return int'(`MTM_TBL_SHAPE_BEAM);
        "SHAPE_QUEUE": return int'(`MTM_TBL_SHAPE_QUEUE);
        "SHAPE_LINK": return int'(`MTM_TBL_SHAPE_LINK);
        "GROUP": return int'(`MTM_TBL_GROUP);
        "WRED": return int'(`MTM_TBL_WRED);
        "POLICER": return int'(`MTM_TBL_POLICER);
        default: ;
      endcase
      "field":
      case (upper)
        "RESERVED": return int'(`MTM_FLD_AQ_RESERVED);
        "CHARGED": return int'(`MTM_FLD_AQ_CHARGED);
        "CAP": return int'(`MTM_FLD_BC_CAP);
        "QUANTUM": return int'(`MTM_FLD_SQ_QUANTUM);
        "DEFICIT": return int'(`MTM_FLD_SQ_DEFICIT);
        "PACKETS": return int'(`MTM_FLD_QS_PACKETS);
        "BYTES": return int'(`MTM_FLD_QS_BYTES);
        "FLAGS": return int'(`MTM_FLD_QS_FLAGS);
        "WEIGHT": return int'(`MTM_FLD_SB_WEIGHT);
        "CIR": return int'(`MTM_FLD_SHB_CIR);
        "PIR": return int'(`MTM_FLD_SHB_PIR);
        "CBS": return int'(`MTM_FLD_SHB_CBS);
        "PBS": return int'(`MTM_FLD_SHB_PBS);
        "CIR_TOKENS": return int'(`MTM_FLD_SHB_CIR_TOKENS);
        "PIR_TOKENS": return int'(`MTM_FLD_SHB_PIR_TOKENS);
        "RATE": return int'(`MTM_FLD_SHQ_RATE);
        "DEPTH": return int'(`MTM_FLD_SHQ_DEPTH);
        "TOKENS": return int'(`MTM_FLD_SHQ_TOKENS);
        "PROFILE": return int'(`MTM_FLD_AQ_PROFILE);
        "AVERAGE": return int'(`MTM_FLD_AQ_AVERAGE);
        "MASK": return int'(`MTM_FLD_GR_MASK);
        "SHIFT": return int'(`MTM_FLD_WR_SHIFT);
        "MODE": return int'(`MTM_FLD_PO_MODE);
        "TC": return int'(`MTM_FLD_PO_TC);
        "TP": return int'(`MTM_FLD_PO_TP);
        "CIR": return int'(`MTM_FLD_PO_CIR);
        "PIR": return int'(`MTM_FLD_PO_PIR);
        "CBS": return int'(`MTM_FLD_PO_CBS);
        "PBS": return int'(`MTM_FLD_PO_PBS);
        "USAGE":
        return (table_id == int'(`MTM_TBL_BEAM_CAP)) ? int'(`MTM_FLD_BC_USAGE) :
                                                      int'(`MTM_FLD_AQ_USAGE);
        default: ;
      endcase
      "rc":
      case (upper)
        "OK": return int'(`MTM_RC_OK);
        "BUSY": return int'(`MTM_RC_BUSY);
        "BAD_TABLE": return int'(`MTM_RC_BAD_TABLE);
        "BAD_INDEX": return int'(`MTM_RC_BAD_INDEX);
        "BAD_OP": return int'(`MTM_RC_BAD_OP);
        "BAD_FIELD": return int'(`MTM_RC_BAD_FIELD);
        default: ;
      endcase
      default: ;
    endcase
    fail($sformatf("host.txt: unknown %s '%s'", kind, name));
    return -1;
  endfunction

  // Run one indirect command and check its return code and data
  task automatic indirect(input string words[$]);
    int op, table_id, field, index, expected_rc;
    logic [63:0] data;
    logic [63:0] expected;
    logic [31:0] rc;
    logic [31:0] command;
    logic [63:0] result;
    bit check_data;
    bit no_wait;
    int tries = 0;
    int sop_offset = -1;
    longint sops;

    // Take the placement option off the end
    if (words.size() > 8 && words[words.size()-2] == "sop") begin
      sop_offset = int'(number(words[words.size()-1]));
      void'(words.pop_back());
      void'(words.pop_back());
    end
    if (words.size() < 7) begin
      fail("host.txt: ind needs op, table, field, index, data and return code");
      return;
    end
    op = code_of("op", words[1], 0);
    table_id = code_of("table", words[2], 0);
    field = code_of("field", words[3], table_id);
    index = code_of("index", words[4], 0);
    void'($sscanf(words[5], "%h", data));
    expected_rc = code_of("rc", words[6], 0);
    no_wait = (words[words.size()-1] == "nowait");
    if (no_wait) words.pop_back();
    check_data = (words.size() > 7) && (words[7] != "-");
    if (check_data) void'($sscanf(words[7], "%h", expected));
    command = (op & 32'hF) | ((table_id & 32'hF) << 8) | ((field & 32'hFF) << 16);

    // Software retries BUSY unless BUSY is the expected answer
    forever begin
      int waited = 0;
      reg_write(`MTM_REG_IND_INDEX, index);
      reg_write(`MTM_REG_IND_DATA0, data[31:0]);
      reg_write(`MTM_REG_IND_DATA1, data[63:32]);
      if (sop_offset >= 0) begin
        sops = sop_count;
        wait_sop_lead(sop_offset);
        u_host.write(`MTM_REG_IND_CMD, command, 1'b1);
        command_cycle = u_host.write_cycle;
        check_sop_offset(sops, sop_offset);
      end else begin
        reg_write(`MTM_REG_IND_CMD, command);
        command_cycle = u_host.write_cycle;
      end

      // Leave the command pending for a later indrc
      if (no_wait) begin
        note($sformatf("indirect 0x%08h left pending from cycle %0d", command, command_cycle));
        return;
      end
      forever begin
        reg_read(`MTM_REG_IND_RC, rc);
        if (!rc[`MTM_IND_RC_PENDING]) break;
        if (waited > POLL_LIMIT) begin
          fail($sformatf("indirect command 0x%08h still pending after %0d cycles", command, waited));
          return;
        end
        repeat (4) @(posedge clk);
        waited += 4;
      end
      if (rc[3:0] != `MTM_RC_BUSY || expected_rc == int'(`MTM_RC_BUSY) || tries >= 1000) break;
      tries++;
      repeat (100) @(posedge clk);
    end

    if (rc[3:0] != expected_rc[3:0])
      fail($sformatf("indirect %s %s %s index %0d returned code %0d, expected %0d", words[1],
                     words[2], words[3], index, rc[3:0], expected_rc));
    if ((op == int'(`MTM_OP_READ) && rc[3:0] == `MTM_RC_OK) || check_data) begin
      read64(`MTM_REG_IND_DATA0, result);
      note($sformatf("indirect %s %s %s index %0d reads 0x%016h", words[1], words[2], words[3],
                     index, result));
      if (check_data && result != expected)
        fail($sformatf("indirect %s %s %s index %0d read 0x%016h, expected 0x%016h", words[1],
                       words[2], words[3], index, result, expected));
    end
  endtask

  // Wait until a write started next, with AW and W together, is taken the given number
  // of cycles after the next first beat on s_axis. The source must be idle for more than
  // RACE_LEAD cycles ahead of that beat.
  task automatic wait_sop_lead(input int offset);
    int waited = 0;
    while (u_source.driving || u_source.idle_left != RACE_LEAD) begin
      if (waited > POLL_LIMIT) begin
        fail($sformatf("source not %0d cycles before a first beat within %0d cycles", RACE_LEAD,
                       waited));
        return;
      end
      @(posedge clk);
      waited++;
    end
    repeat (RACE_LEAD + offset) @(posedge clk);
  endtask

  // Check where the write placed by wait_sop_lead was taken
  task automatic check_sop_offset(input longint sops, input int offset);
    int waited = 0;
    while (sop_count == sops && waited < POLL_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (sop_count == sops) begin
      fail("no first beat on s_axis for a placed indirect command");
      return;
    end
    note($sformatf("IND_CMD taken in cycle %0d, %0d cycles after the first beat of cycle %0d",
                   command_cycle, command_cycle - sop_cycle, sop_cycle));
    if (command_cycle - sop_cycle != offset)
      fail($sformatf("IND_CMD taken %0d cycles after the first beat, expected %0d",
                     command_cycle - sop_cycle, offset));
  endtask

  // Wait for the answer of an indirect command left pending by "ind ... nowait", within
  // a cycle limit, and check its code unless the expected code is "any"
  task automatic indirect_answer(input string expected, input longint limit);
    logic [31:0] rc;
    longint start = now_cycle();
    forever begin
      reg_read(`MTM_REG_IND_RC, rc);
      if (!rc[`MTM_IND_RC_PENDING]) break;
      if (now_cycle() - start > limit) begin
        fail($sformatf("indirect command still pending after %0d cycles", now_cycle() - start));
        return;
      end
      repeat (4) @(posedge clk);
    end
    note($sformatf("pending indirect command answered code %0d, IND_RC read %0d cycles on",
                   rc[3:0], now_cycle() - start));
    if (expected != "any" && rc[3:0] != 4'(code_of("rc", expected, 0)))
      fail($sformatf("pending indirect command returned code %0d, expected %s", rc[3:0], expected));
  endtask

  // Start an indirect command whose index is already written and wait for its code.
  // BUSY is retried as in indirect().
  task automatic command_wait(input logic [31:0] command, output logic [3:0] code);
    logic [31:0] rc;
    int tries = 0;
    forever begin
      int waited = 0;
      reg_write(`MTM_REG_IND_CMD, command);
      forever begin
        reg_read(`MTM_REG_IND_RC, rc);
        if (!rc[`MTM_IND_RC_PENDING]) break;
        if (waited > POLL_LIMIT) begin
          fail($sformatf("indirect command 0x%08h still pending after %0d cycles", command, waited));
          code = 4'hF;
          return;
        end
        repeat (4) @(posedge clk);
        waited += 4;
      end
      if (rc[3:0] != `MTM_RC_BUSY || tries >= 1000) break;
      tries++;
      repeat (100) @(posedge clk);
    end
    code = rc[3:0];
  endtask

  // Read one field of a table entry
  task automatic table_read(input int table_id, input int field, input int index,
                            output logic [63:0] value);
    logic [3:0] code;
    reg_write(`MTM_REG_IND_INDEX, index);
    command_wait(32'(`MTM_OP_READ) | (32'(table_id) << 8) | (32'(field) << 16), code);
    value = '1;
    if (code != `MTM_RC_OK)
      fail($sformatf("READ of table %0d field %0d index %0d returned code %0d", table_id, field,
                     index, code));
    else read64(`MTM_REG_IND_DATA0, value);
  endtask

  // counts <queue> <usage> <charged> <beam usage> <free buffers>, '-' for no check. The
  // beam is the queue's own.
  task automatic counts(input string words[$]);
    string names[4] = '{"ADMIT_QUEUE.USAGE", "ADMIT_QUEUE.CHARGED", "BEAM_CAP.USAGE",
                        "FREE_BUFFERS"};
    logic [63:0] values[4];
    logic [31:0] free;
    string wrong = "";
    int queue;

    if (words.size() != 6) begin
      fail("host.txt: counts needs a queue and four values");
      return;
    end
    queue = int'(number(words[1]));
    table_read(int'(`MTM_TBL_ADMIT_QUEUE), int'(`MTM_FLD_AQ_USAGE), queue, values[0]);
    table_read(int'(`MTM_TBL_ADMIT_QUEUE), int'(`MTM_FLD_AQ_CHARGED), queue, values[1]);
    table_read(int'(`MTM_TBL_BEAM_CAP), int'(`MTM_FLD_BC_USAGE), queue / 8, values[2]);
    reg_read(`MTM_REG_FREE_BUFFERS, free);
    values[3] = 64'(free);
    note($sformatf("counts of queue %0d: usage %0d charged %0d, beam %0d usage %0d, free %0d",
                   queue, values[0], values[1], queue / 8, values[2], values[3]));
    for (int i = 0; i < 4; i++)
      if (words[i+2] != "-" && values[i] != 64'(number(words[i+2])))
        wrong = {wrong, $sformatf(" %s %0d (expected %s)", names[i], values[i], words[i+2])};
    if (wrong.len() != 0) fail($sformatf("counts of queue %0d:%s", queue, wrong));
  endtask

  // Snapshot one queue or beam, read its counters and append them to stats.txt as
  // <start> <done> <queue|beam> <index> <clear> <counter 0> ... <counter 25>
  task automatic stats_entry(input bit beam, input int index, input bit clear);
    int table_id;
    int op;
    longint start;
    logic [3:0] code;
    logic [63:0] value;
    string line;

    table_id = beam ? int'(`MTM_TBL_STATS_BEAM) : int'(`MTM_TBL_STATS_QUEUE);
    op = clear ? int'(`MTM_OP_SNAPSHOT_CLEAR) : int'(`MTM_OP_SNAPSHOT);
    start = now_cycle();
    reg_write(`MTM_REG_IND_INDEX, index);
    command_wait(32'(op) | (32'(table_id) << 8), code);
    if (code != `MTM_RC_OK) begin
      fail($sformatf("%s of %s %0d returned code %0d", clear ? "SNAPSHOT_CLEAR" : "SNAPSHOT",
                     beam ? "beam" : "queue", index, code));
      return;
    end
    line = $sformatf("%0d %0d %s %0d %0d", start, now_cycle(), beam ? "beam" : "queue", index,
                     clear);
    for (int field = 0; field < `MTM_CNT_PER_ENTRY; field++) begin
      command_wait(32'(`MTM_OP_READ) | (32'(table_id) << 8) | (32'(field) << 16), code);
      if (code != `MTM_RC_OK) begin
        fail($sformatf("READ of counter %0d of %s %0d returned code %0d", field,
                       beam ? "beam" : "queue", index, code));
        value = '1;
      end else read64(`MTM_REG_IND_DATA0, value);
      line = {line, $sformatf(" %0d", value)};
    end
    if (stats_fd == 0) stats_fd = $fopen({out_dir, "/stats.txt"}, "w");
    $fwrite(stats_fd, "%s\n", line);
    $fflush(stats_fd);
  endtask

  // stats <queue|beam|all> [<index>] [clear]
  task automatic stats_command(input string words[$]);
    bit clear;
    clear = (words[words.size()-1] == "clear");
    if (words.size() >= 2 && words[1] == "all") begin
      for (int queue = 0; queue < 256; queue++) stats_entry(1'b0, queue, clear);
      for (int beam = 0; beam < BEAMS; beam++) stats_entry(1'b1, beam, clear);
    end else if (words.size() >= 3 && (words[1] == "queue" || words[1] == "beam"))
      stats_entry(words[1] == "beam", int'(number(words[2])), clear);
    else fail("host.txt: stats needs all, or queue or beam and an index");
    note($sformatf("stats: snapshots written, %s", clear ? "with clear" : "without clear"));
  endtask

  // Read a register until (value & mask) == expected, within a cycle limit
  task automatic poll(input logic [11:0] address, input logic [31:0] mask,
                      input logic [31:0] expected, input longint limit);
    logic [31:0] value;
    longint start = now_cycle();
    forever begin
      reg_read(address, value);
      if ((value & mask) == expected) break;
      if (now_cycle() - start > limit) begin
        fail($sformatf("poll 0x%03h: reads 0x%08h after %0d cycles, expected 0x%08h in mask 0x%08h",
                       address, value, now_cycle() - start, expected, mask));
        return;
      end
      repeat (16) @(posedge clk);
    end
    note($sformatf("poll 0x%03h: 0x%08h after %0d cycles", address, value, now_cycle() - start));
  endtask

  // Empty the error log into errlog.txt and check that it holds an entry of each
  // RAM and kind pair given (errlog <ram> <kind> ...), or nothing (errlog none)
  task automatic errlog_command(input string words[$]);
    logic [31:0] status;
    logic [31:0] entry;
    logic [31:0] entries[$];
    int count = 0;
    bit want_none;

    want_none = (words.size() >= 2 && words[1] == "none");
    if (!want_none && (words.size() < 3 || words.size() % 2 == 0)) begin
      fail("host.txt: errlog needs RAM and kind pairs, or none");
      return;
    end
    if (errlog_fd == 0) errlog_fd = $fopen({out_dir, "/errlog.txt"}, "w");
    reg_read(`MTM_REG_ERRLOG_STATUS, status);
    forever begin
      reg_read(`MTM_REG_ERRLOG_DATA, entry);
      if (!entry[31]) break;
      count++;
      entries.push_back(entry);
      $fwrite(errlog_fd, "%0d %08h\n", now_cycle(), entry);
      note($sformatf("errlog: RAM %0d kind %0d word %0d", entry[29:28], entry[25:24],
                     entry[15:0]));
      if (count > 64) begin
        fail("errlog: more than 64 entries read, the log does not empty");
        break;
      end
    end
    if (!status[8] && count != int'(status[4:0]))
      fail($sformatf("errlog: ERRLOG_STATUS 0x%08h counts %0d entries, %0d were read", status,
                     status[4:0], count));
    if (want_none && count != 0) fail($sformatf("errlog: %0d entries, expected none", count));
    if (!want_none)
      for (int pair = 1; pair + 1 < words.size(); pair += 2) begin
        bit found = 1'b0;
        foreach (entries[i])
          if (32'(entries[i][29:28]) == 32'(number(words[pair])) &&
              32'(entries[i][25:24]) == 32'(number(words[pair+1])))
            found = 1'b1;
        if (!found)
          fail($sformatf("errlog: no entry of RAM %s kind %s among %0d", words[pair],
                         words[pair+1], count));
      end
  endtask

  // Wait for an audit that counts the given free buffers ('=' for what FREE_BUFFERS
  // reads now), then check its report. held and mismatch take '-' for no check.
  task automatic audit(input string free_word, input string held, input string mismatch);
    int free;
    logic [31:0] status;
    logic [31:0] count;
    logic [31:0] irq_status;
    longint start = now_cycle();
    if (free_word == "=") begin
      reg_read(`MTM_REG_FREE_BUFFERS, count);
      free = int'(count);
    end else free = int'(number(free_word));
    forever begin
      reg_read(`MTM_REG_AUDIT_STATUS, status);
      if (status[31] && status[15:0] == 16'(free)) break;
      if (now_cycle() - start > POLL_LIMIT) begin
        fail($sformatf("audit: AUDIT_STATUS reads 0x%08h after %0d cycles, expected an audit of %0d free buffers",
                       status, now_cycle() - start, free));
        return;
      end
      repeat (64) @(posedge clk);
    end
    reg_read(`MTM_REG_AUDIT_HELD, count);
    reg_read(`MTM_REG_IRQ_STATUS, irq_status);
    note($sformatf("audit: AUDIT_STATUS 0x%08h AUDIT_HELD %0d IRQ_STATUS 0x%08h", status, count,
                   irq_status));
    if (held != "-" && count != 32'(number(held)))
      fail($sformatf("audit: AUDIT_HELD reads %0d, expected %s", count, held));
    if (mismatch != "-" && 32'(status[30]) != 32'(number(mismatch)))
      fail($sformatf("audit: mismatch bit %0d, expected %s", status[30], mismatch));
    if (mismatch == "0" && irq_status[`MTM_IRQ_AUDIT])
      fail("audit: IRQ_STATUS.AUDIT is set without a mismatch expected");
    if (status[30] && !irq_status[`MTM_IRQ_AUDIT])
      fail("audit: a mismatch is reported but IRQ_STATUS.AUDIT is clear");
  endtask

  // Clear one interrupt bit and wait until the source is RACE_LEAD cycles before its
  // next first beat. After the given delay, clear the bit again and read it back 64
  // cycles after that first beat. Each trial is a line of irq_race.txt: <delay> <first
  // beat> <clear taken> <irq rise> <bit read>, where the clear is taken in the later of
  // its AW and W handshakes.
  task automatic irq_race(input int bit_index, input int delay);
    logic [31:0] value;
    longint sops;
    longint cleared;
    reg_write(`MTM_REG_IRQ_STATUS, 32'h1 << bit_index);
    sops = sop_count;
    while (u_source.driving || u_source.idle_left != RACE_LEAD) @(posedge clk);
    repeat (delay) @(posedge clk);
    reg_write(`MTM_REG_IRQ_STATUS, 32'h1 << bit_index);
    cleared = (axil_aw_cycle > axil_w_cycle) ? axil_aw_cycle : axil_w_cycle;
    while (sop_count == sops) @(posedge clk);
    repeat (64) @(posedge clk);
    reg_read(`MTM_REG_IRQ_STATUS, value);
    if (irq_fd == 0) irq_fd = $fopen({out_dir, "/irq_race.txt"}, "w");
    $fwrite(irq_fd, "%0d %0d %0d %0d %0d\n", delay, sop_cycle, cleared,
            (irq_rise_cycle >= sop_cycle) ? irq_rise_cycle : -1, value[bit_index]);
    $fflush(irq_fd);
  endtask

  // Clear one interrupt bit, wait until the source is RACE_LEAD cycles before its next
  // first beat and read IRQ_STATUS after the given delay. Each trial is a line of
  // irq_read.txt: <delay> <first beat> <AR handshake> <bit read>.
  task automatic irq_read(input int bit_index, input int delay);
    logic [31:0] value;
    longint sops;
    longint address_cycle;
    reg_write(`MTM_REG_IRQ_STATUS, 32'h1 << bit_index);
    reg_read(`MTM_REG_IRQ_STATUS, value);
    if (value[bit_index]) fail($sformatf("irq_read: IRQ_STATUS 0x%08h after the clear", value));
    sops = sop_count;
    while (u_source.driving || u_source.idle_left != RACE_LEAD) @(posedge clk);
    repeat (delay) @(posedge clk);
    reg_read(`MTM_REG_IRQ_STATUS, value);
    address_cycle = axil_ar_cycle;

    // Wait for the first beat, which a read that came early can precede, and for the
    // event, so that the next trial's clear comes after it
    while (sop_count == sops) @(posedge clk);
    repeat (64) @(posedge clk);
    if (irq_read_fd == 0) irq_read_fd = $fopen({out_dir, "/irq_read.txt"}, "w");
    $fwrite(irq_read_fd, "%0d %0d %0d %0d\n", delay, sop_cycle, address_cycle, value[bit_index]);
    $fflush(irq_read_fd);
  endtask

  // Write a register with AW and W together and read another one whose AR handshake
  // falls offset cycles after the write's (before it when negative). The read is
  // checked under the mask. A handshake that misses its cycle fails, because the check
  // would then test another cycle.
  task automatic write_read(input logic [11:0] write_address, input logic [31:0] data,
                            input logic [11:0] read_address, input int offset,
                            input logic [31:0] mask, input logic [31:0] expected);
    logic [31:0] value;
    longint write_at;
    longint read_at;

    fork
      begin
        if (offset < 0) repeat (-offset) @(posedge clk);
        u_host.write(write_address, data, 1'b1);
      end
      begin
        if (offset > 0) repeat (offset) @(posedge clk);
        u_host.read(read_address, value);
      end
    join
    write_at = u_host.write_cycle;
    read_at = u_host.read_cycle;
    command_cycle = write_at;
    note($sformatf("wrrd: write 0x%03h taken in cycle %0d, read 0x%03h with AR in cycle %0d returned 0x%08h",
                   write_address, write_at, read_address, read_at, value));
    if (read_at - write_at != offset)
      fail($sformatf("wrrd: AR taken %0d cycles after the write, expected %0d", read_at - write_at,
                     offset));
    else if ((value & mask) != expected)
      fail($sformatf("wrrd: 0x%03h read 0x%08h with AR %0d cycles after the write of 0x%03h, expected 0x%08h under mask 0x%08h",
                     read_address, value, offset, write_address, expected, mask));
  endtask

  // Write a register with AW and W together and check that irq keeps its value through
  // cycle h + delay - 1 and holds the other value from h + delay to h + delay + 3, where
  // h is the cycle of the write's handshake
  task automatic write_irq(input logic [11:0] address, input logic [31:0] data,
                           input int delay);
    longint taken;
    bit earlier;
    string trace = "";

    u_host.write(address, data, 1'b1);
    taken = u_host.write_cycle;
    command_cycle = taken;
    while (now_cycle() < taken + delay + 4) @(posedge clk);
    earlier = irq_at[slot(taken)];
    for (longint cycle = taken; cycle <= taken + delay + 3; cycle++)
      trace = {trace, irq_at[slot(cycle)] ? "1" : "0"};
    note($sformatf("wrirq: write 0x%03h taken in cycle %0d, irq from that cycle on %s", address,
                   taken, trace));
    for (longint cycle = taken + 1; cycle <= taken + delay + 3; cycle++) begin
      bit wanted = (cycle < taken + delay) ? earlier : !earlier;
      if (irq_at[slot(cycle)] != wanted) begin
        fail($sformatf("wrirq: irq %0d in cycle %0d (h + %0d), expected %0d, irq from h on %s",
                       irq_at[slot(cycle)], cycle, cycle - taken, wanted, trace));
        break;
      end
    end
  endtask

  // Hardware reset that times the rise of s_axis_tready and BREADY from cycle 0 and
  // checks that RREADY stays low, since the scenario stores no packet.
  // With an aim, a STATUS read is placed at the rise of the previous rstwatch plus the
  // aim, which is the same cycle relative to this rise when initialization takes as
  // long, and INIT_DONE is checked against the expected bit.
  longint ready_rise[3];
  longint reset_zero;
  longint last_rise = -1;
  bit     ready_watch;

  always @(posedge clk) begin
    if (ready_watch && rst_n) begin
      if (ready_rise[0] < 0 && s_axis_tready) ready_rise[0] = now_cycle() - reset_zero;
      if (ready_rise[1] < 0 && m_axi_bready) ready_rise[1] = now_cycle() - reset_zero;
      if (ready_rise[2] < 0 && m_axi_rready) ready_rise[2] = now_cycle() - reset_zero;
    end
  end

  task automatic reset_watch(input int aim, input int expected);
    string no_access[$];
    logic [31:0] status;
    longint target = -1;
    longint read_at = -1;

    ready_rise = '{-1, -1, -1};
    hard_reset(RESET_CYCLES, no_access);
    reset_zero = now_cycle() + 1;
    ready_watch = 1'b1;

    // Place the STATUS read from the previous rise
    if (aim > -1000 && last_rise >= 0) begin
      target = reset_zero + last_rise + aim;
      while (now_cycle() + 1 < target) @(posedge clk);
      u_host.read(`MTM_REG_STATUS, status);
      read_at = u_host.read_cycle;
    end

    // Watch RREADY a while past the rise too: with no packet stored there is no read
    // burst outstanding, so it must stay low
    while ((ready_rise[0] < 0 || ready_rise[1] < 0) &&
           now_cycle() < reset_zero + INIT_WATCH) begin
      @(posedge clk);
    end
    repeat (RREADY_WATCH) @(posedge clk);
    ready_watch = 1'b0;
    note($sformatf("rstwatch: s_axis_tready rose in cycle %0d, BREADY in %0d, RREADY in %0d",
                   ready_rise[0], ready_rise[1], ready_rise[2]));
    if (ready_rise[1] < 0 || ready_rise[0] < 0)
      fail("rstwatch: s_axis_tready or BREADY did not rise after the reset");
    else if (ready_rise[1] != ready_rise[0])
      fail($sformatf("rstwatch: BREADY rose in cycle %0d, s_axis_tready in %0d",
                     ready_rise[1], ready_rise[0]));
    if (ready_rise[2] >= 0)
      fail($sformatf("rstwatch: RREADY rose in cycle %0d with no read burst outstanding",
                     ready_rise[2]));

    // Check the placed read
    if (target >= 0) begin
      note($sformatf("rstwatch: STATUS read 0x%08h with AR in cycle %0d, %0d cycles after the rise",
                     status, read_at - reset_zero, read_at - reset_zero - ready_rise[1]));
      if (read_at != target || ready_rise[1] != last_rise)
        fail($sformatf("rstwatch: AR in cycle %0d with the rise in %0d, aimed at %0d from a rise in %0d",
                       read_at - reset_zero, ready_rise[1], target - reset_zero, last_rise));
      else if (32'(status[`MTM_STATUS_INIT_DONE]) != 32'(expected))
        fail($sformatf("rstwatch: STATUS 0x%08h with AR %0d cycles after the readies rose, expected INIT_DONE %0d",
                       status, aim, expected));
    end else if (aim > -1000) begin
      fail("rstwatch: no earlier rise to aim the STATUS read from");
    end
    if (ready_rise[1] >= 0) last_rise = ready_rise[1];
    wait_init(1'b0);
  endtask

  // Check m_axis and s_axis around the CTRL write of a soft reset, taken in cycle h.
  // With TREADY high, the beats of h + 1 and h + 2 are normal ones, and the beat of
  // h + 2 can be the first beat of a new copy. The copy still open after h + 2 ends on
  // its next beat with TLAST and the error flag. No other beat follows within
  // EDGE_SPAN cycles. On s_axis no first beat is
  // taken from h + 2 on, and with a lead the first beat offered lead cycles after h
  // must be the one that was placed.
  int edges_fd;

  task automatic check_edges(input longint taken, input int lead);
    bit open_after;
    bit judged = 1'b0;
    bit ended = 1'b0;
    longint end_cycle = -1;
    longint s_taken = -1;
    string trace = "";

    while (now_cycle() <= taken + EDGE_SPAN) @(posedge clk);
    for (longint cycle = taken; cycle <= taken + 4; cycle++)
      trace = {trace, $sformatf(" %0d:%s%s%s", cycle - taken,
                                m_valid_at[slot(cycle)] ? (m_beat_at[slot(cycle)] ? "B" : "v") : "-",
                                m_last_at[slot(cycle)] && m_valid_at[slot(cycle)] ? "L" : "",
                                m_error_at[slot(cycle)] && m_valid_at[slot(cycle)] ? "E" : "")};

    // Check the m_axis beats
    if (m_valid_at[slot(taken + 1)] && !m_ready_at[slot(taken + 1)])
      fail("edges: m_axis_tready low in cycle h + 1, so the beats cannot be placed");
    if (!m_beat_at[slot(taken + 1)] && !m_open_at[slot(taken + 1)])
      fail("edges: no m_axis beat in cycle h + 1 and no packet open, so the check has nothing to act on");
    if (m_beat_at[slot(taken + 1)] && m_error_at[slot(taken + 1)])
      fail("edges: the m_axis beat of cycle h + 1 carries the error flag");
    open_after = m_beat_at[slot(taken + 1)] ? !m_last_at[slot(taken + 1)] : m_open_at[slot(taken + 1)];
    for (longint cycle = taken + 2; cycle <= taken + EDGE_SPAN; cycle++) begin
      int index = slot(cycle);
      if (!m_beat_at[index]) continue;
      if (ended) begin
        fail($sformatf("edges: m_axis beat in cycle h + %0d after the packet ended in h + %0d",
                       cycle - taken, end_cycle - taken));
        break;
      end
      if (cycle == taken + 2) begin
        if (m_error_at[index])
          fail("edges: the m_axis beat of cycle h + 2 carries the error flag");
        open_after = !m_last_at[index];
        ended = m_last_at[index];
        if (ended) end_cycle = cycle;
      end else if (open_after) begin
        if (!judged && !(m_last_at[index] && m_error_at[index]))
          fail($sformatf("edges: m_axis beat of cycle h + %0d has TLAST %0d and error %0d, expected both",
                         cycle - taken, m_last_at[index], m_error_at[index]));
        judged = 1'b1;
        ended = m_last_at[index];
        if (ended) end_cycle = cycle;
      end else begin
        fail($sformatf("edges: m_axis first beat in cycle h + %0d during the soft reset",
                       cycle - taken));
        break;
      end
    end
    if (open_after && !ended)
      fail($sformatf("edges: the open m_axis packet did not end within %0d cycles", EDGE_SPAN));

    // Check the s_axis first beats
    for (longint cycle = taken + 1; cycle <= taken + EDGE_SPAN; cycle++) begin
      if (!s_first_at[slot(cycle)]) continue;
      if (cycle >= taken + 2)
        fail($sformatf("edges: s_axis first beat taken in cycle h + %0d, after RESETTING was set",
                       cycle - taken));
      s_taken = cycle - taken;
    end
    if (lead >= 0 && !s_offer_at[slot(taken + lead)])
      fail($sformatf("edges: no s_axis first beat offered in cycle h + %0d", lead));

    note($sformatf("edges: CTRL write in cycle %0d, m_axis%s, end in h + %0d, s_axis first beat taken in h + %0d",
                   taken, trace, (end_cycle < 0) ? -1 : end_cycle - taken, s_taken));
    if (edges_fd == 0) edges_fd = $fopen({out_dir, "/edges.txt"}, "w");
    $fwrite(edges_fd, "%0d %0d %0d %0d%s\n", taken, lead, (end_cycle < 0) ? -1 : end_cycle - taken,
            s_taken, trace);
    $fflush(edges_fd);
  endtask

  // Wait until every packet has been sent and the datapath has been quiet a while
  task automatic drain(input int unsigned quiet_limit);
    int unsigned quiet_seen = 0;
    note($sformatf("drain: waiting for the block to go idle for %0d cycles", quiet_limit));
    while (u_source.busy()) @(posedge clk);

    // Count the quiet cycles from here on, so a command just before the drain (an XOFF
    // release, say) cannot be overtaken by quiet time that passed earlier.
    while (quiet_seen < quiet_limit) begin
      @(posedge clk);
      if (quiet_cycles == 0) quiet_seen = 0;
      else quiet_seen++;
    end
    note($sformatf("drain: idle, %0d packets out", u_sink.packets));
    write_results(1'b1);
  endtask

  // Counter registers, in the order they are written to counters.txt
  task automatic write_results(input bit read_registers);
    int fd;
    logic [63:0] value;
    logic [31:0] word;
    string drop_names[7] = '{"DROP_POLICED", "DROP_WRED", "DROP_THRESHOLD", "DROP_EXHAUSTED",
                             "DROP_AGE", "DROP_ERROR", "DROP_FLUSH"};

    u_source.write_arrivals({out_dir, "/arrivals.txt"});
    fd = $fopen({out_dir, "/counters.txt"}, "w");
    if (fd == 0) begin
      fail({"cannot write ", out_dir, "/counters.txt"});
      return;
    end
    if (read_registers) begin
      read64(`MTM_REG_SENT_PKTS_LO, value);
      $fwrite(fd, "SENT_PKTS %0d\n", value);
      read64(`MTM_REG_SENT_BYTES_LO, value);
      $fwrite(fd, "SENT_BYTES %0d\n", value);
      read64(`MTM_REG_ENQ_PKTS_LO, value);
      $fwrite(fd, "ENQ_PKTS %0d\n", value);
      reg_read(`MTM_REG_META_ERRORS, word);
      $fwrite(fd, "META_ERRORS %0d\n", word);
      for (int r = 0; r < 7; r++) begin
        reg_read(`MTM_REG_DROP_BASE + 12'(4 * r), word);
        $fwrite(fd, "%s %0d\n", drop_names[r], word);
      end
      reg_read(`MTM_REG_FREE_BUFFERS, word);
      $fwrite(fd, "FREE_BUFFERS %0d\n", word);
    end
    $fwrite(fd, "tb_cycles %0d\n", now_cycle());
    $fwrite(fd, "tb_s_axis_beats %0d\n", u_source.beats_sent);
    $fwrite(fd, "tb_s_axis_packets %0d\n", u_source.packets_sent);
    $fwrite(fd, "tb_m_axis_beats %0d\n", u_sink.beats);
    $fwrite(fd, "tb_m_axis_packets %0d\n", u_sink.packets);
    $fwrite(fd, "tb_m_axis_bytes %0d\n", u_sink.bytes);
    $fwrite(fd, "tb_m_axis_error_packets %0d\n", u_sink.error_packets);
    $fwrite(fd, "tb_aw_bursts %0d\n", u_mem.aw_bursts);
    $fwrite(fd, "tb_w_beats %0d\n", u_mem.w_beats);
    $fwrite(fd, "tb_ar_bursts %0d\n", u_mem.ar_bursts);
    $fwrite(fd, "tb_r_beats %0d\n", u_mem.r_beats);
    $fwrite(fd, "tb_w_idle_cycles %0d\n", w_idle_cycles);
    $fwrite(fd, "tb_ar_stalls %0d\n", u_mem.stalls[0]);
    $fwrite(fd, "tb_aw_stalls %0d\n", u_mem.stalls[1]);
    $fwrite(fd, "tb_w_stalls %0d\n", u_mem.stalls[2]);
    $fwrite(fd, "tb_b_stalls %0d\n", u_mem.stalls[3]);
    $fwrite(fd, "tb_r_stalls %0d\n", u_mem.stalls[4]);
    $fwrite(fd, "tb_read_errors %0d\n", u_mem.read_errors_sent);
    $fwrite(fd, "tb_write_errors %0d\n", u_mem.write_errors_sent);
    $fwrite(fd, "tb_xoff_bytes_max %0d\n", u_sink.xoff_max());
    $fwrite(fd, "tb_cut_packets %0d\n", u_sink.cut_packets);
    $fwrite(fd, "tb_tready_pulses %0d\n", u_sink.pattern_pulses);
    $fwrite(fd, "tb_first_holds %0d\n", u_sink.first_holds);
    $fwrite(fd, "tb_last_holds %0d\n", u_sink.last_holds);
    $fwrite(fd, "tb_reset_open_bursts %0d\n", reset_open_bursts);
    $fwrite(fd, "tb_reset_input_cuts %0d\n", reset_input_cuts);
    $fwrite(fd, "tb_reset_lite_lost %0d\n", reset_lite_lost);
    $fwrite(fd, "tb_soft_first_beats %0d\n", soft_first_beats);
    $fwrite(fd, "tb_soft_quiet_checks %0d\n", soft_quiet_checks);
    $fclose(fd);
  endtask

  // Print the totals and the verdict, then stop
  task automatic finish_run(input bit read_registers);
    finishing = 1'b1;
    if (read_registers) write_results(1'b1);
    else write_results(1'b0);
    u_sink.close_files();
    if (resets_fd != 0) $fclose(resets_fd);
    if (stats_fd != 0) $fclose(stats_fd);
    if (errlog_fd != 0) $fclose(errlog_fd);
    if (irq_fd != 0) $fclose(irq_fd);
    write_run();
    if (runs_fd != 0) $fclose(runs_fd);
    runs_fd = 0;
    if (host_log_fd != 0) $fclose(host_log_fd);
    note($sformatf("s_axis %0d packets %0d beats, m_axis %0d packets %0d beats %0d bytes",
                   u_source.packets_sent, u_source.beats_sent, u_sink.packets, u_sink.beats,
                   u_sink.bytes));
    note($sformatf("AW %0d W %0d AR %0d R %0d, W idle %0d cycles, most bytes after XOFF %0d",
                   u_mem.aw_bursts, u_mem.w_beats, u_mem.ar_bursts, u_mem.r_beats, w_idle_cycles,
                   u_sink.xoff_max()));
    if (u_source.started && !u_source.done())
      fail($sformatf("source still holds %0d of %0d packets", u_source.count() - u_source.packet,
                     u_source.count()));
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", error_count);
      $display("TEST FAILED");
      $fatal(1, "testbench checks failed");
    end
  endtask

  // Find whether the script sets BUFFER_BASE itself
  function automatic bit script_sets_base(input string path);
    int fd = $fopen(path, "r");
    string line;
    string words[$];
    bit found = 1'b0;
    if (fd == 0) return 1'b0;
    while ($fgets(line, fd) > 0) begin
      split(line, words);
      if (words.size() >= 3 && words[0] == "wr" && hex(words[1]) == 64'(`MTM_REG_BUFFER_BASE))
        found = 1'b1;
    end
    $fclose(fd);
    return found;
  endfunction

  // Execute host.txt
  task automatic run_script(input string path);
    int fd;
    string line;
    string words[$];
    int line_number = 0;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    while ($fgets(line, fd) > 0) begin
      string command;
      line_number++;
      split(line, words);
      if (words.size() == 0) continue;
      command = words[0];
      while (line.len() != 0 && (line[line.len()-1] == 8'd10 || line[line.len()-1] == 8'd13))
        line = line.substr(0, line.len() - 2);
      note($sformatf("host.txt %0d: %s", line_number, line));
      command_cycle = now_cycle() + 1;

      case (command)
        "at": begin
          longint target;
          target = number(words[1]);
          if (now_cycle() + 1 > target)
            note($sformatf("WARNING at %0d: the timeline is already at cycle %0d", target,
                           now_cycle() + 1));
          while (now_cycle() + 1 < target) @(posedge clk);
        end
        "wait": repeat (int'(number(words[1]))) @(posedge clk);
        "wr": reg_write(12'(hex(words[1])), 32'(hex(words[2])));
        "rd": begin
          logic [31:0] value;
          reg_read(12'(hex(words[1])), value);
          if (words.size() > 2 && words[2] != "-" && 64'(value) != hex(words[2]))
            fail($sformatf("rd 0x%03h returned 0x%08h, expected 0x%08h", hex(words[1]), value,
                           hex(words[2])));
        end
        "atmost": begin
          logic [31:0] value;
          reg_read(12'(hex(words[1])), value);
          note($sformatf("rd 0x%03h returned %0d, at most %s allowed", hex(words[1]), value,
                         words[2]));
          if (64'(value) > 64'(number(words[2])))
            fail($sformatf("rd 0x%03h returned %0d, expected at most %s", hex(words[1]), value,
                           words[2]));
        end
        "ind": indirect(words);
        "indrc":
        indirect_answer((words.size() > 1) ? words[1] : "any",
                        (words.size() > 2) ? number(words[2]) : longint'(POLL_LIMIT));
        "xoff": u_sink.set_xoff(BEAMS'(hex(words[1])));
        "tready": u_sink.command(words);
        "start": u_source.begin_sending();
        "drain": drain((words.size() > 1) ? int'(number(words[1])) : DRAIN_QUIET);
        "rst": begin
          int cycles = RESET_CYCLES;
          if (words.size() > 2 && words[1] == "cycles") begin
            cycles = int'(number(words[2]));
            words.delete(2);
            words.delete(1);
          end
          check_reset_ports = words.size() > 1;
          hard_reset(cycles, words);
        end
        "init": wait_init(1'b0);
        "softrst": begin
          int offset = -1;
          int release_percent = -1;
          int bound = POLL_LIMIT;
          int write_bound = -1;
          int lead = -1;
          int aim = NO_AIM;
          int aim_expected = 0;
          bit ports = 1'b0;
          bit edges = 1'b0;
          for (int position = 1; position < words.size(); position++) begin
            if (words[position] == "sop" && position + 1 < words.size())
              offset = int'(number(words[position+1]));
            if (words[position] == "release" && position + 1 < words.size())
              release_percent = int'(number(words[position+1]));
            if (words[position] == "within" && position + 1 < words.size())
              bound = int'(number(words[position+1]));
            if (words[position] == "bound" && position + 1 < words.size())
              write_bound = int'(number(words[position+1]));
            if (words[position] == "lead" && position + 1 < words.size())
              lead = int'(number(words[position+1]));
            if (words[position] == "ports") ports = 1'b1;
            if (words[position] == "edges") edges = 1'b1;
            if (words[position] == "aim" && position + 2 < words.size()) begin
              aim = int'(number(words[position+1]));
              aim_expected = int'(number(words[position+2]));
            end
            if (words[position] == "aim" && position + 1 == words.size()) aim = AIM_MEASURE;
          end
          soft_reset((words.size() > 1 && words[1] == "tight") ? 1 : 16, offset, ports,
                     release_percent, bound, write_bound, lead, edges, aim, aim_expected);
        end
        "mem_slverr": u_mem.inject_read_error(32'(number(words[1])));
        "mem_decerr": u_mem.inject_read_error(32'(number(words[1])), 2'b11);
        "mem_bresp_err": u_mem.inject_write_error(32'(number(words[1])));
        "mem_latency": begin
          u_mem.read_latency  = 32'(number(words[1]));
          u_mem.write_latency = 32'(number(words[2]));
        end
        "mem_stall": u_mem.stall_percent = 32'(number(words[1]));
        "mem_strict": u_mem.strict_reads = (number(words[1]) != 0);
        "counts": counts(words);
        "stats": stats_command(words);
        "poll":
        poll(12'(hex(words[1])), 32'(hex(words[2])), 32'(hex(words[3])),
             (words.size() > 4) ? number(words[4]) : longint'(POLL_LIMIT));
        "errlog": errlog_command(words);
        "audit":
        audit(words[1], (words.size() > 2) ? words[2] : "-",
              (words.size() > 3) ? words[3] : "-");
        "irq": begin
          // Leave two cycles for a registered irq output
          repeat (2) @(posedge clk);
          if (words.size() < 2 || 32'(irq) != 32'(number(words[1])))
            fail($sformatf("irq is %0d, expected %s", irq, (words.size() < 2) ? "?" : words[1]));
        end
        "irq_race": irq_race(int'(number(words[1])), int'(number(words[2])));
        "irq_read": irq_read(int'(number(words[1])), int'(number(words[2])));
        "unwritten": begin
          longint unwritten = longint'(u_source.beats_sent) - longint'(u_mem.w_beats);
          note($sformatf("%0d beats taken on s_axis and not yet written", unwritten));
          if ((unwritten > 0) != (number(words[1]) != 0))
            fail($sformatf("%0d beats taken and not written, expected %s", unwritten,
                           (number(words[1]) != 0) ? "some" : "none"));
        end
        "irqrise": begin
          longint start = now_cycle();
          longint limit = number(words[1]);
          while (!irq && now_cycle() - start < limit) @(posedge clk);
          if (!irq) fail($sformatf("irq still low %0d cycles after the previous command", limit));
          else note($sformatf("irq rose %0d cycles after the previous command", now_cycle() - start));
        end
        "wrs": begin
          u_host.write(12'(hex(words[1])), 32'(hex(words[2])), 1'b0, 4'(hex(words[3])));
          command_cycle = u_host.write_cycle;
        end
        "wrrd":
        write_read(12'(hex(words[1])), 32'(hex(words[2])), 12'(hex(words[3])),
                   int'(number(words[4])), 32'(hex(words[5])), 32'(hex(words[6])));
        "wrirq": write_irq(12'(hex(words[1])), 32'(hex(words[2])), int'(number(words[3])));
        "rstwatch":
        reset_watch((words.size() > 2) ? int'(number(words[1])) : -1000,
                    (words.size() > 2) ? int'(number(words[2])) : 0);
        "limit": cycle_limit = number(words[1]);
        "end": break;
        default: fail($sformatf("host.txt line %0d: unknown command '%s'", line_number, command));
      endcase

      // Log when the command took effect and when it ended
      if (command == "wr") command_cycle = u_host.write_cycle;
      if (host_log_fd != 0)
        $fwrite(host_log_fd, "%0d %s %0d %0d\n", line_number, command, command_cycle, now_cycle());
    end
    $fclose(fd);
  endtask

  initial begin
    logic [31:0] id;

    if (!$value$plusargs("case=%s", case_dir)) case_dir = "dv/tests/cases/smoke";
    if (!$value$plusargs("out=%s", out_dir) && !$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    audit_at_end = $test$plusargs("audit");
    error_count = 0;
    error_limit = 20;
    void'($urandom(seed));
    u_source.seed = seed * 4 + 1;
    u_sink.seed   = seed * 4 + 2;
    u_mem.seed    = seed * 4 + 3;
    cycle_count = 0;
    cycle_base = 0;
    note($sformatf("case %s, results in %s, seed %0d", case_dir, out_dir, seed));

    u_source.load(case_dir);
    u_sink.open_files(out_dir);
    resets_fd = $fopen({out_dir, "/resets.txt"}, "w");
    runs_fd = $fopen({out_dir, "/runs.txt"}, "w");
    host_log_fd = $fopen({out_dir, "/host_log.txt"}, "w");
    base_in_script = script_sets_base({case_dir, "/host.txt"});

    // Hold reset, then read ID in the first cycle after it
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    reg_read(`MTM_REG_ID, id);
    if (id != `MTM_ID_VALUE) fail($sformatf("ID read 0x%08h in the first cycle after reset", id));

    wait_init(1'b1);
    run_script({case_dir, "/host.txt"});
    if (audit_at_end) begin
      note("audit: end-of-test leak audit");
      audit($sformatf("%0d", BUFFER_COUNT), "0", "0");
    end
    finish_run(1'b1);
  end

endmodule
