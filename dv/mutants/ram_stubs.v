// RAM wrappers as black boxes

module mtm_ram_sp #(
    parameter integer DEPTH          = 256,
    parameter integer WIDTH          = 32,
    parameter integer PARTIAL_WRITES = 1,
    parameter integer OUT_REG        = 0,
    parameter integer ADDR_W         = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [ WIDTH-1:0] wmask,
    output wire [ WIDTH-1:0] rdata
);

  assign rdata = {WIDTH{1'b0}};

endmodule

module mtm_ram_2p #(
    parameter integer DEPTH   = 256,
    parameter integer WIDTH   = 32,
    parameter integer OUT_REG = 0,
    parameter integer ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  assign rd_data = {WIDTH{1'b0}};

endmodule
