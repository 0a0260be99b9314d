// Port handshake checks of mtm_top

`include "mtm_defs.vh"

module mtm_ports_sva (
    input wire clk,
    input wire rst_n,

    input wire                        s_axis_tvalid,
    input wire                        s_axis_tready,
    input wire [   `MTM_DATA_W-1:0]   s_axis_tdata,
    input wire [   `MTM_KEEP_W-1:0]   s_axis_tkeep,
    input wire                        s_axis_tlast,
    input wire [`MTM_TUSER_IN_W-1:0]  s_axis_tuser,

    input wire                        m_axis_tvalid,
    input wire                        m_axis_tready,
    input wire [    `MTM_DATA_W-1:0]  m_axis_tdata,
    input wire [    `MTM_KEEP_W-1:0]  m_axis_tkeep,
    input wire                        m_axis_tlast,
    input wire [   `MTM_TDEST_W-1:0]  m_axis_tdest,
    input wire [`MTM_TUSER_OUT_W-1:0] m_axis_tuser,

    input wire                       m_axi_awvalid,
    input wire                       m_axi_awready,
    input wire [  `MTM_AXI_ID_W-1:0] m_axi_awid,
    input wire [`MTM_AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [                7:0] m_axi_awlen,
    input wire [                2:0] m_axi_awsize,
    input wire [                1:0] m_axi_awburst,
    input wire                       m_axi_wvalid,
    input wire                       m_axi_wready,
    input wire [    `MTM_DATA_W-1:0] m_axi_wdata,
    input wire [    `MTM_KEEP_W-1:0] m_axi_wstrb,
    input wire                       m_axi_wlast,
    input wire                       m_axi_bvalid,
    input wire                       m_axi_bready,
    input wire [  `MTM_AXI_ID_W-1:0] m_axi_bid,
    input wire [                1:0] m_axi_bresp,
    input wire                       m_axi_arvalid,
    input wire                       m_axi_arready,
    input wire [  `MTM_AXI_ID_W-1:0] m_axi_arid,
    input wire [`MTM_AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [                7:0] m_axi_arlen,
    input wire [                2:0] m_axi_arsize,
    input wire [                1:0] m_axi_arburst,
    input wire                       m_axi_rvalid,
    input wire                       m_axi_rready,
    input wire [  `MTM_AXI_ID_W-1:0] m_axi_rid,
    input wire [    `MTM_DATA_W-1:0] m_axi_rdata,
    input wire [                1:0] m_axi_rresp,
    input wire                       m_axi_rlast,

    input wire                        s_axil_awvalid,
    input wire                        s_axil_awready,
    input wire [`MTM_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire                        s_axil_wvalid,
    input wire                        s_axil_wready,
    input wire [                31:0] s_axil_wdata,
    input wire [                 3:0] s_axil_wstrb,
    input wire                        s_axil_bvalid,
    input wire                        s_axil_bready,
    input wire [                 1:0] s_axil_bresp,
    input wire                        s_axil_arvalid,
    input wire                        s_axil_arready,
    input wire [`MTM_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire                        s_axil_rvalid,
    input wire                        s_axil_rready,
    input wire [                31:0] s_axil_rdata,
    input wire [                 1:0] s_axil_rresp
);
  import mtm_tb_pkg::fail;

  `include "mtm_sva.vh"

  wire quiet = !(s_axis_tready || m_axis_tvalid || m_axi_awvalid || m_axi_wvalid ||
                 m_axi_arvalid || m_axi_bready || m_axi_rready);

  // Stability while valid and not ready
  property stable_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (reset_window) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  assert property (stable_until_ready(s_axis_tvalid, s_axis_tready,
                                      {s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser}))
  else fail("s_axis beat changed or dropped before TREADY");

  assert property (stable_until_ready(m_axis_tvalid, m_axis_tready,
                                      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tdest,
                                       m_axis_tuser}))
  else fail("m_axis beat changed or dropped before TREADY");

  assert property (stable_until_ready(m_axi_awvalid, m_axi_awready,
                                      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                                       m_axi_awburst}))
  else fail("AW request changed or dropped before AWREADY");

  assert property (stable_until_ready(m_axi_wvalid, m_axi_wready,
                                      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
  else fail("W beat changed or dropped before WREADY");

  assert property (stable_until_ready(m_axi_bvalid, m_axi_bready, {m_axi_bid, m_axi_bresp}))
  else fail("B response changed or dropped before BREADY");

  assert property (stable_until_ready(m_axi_arvalid, m_axi_arready,
                                      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                                       m_axi_arburst}))
  else fail("AR request changed or dropped before ARREADY");

  assert property (stable_until_ready(m_axi_rvalid, m_axi_rready,
                                      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}))
  else fail("R beat changed or dropped before RREADY");

  assert property (stable_until_ready(s_axil_awvalid, s_axil_awready, s_axil_awaddr))
  else fail("s_axil AW changed or dropped before AWREADY");

  assert property (stable_until_ready(s_axil_wvalid, s_axil_wready, {s_axil_wdata, s_axil_wstrb}))
  else fail("s_axil W changed or dropped before WREADY");

  assert property (stable_until_ready(s_axil_bvalid, s_axil_bready, s_axil_bresp))
  else fail("s_axil B changed or dropped before BREADY");

  assert property (stable_until_ready(s_axil_arvalid, s_axil_arready, s_axil_araddr))
  else fail("s_axil AR changed or dropped before ARREADY");

  assert property (stable_until_ready(s_axil_rvalid, s_axil_rready, {s_axil_rdata, s_axil_rresp}))
  else fail("s_axil R changed or dropped before RREADY");

  // Known handshake signals out of reset
  assert property (@(posedge clk) disable iff (reset_window)
                   !$isunknown({s_axis_tready, m_axis_tvalid, m_axi_awvalid, m_axi_wvalid,
                                m_axi_bready, m_axi_arvalid, m_axi_rready, s_axil_awready,
                                s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid}))
  else fail("a handshake output of mtm_top is unknown");

  // Quiet datapath ports through reset and the first cycle after it
  assert property (@(posedge clk) !rst_n |=> quiet)
  else fail("datapath handshake signal asserted during reset or in the cycle after it");

  // AXI4 burst rules of the packet buffer
  property burst_ok(logic valid, logic [3:0] id, logic [31:0] addr, logic [7:0] len,
                    logic [2:0] size, logic [1:0] burst);
    @(posedge clk) disable iff (reset_window)
      valid |-> id == '0 && len <= 8'd15 && size == 3'd4 && burst == 2'b01 && addr[3:0] == 4'd0 &&
                ({1'b0, addr[7:0]} + 9'(({1'b0, len} + 9'd1) << 4)) <= 9'd256;
  endproperty

  assert property (burst_ok(m_axi_awvalid, m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                            m_axi_awburst))
  else fail($sformatf("AW addr 0x%08h len %0d size %0d burst %0d id %0d breaks the burst rules",
                      m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awid));

  assert property (burst_ok(m_axi_arvalid, m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                            m_axi_arburst))
  else fail($sformatf("AR addr 0x%08h len %0d size %0d burst %0d id %0d breaks the burst rules",
                      m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid));

  // Output beat shape
  assert property (@(posedge clk) disable iff (reset_window)
                   m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == '1)
  else fail($sformatf("m_axis TKEEP 0x%04h on a beat that is not the last", m_axis_tkeep));

  assert property (@(posedge clk) disable iff (reset_window)
                   m_axis_tvalid |-> m_axis_tkeep != '0 &&
                                     ((m_axis_tkeep + 1'b1) & m_axis_tkeep) == '0)
  else fail($sformatf("m_axis TKEEP 0x%04h not contiguous from lane 0", m_axis_tkeep));

  // Every register access answered OKAY
  assert property (@(posedge clk) disable iff (reset_window)
      s_axil_bvalid |-> s_axil_bresp == 2'b00)
  else fail("s_axil BRESP is not OKAY");

  assert property (@(posedge clk) disable iff (reset_window)
      s_axil_rvalid |-> s_axil_rresp == 2'b00)
  else fail("s_axil RRESP is not OKAY");

  // Datapath handshake signals stay low until INIT_DONE. A STATUS read that returns
  // INIT_DONE 0 proves initialization was still running when its AR was taken, so any
  // such signal seen high before that AR is an error. Checking stops at the first read
  // of INIT_DONE 1, because a soft reset may clear it again while AXI4 drains.
  longint unsigned since_reset;
  longint unsigned first_active;
  longint unsigned status_ar_cycle;
  bit              active_seen;
  bit              status_read;
  bit              init_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
      active_seen <= 1'b0;
      status_read <= 1'b0;
      init_read   <= 1'b0;
    end else begin
      since_reset <= since_reset + 1;
      if (!quiet && !active_seen) begin
        active_seen  <= 1'b1;
        first_active <= since_reset;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        status_read     <= (s_axil_araddr == `MTM_REG_STATUS);
        status_ar_cycle <= since_reset;
      end
      if (s_axil_rvalid && s_axil_rready && status_read && !init_read) begin
        if (s_axil_rdata[`MTM_STATUS_INIT_DONE]) init_read <= 1'b1;
        else if (active_seen && first_active < status_ar_cycle)
          fail($sformatf("datapath handshake signal asserted %0d cycles after reset, before INIT_DONE",
                         first_active));
      end
    end
  end

endmodule

bind mtm_top mtm_ports_sva u_ports_sva (.*);
