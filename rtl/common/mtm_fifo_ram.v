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

  wire [PTR_W-1:0] write_ptr;
  wire [PTR_W-1:0] read_ptr;
  wire full;
  wire filled;
  reg head_valid_reg;
  reg read_pending_reg;
  reg [WIDTH-1:0] head_reg;
  wire [WIDTH-1:0] read_data;

  wire push = s_valid && !full;
  wire pop = head_valid_reg && m_ready;

  // Read the next word while the head is empty or leaves. The word is copied into a
  // head register a cycle after the read, so that no path starts at the macro output.
  // A word is in the RAM when the count exceeds the head and no read is pending.
  wire word_in_ram = head_valid_reg ? (count > {{(COUNT_W - 1) {1'b0}}, 1'b1}) : filled;
  wire fetch = !read_pending_reg && word_in_ram && (!head_valid_reg || pop);

  mtm_fifo_ptr #(
      .DEPTH  (DEPTH),
      .PTR_W  (PTR_W),
      .COUNT_W(COUNT_W)
  ) u_ptr (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .pop      (pop),
      .read_step(fetch),
      .write_ptr(write_ptr),
      .read_ptr (read_ptr),
      .count    (count),
      .full     (full),
      .filled   (filled)
  );

  // Track the read in flight and the head
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg   <= 1'b0;
      read_pending_reg <= 1'b0;
    end else begin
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
      .wr_addr(write_ptr),
      .wr_data(s_data),
      .rd_en  (fetch),
      .rd_addr(read_ptr),
      .rd_data(read_data)
  );

  assign s_ready = !full;
  assign m_valid = head_valid_reg;
  assign m_data  = head_reg;

endmodule
