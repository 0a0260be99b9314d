// Two-port RAM wrapper test

module mtm_ram_2p_tb #(
    parameter integer DEPTH      = 64,
    parameter integer WIDTH      = 150,
    parameter integer OUT_REG    = 0,
    parameter integer OPERATIONS = 20000
);

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg               wr_en;
  reg  [ADDR_W-1:0] wr_addr;
  reg  [ WIDTH-1:0] wr_data;
  reg               rd_en;
  reg  [ADDR_W-1:0] rd_addr;
  wire [ WIDTH-1:0] rd_data;

  mtm_ram_2p #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .OUT_REG(OUT_REG)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Reference contents; a word is known once written
  reg     [WIDTH-1:0] model          [0:DEPTH-1];
  reg                 known          [0:DEPTH-1];
  reg     [WIDTH-1:0] expected;
  reg                 expect_known;
  reg                 staged;
  reg     [WIDTH-1:0] staged_value;
  reg                 staged_known;
  integer             errors = 0;
  integer             operation;
  integer             index;
  integer             collisions = 0;

  function automatic [WIDTH-1:0] random_word();
    integer position;
    begin
      for (position = 0; position < WIDTH; position = position + 1) begin
        random_word[position] = $urandom % 2;
      end
    end
  endfunction

  initial begin
    for (index = 0; index < DEPTH; index = index + 1) known[index] = 1'b0;
    expect_known = 1'b0;
    expected = '0;
    staged = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    $display("mtm_ram_2p_tb: %0d random operations on %0dx%0d, read latency %0d", OPERATIONS,
             DEPTH, WIDTH, 1 + OUT_REG);

    for (operation = 0; operation < OPERATIONS; operation = operation + 1) begin
      wr_en   = ($urandom % 3) != 0;
      wr_addr = $urandom % DEPTH;
      wr_data = random_word();
      rd_en   = ($urandom % 3) != 0;
      rd_addr = ($urandom % 4 == 0) ? wr_addr : $urandom % DEPTH;

      @(posedge clk);

      // Show the word read one cycle ago when the output is staged
      if (staged) begin
        expected = staged_value;
        expect_known = staged_known;
      end
      staged = 1'b0;

      // A read of the word being written returns undefined data
      if (rd_en) begin
        staged_value = model[rd_addr];
        staged_known = known[rd_addr] && !(wr_en && wr_addr == rd_addr);
        staged = (OUT_REG != 0);
        if (OUT_REG == 0) begin
          expected = staged_value;
          expect_known = staged_known;
        end
        if (wr_en && wr_addr == rd_addr) collisions = collisions + 1;
      end
      if (wr_en) begin
        model[wr_addr] = wr_data;
        known[wr_addr] = 1'b1;
      end

      #1;
      if (expect_known && rd_data !== expected) begin
        if (errors < 10) $error("rd_data %h, expected %h", rd_data, expected);
        errors = errors + 1;
      end
      if (operation % 5000 == 4999) begin
        $display("mtm_ram_2p_tb: %0d operations, %0d same-address cycles, %0d errors",
                 operation + 1, collisions, errors);
      end
    end

    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
