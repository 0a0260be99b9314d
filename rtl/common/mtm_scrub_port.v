// Malaga-TM scrub access to a SECDED RAM

module mtm_scrub_port #(
    parameter ADDR_W  = 14,
    parameter DATA_W  = 42,
    parameter CHECK_W = 7
) (
    input wire clk,
    input wire rst_n,

    input  wire              req_valid,
    output wire              req_ready,
    input  wire [ADDR_W-1:0] req_index,
    output wire              rsp_valid,
    output wire              rsp_single,
    output wire              rsp_double,

    input  wire                      slot_free,
    output wire                      grant_read,
    output wire                      grant_write,
    output wire [        ADDR_W-1:0] addr,
    output wire [DATA_W+CHECK_W-1:0] wdata,
    input  wire                      write_seen,
    input  wire [        ADDR_W-1:0] write_addr,

    input wire              read_return,
    input wire [DATA_W-1:0] read_data,
    input wire              read_single,
    input wire              read_double,
    input wire              read_modify
);

  // Track one word from its read to its write back
  reg reading_reg;
  reg write_back_reg;
  reg dirty_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg [DATA_W-1:0] data_reg;
  reg rsp_valid_reg;
  reg rsp_single_reg;
  reg rsp_double_reg;

  assign grant_read = slot_free && req_valid && !reading_reg && !write_back_reg;
  assign grant_write = slot_free && write_back_reg;
  assign req_ready = grant_read;
  assign addr = write_back_reg ? addr_reg : req_index;

  wire [CHECK_W-1:0] check;

  mtm_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encoder (
      .data (data_reg),
      .check(check)
  );

  assign wdata = {check, data_reg};

  // A datapath write to the word after the scrub read it makes the write back stale
  wire overwritten = write_seen && (write_addr == addr_reg);
  wire need_write = !read_double && (read_single || read_modify);

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg    <= 1'b0;
      write_back_reg <= 1'b0;
      dirty_reg      <= 1'b0;
      rsp_valid_reg  <= 1'b0;
    end else begin
      rsp_valid_reg <= read_return;
      if (grant_read) begin
        reading_reg <= 1'b1;
        dirty_reg   <= 1'b0;
      end else if (read_return) begin
        reading_reg    <= 1'b0;
        write_back_reg <= need_write && !dirty_reg && !overwritten;
      end else if (grant_write || (write_back_reg && overwritten)) begin
        write_back_reg <= 1'b0;
      end
      if (reading_reg && overwritten) begin
        dirty_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (grant_read) begin
      addr_reg <= req_index;
    end
    if (read_return) begin
      data_reg       <= read_data;
      rsp_single_reg <= read_single;
      rsp_double_reg <= read_double;
    end
  end

  assign rsp_valid  = rsp_valid_reg;
  assign rsp_single = rsp_single_reg;
  assign rsp_double = rsp_double_reg;

endmodule
