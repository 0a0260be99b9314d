// Synchronous FIFO in a two-port RAM

module mtm_fifo_ram #(
    parameter integer WIDTH   = 32,
    parameter integer DEPTH   = 64,
    parameter integer PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_INDEX[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg full_reg;
  reg head_valid_reg;
  reg read_pending_reg;
  reg [WIDTH-1:0] head_reg;
  wire [WIDTH-1:0] read_data;

  wire push = s_valid && !full_reg;
  wire pop = head_valid_reg && m_ready;

  // Read the next word while the head is empty or leaves. The word is copied into a
  // head register a cycle after the read, so that no path starts at the macro output.
  // A word is in the RAM when the count exceeds the head and no read is pending.
  wire [COUNT_W-1:0] outside_ram = {{(COUNT_W - 1) {1'b0}}, head_valid_reg};
  wire fetch = !read_pending_reg && (count_reg > outside_ram) && (!head_valid_reg || pop);

  wire [PTR_W-1:0] write_ptr_next = (write_ptr_reg == LAST_SLOT) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
  wire [PTR_W-1:0] read_ptr_next = (read_ptr_reg == LAST_SLOT) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
  reg [COUNT_W-1:0] count_next;

  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  // Update pointers and flags
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg  <= {PTR_W{1'b0}};
      read_ptr_reg   <= {PTR_W{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
      full_reg         <= 1'b0;
      head_valid_reg   <= 1'b0;
      read_pending_reg <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_next;
      end
      if (fetch) begin
        read_ptr_reg <= read_ptr_next;
      end
      count_reg      <= count_next;
      full_reg       <= (count_next == FULL_COUNT);
      read_pending_reg <= fetch;
      head_valid_reg   <= read_pending_reg || (head_valid_reg && !pop);
    end
  end

  // Copy the word read into the head
  always @(posedge clk) begin
    if (read_pending_reg) begin
      head_reg <= read_data;
    end
  end

  // Store words
  mtm_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(write_ptr_reg),
      .wr_data(s_data),
      .rd_en  (fetch),
      .rd_addr(read_ptr_reg),
      .rd_data(read_data)
  );

  assign s_ready = !full_reg;
  assign m_valid = head_valid_reg;
  assign m_data  = head_reg;
  assign count   = count_reg;

endmodule
