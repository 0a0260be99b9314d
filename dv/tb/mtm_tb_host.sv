// AXI4-Lite host master

module mtm_tb_host (
    input  logic        clk,
    input  logic        rst_n,
    output logic        awvalid,
    input  logic        awready,
    output logic [11:0] awaddr,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [11:0] araddr,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp
);
  import mtm_tb_pkg::*;

  int unsigned seed;
  int unsigned accesses;
  longint      write_cycle;
  longint      read_cycle;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    rready  = 1'b0;
  end

  task automatic set_seed(input int unsigned value);
    seed = value;
    void'($urandom(seed));
  endtask

  // Drop every request when the block is reset under a pending access
  task automatic idle();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
  endtask

  // Write one register. AW and W go together, AW first or W first, drawn at random,
  // unless together is set.
  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       input bit together = 1'b0, input logic [3:0] strobe = 4'hF);
    int  order;
    int  gap;
    bit  aw_done;
    bit  w_done;
    bit  aw_on;
    bit  w_on;

    order   = together ? 0 : $urandom_range(0, 2);
    gap     = together ? 0 : $urandom_range(0, 2);
    aw_done = 1'b0;
    w_done  = 1'b0;
    aw_on   = (order != 2);
    w_on    = (order != 1);
    awaddr  <= address;
    wdata   <= data;
    wstrb   <= strobe;
    awvalid <= aw_on;
    wvalid  <= w_on;

    // Run both address and data phases
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (!rst_n) begin
        idle();
        return;
      end
      if (aw_on && awready) begin
        aw_done = 1'b1;
        aw_on   = 1'b0;
        awvalid <= 1'b0;
      end
      if (w_on && wready) begin
        w_done = 1'b1;
        w_on   = 1'b0;
        wvalid <= 1'b0;
      end
      if ((aw_done || aw_on) && (w_done || w_on)) continue;
      if (gap > 0) begin
        gap--;
        continue;
      end
      if (!aw_done && !aw_on) begin
        aw_on = 1'b1;
        awvalid <= 1'b1;
      end
      if (!w_done && !w_on) begin
        w_on = 1'b1;
        wvalid <= 1'b1;
      end
    end

    // Note the cycle that both phases were taken in
    write_cycle = now_cycle();

    // Take the response after a short random delay
    repeat ($urandom_range(0, 2)) begin
      @(posedge clk);
      if (!rst_n) begin
        idle();
        return;
      end
    end
    bready <= 1'b1;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        idle();
        return;
      end
    end while (!bvalid);
    bready <= 1'b0;
    if (bresp != 2'b00) fail($sformatf("s_axil write 0x%03h got BRESP %0d", address, bresp));
    accesses++;
  endtask

  // Read one register
  task automatic read(input logic [11:0] address, output logic [31:0] data);
    data = '0;
    araddr  <= address;
    arvalid <= 1'b1;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        idle();
        return;
      end
    end while (!arready);
    arvalid <= 1'b0;
    read_cycle = now_cycle();

    repeat ($urandom_range(0, 2)) begin
      @(posedge clk);
      if (!rst_n) begin
        idle();
        return;
      end
    end
    rready <= 1'b1;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        idle();
        return;
      end
    end while (!rvalid);
    rready <= 1'b0;
    data = rdata;
    if (rresp != 2'b00) fail($sformatf("s_axil read 0x%03h got RRESP %0d", address, rresp));
    accesses++;
  endtask

endmodule
