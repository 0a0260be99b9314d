// RAM wrapper checkers

module mtm_ram_sp_sva #(
    parameter integer DEPTH          = 256,
    parameter integer WIDTH          = 32,
    parameter integer PARTIAL_WRITES = 1,
    parameter integer ADDR_W         = 8
) (
    input wire              clk,
    input wire              en,
    input wire              we,
    input wire [ADDR_W-1:0] addr,
    input wire [ WIDTH-1:0] wmask
);

  initial begin
    if (WIDTH > 255) begin
      $fatal(1, "%m: macro mapping covers words of up to 255 bits, WIDTH is %0d", WIDTH);
    end
  end

  // Check each access
  address_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));

  address_in_range :
  assert property (@(posedge clk) en |-> addr < DEPTH);

  whole_word_write :
  assert property (@(posedge clk) (PARTIAL_WRITES == 0 && en && we) |-> &wmask);

  partial_write_seen :
  cover property (@(posedge clk) en && we && !(&wmask) && |wmask);

endmodule

module mtm_ram_2p_sva #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input wire              clk,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire              rd_en,
    input wire [ADDR_W-1:0] rd_addr
);

  initial begin
    if (WIDTH > 255) begin
      $fatal(1, "%m: macro mapping covers words of up to 255 bits, WIDTH is %0d", WIDTH);
    end
  end

  // Check each access
  write_address_in_range :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr) && wr_addr < DEPTH);

  read_address_in_range :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr) && rd_addr < DEPTH);

  same_address_seen :
  cover property (@(posedge clk) wr_en && rd_en && wr_addr == rd_addr);

endmodule

bind mtm_ram_sp mtm_ram_sp_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .PARTIAL_WRITES(PARTIAL_WRITES),
    .ADDR_W(ADDR_W)
) u_mtm_ram_sp_sva (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wmask(wmask)
);

bind mtm_ram_2p mtm_ram_2p_sva #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_mtm_ram_2p_sva (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
