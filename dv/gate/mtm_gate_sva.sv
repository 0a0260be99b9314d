// Netlist control output checks

`include "mtm_defs.vh"

module mtm_gate_sva (
    input wire clk,
    input wire rst_n,

    input wire                        s_axis_tready,
    input wire                        m_axis_tvalid,
    input wire                        m_axis_tready,
    input wire [    `MTM_KEEP_W-1:0]  m_axis_tkeep,
    input wire                        m_axis_tlast,
    input wire [   `MTM_TDEST_W-1:0]  m_axis_tdest,
    input wire [`MTM_TUSER_OUT_W-1:0] m_axis_tuser,

    input wire                       m_axi_awvalid,
    input wire [  `MTM_AXI_ID_W-1:0] m_axi_awid,
    input wire [`MTM_AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [                7:0] m_axi_awlen,
    input wire [                2:0] m_axi_awsize,
    input wire [                1:0] m_axi_awburst,
    input wire                       m_axi_wvalid,
    input wire [    `MTM_KEEP_W-1:0] m_axi_wstrb,
    input wire                       m_axi_wlast,
    input wire                       m_axi_bready,
    input wire                       m_axi_arvalid,
    input wire [  `MTM_AXI_ID_W-1:0] m_axi_arid,
    input wire [`MTM_AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [                7:0] m_axi_arlen,
    input wire [                2:0] m_axi_arsize,
    input wire [                1:0] m_axi_arburst,
    input wire                       m_axi_rready,

    input wire       s_axil_awready,
    input wire       s_axil_wready,
    input wire       s_axil_bvalid,
    input wire [1:0] s_axil_bresp,
    input wire       s_axil_arready,
    input wire       s_axil_rvalid,
    input wire [1:0] s_axil_rresp,
    input wire       irq
);

  logic       reset_seen = 1'b0;
  logic       first_cycle_done = 1'b0;
  int unsigned cycles_checked = 0;
  int unsigned unknown_cycles = 0;

  // Gather the control outputs and the fields that go with each valid
  wire [12:0] handshakes = {
    s_axis_tready,
    m_axis_tvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  function automatic bit fields_unknown();
    fields_unknown = 1'b0;
    if (m_axis_tvalid === 1'b1 && $isunknown({m_axis_tkeep, m_axis_tlast, m_axis_tdest, m_axis_tuser}))
      fields_unknown = 1'b1;
    if (m_axi_awvalid === 1'b1 &&
        $isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}))
      fields_unknown = 1'b1;
    if (m_axi_wvalid === 1'b1 && $isunknown({m_axi_wstrb, m_axi_wlast}))
      fields_unknown = 1'b1;
    if (m_axi_arvalid === 1'b1 &&
        $isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}))
      fields_unknown = 1'b1;
    if (s_axil_bvalid === 1'b1 && $isunknown(s_axil_bresp)) fields_unknown = 1'b1;
    if (s_axil_rvalid === 1'b1 && $isunknown(s_axil_rresp)) fields_unknown = 1'b1;
  endfunction

  // Check every cycle from the first one after reset
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      if (rst_n === 1'b0) reset_seen <= 1'b1;
    end else if (reset_seen) begin
      cycles_checked <= cycles_checked + 1;
      if ($isunknown(handshakes) || fields_unknown()) begin
        unknown_cycles <= unknown_cycles + 1;
        if (unknown_cycles < 10) begin
          $error("gate: unknown control output after reset, handshakes %b", handshakes);
        end
      end
      if (!first_cycle_done) begin
        first_cycle_done <= 1'b1;
        $display("gate: first cycle after reset, control outputs %s",
                 $isunknown(handshakes) ? "UNKNOWN" : "known");
      end
    end
  end

  // Report the totals
  final begin
    $display("gate: %0d cycles after reset checked, %0d with an unknown control output",
             cycles_checked, unknown_cycles);
  end

endmodule

bind mtm_top mtm_gate_sva u_gate_sva (.*);
