// Single-port RAM wrapper test

module mtm_ram_sp_tb #(
    parameter integer LARGE_DEPTH    = 1000,
    parameter integer LARGE_WIDTH    = 70,
    parameter integer PARTIAL_WRITES = 1,
    parameter integer OUT_REG        = 0,
    parameter integer OPERATIONS     = 20000
);

  reg clk = 1'b0;
  always #5 clk = ~clk;

  integer errors = 0;

  // Small flop array with an odd depth
  localparam integer SMALL_DEPTH = 48;
  localparam integer SMALL_WIDTH = 20;
  localparam integer SMALL_ADDR_W = 6;

  reg                     small_en;
  reg                     small_we;
  reg  [SMALL_ADDR_W-1:0] small_addr;
  reg  [ SMALL_WIDTH-1:0] small_wdata;
  reg  [ SMALL_WIDTH-1:0] small_wmask;
  wire [ SMALL_WIDTH-1:0] small_rdata;

  mtm_ram_sp #(
      .DEPTH  (SMALL_DEPTH),
      .WIDTH  (SMALL_WIDTH),
      .OUT_REG(OUT_REG)
  ) u_small (
      .clk  (clk),
      .en   (small_en),
      .we   (small_we),
      .addr (small_addr),
      .wdata(small_wdata),
      .wmask(small_wmask),
      .rdata(small_rdata)
  );

  // Large array that a synthesis run maps onto macros
  localparam integer LARGE_ADDR_W = $clog2(LARGE_DEPTH);

  reg                     large_en;
  reg                     large_we;
  reg  [LARGE_ADDR_W-1:0] large_addr;
  reg  [ LARGE_WIDTH-1:0] large_wdata;
  reg  [ LARGE_WIDTH-1:0] large_wmask;
  wire [ LARGE_WIDTH-1:0] large_rdata;

  mtm_ram_sp #(
      .DEPTH         (LARGE_DEPTH),
      .WIDTH         (LARGE_WIDTH),
      .PARTIAL_WRITES(PARTIAL_WRITES),
      .OUT_REG       (OUT_REG)
  ) u_large (
      .clk  (clk),
      .en   (large_en),
      .we   (large_we),
      .addr (large_addr),
      .wdata(large_wdata),
      .wmask(large_wmask),
      .rdata(large_rdata)
  );

  // Reference contents, with a known flag per bit
  reg [SMALL_WIDTH-1:0] small_model[0:SMALL_DEPTH-1];
  reg [SMALL_WIDTH-1:0] small_known[0:SMALL_DEPTH-1];
  reg [SMALL_WIDTH-1:0] small_expect;
  reg [SMALL_WIDTH-1:0] small_expect_known;
  reg [LARGE_WIDTH-1:0] large_model[0:LARGE_DEPTH-1];
  reg [LARGE_WIDTH-1:0] large_known[0:LARGE_DEPTH-1];
  reg [LARGE_WIDTH-1:0] large_expect;
  reg [LARGE_WIDTH-1:0] large_expect_known;

  // Words read in the last cycle, which a staged RAM shows one edge later
  reg small_staged;
  reg large_staged;
  reg [SMALL_WIDTH-1:0] small_staged_value;
  reg [SMALL_WIDTH-1:0] small_staged_known;
  reg [LARGE_WIDTH-1:0] large_staged_value;
  reg [LARGE_WIDTH-1:0] large_staged_known;

  function automatic [LARGE_WIDTH-1:0] random_word();
    integer position;
    for (position = 0; position < LARGE_WIDTH; position = position + 1) begin
      random_word[position] = $urandom % 2;
    end
  endfunction

  function automatic [LARGE_WIDTH-1:0] random_mask(input integer style);
    case (style)
      0: random_mask = {LARGE_WIDTH{1'b1}};
      1: random_mask = {LARGE_WIDTH{1'b0}};
      default: random_mask = random_word();
    endcase
  endfunction

  integer operation;
  integer index;
  integer reads;

  initial begin
    for (index = 0; index < SMALL_DEPTH; index = index + 1) begin
      small_known[index] = '0;
      small_model[index] = '0;
    end
    for (index = 0; index < LARGE_DEPTH; index = index + 1) begin
      large_known[index] = '0;
      large_model[index] = '0;
    end
    small_expect_known = '0;
    large_expect_known = '0;
    small_expect = '0;
    large_expect = '0;
    small_staged = 1'b0;
    large_staged = 1'b0;
    small_en = 1'b0;
    small_we = 1'b0;
    small_addr = '0;
    small_wdata = '0;
    small_wmask = '0;
    large_en = 1'b0;
    large_we = 1'b0;
    large_addr = '0;
    large_wdata = '0;
    large_wmask = '0;
    reads = 0;

    $display("mtm_ram_sp_tb: %0d random operations on %0dx%0d and %0dx%0d, read latency %0d",
             OPERATIONS, SMALL_DEPTH, SMALL_WIDTH, LARGE_DEPTH, LARGE_WIDTH, 1 + OUT_REG);

    for (operation = 0; operation < OPERATIONS; operation = operation + 1) begin
      // Drive one random operation on each RAM
      small_en = ($urandom % 4) != 0;
      small_we = ($urandom % 2) != 0;
      small_addr = $urandom % SMALL_DEPTH;
      small_wdata = SMALL_WIDTH'(random_word());
      small_wmask = SMALL_WIDTH'(random_mask($urandom % 3));
      large_en = ($urandom % 4) != 0;
      large_we = ($urandom % 2) != 0;
      large_addr = (operation < LARGE_DEPTH) ? operation : (operation % 3 == 0) ? $urandom % 16 : $urandom % LARGE_DEPTH;
      large_wdata = random_word();
      large_wmask = (PARTIAL_WRITES != 0) ? random_mask($urandom % 3) : random_mask(0);

      @(posedge clk);

      // Show the word read one cycle ago when the output is staged
      if (small_staged) begin
        small_expect = small_staged_value;
        small_expect_known = small_staged_known;
      end
      if (large_staged) begin
        large_expect = large_staged_value;
        large_expect_known = large_staged_known;
      end
      small_staged = 1'b0;
      large_staged = 1'b0;

      // Update the reference at the same edge
      if (small_en && small_we) begin
        small_model[small_addr] = (small_model[small_addr] & ~small_wmask) | (small_wdata & small_wmask);
        small_known[small_addr] = small_known[small_addr] | small_wmask;
      end else if (small_en) begin
        small_staged_value = small_model[small_addr];
        small_staged_known = small_known[small_addr];
        small_staged = (OUT_REG != 0);
        if (OUT_REG == 0) begin
          small_expect = small_staged_value;
          small_expect_known = small_staged_known;
        end
        reads = reads + 1;
      end
      if (large_en && large_we) begin
        large_model[large_addr] = (large_model[large_addr] & ~large_wmask) | (large_wdata & large_wmask);
        large_known[large_addr] = large_known[large_addr] | large_wmask;
      end else if (large_en) begin
        large_staged_value = large_model[large_addr];
        large_staged_known = large_known[large_addr];
        large_staged = (OUT_REG != 0);
        if (OUT_REG == 0) begin
          large_expect = large_staged_value;
          large_expect_known = large_staged_known;
        end
      end

      // Compare the known bits after the edge
      #1;
      if (((small_rdata ^ small_expect) & small_expect_known) != '0) begin
        $error("small rdata %h, expected %h (known %h)", small_rdata, small_expect,
               small_expect_known);
        errors = errors + 1;
      end
      if (((large_rdata ^ large_expect) & large_expect_known) != '0) begin
        $error("large rdata %h, expected %h (known %h)", large_rdata, large_expect,
               large_expect_known);
        errors = errors + 1;
      end
      if (operation % 5000 == 4999) begin
        $display("mtm_ram_sp_tb: %0d operations, %0d reads, %0d errors", operation + 1, reads,
                 errors);
      end
    end

    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
