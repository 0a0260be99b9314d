// Malaga-TM counter read-modify-write pipeline

`include "mtm_defs.vh"

module mtm_stats_pipe #(
    parameter integer ENTRY_W = 8,
    parameter integer EXTRA   = 0,
    parameter integer SMALL_W = $clog2((1 << ENTRY_W) + EXTRA)
) (
    input wire clk,
    input wire rst_n,

    input wire                  op_valid,
    input wire [           3:0] op_row,
    input wire [   ENTRY_W-1:0] op_entry,
    input wire [`MTM_LEN_W-1:0] op_value,
    input wire                  op_marked,

    input wire                    acc_big,
    input wire                    acc_big_write,
    input wire [     ENTRY_W+2:0] acc_big_addr,
    input wire                    acc_small,
    input wire                    acc_small_write,
    input wire [     SMALL_W-1:0] acc_small_addr,
    input wire [3*`MTM_CNT_W-1:0] acc_small_wdata,

    output wire [3*`MTM_CNT_W-1:0] data,
    output wire                    busy
);

  localparam integer CNT_W = `MTM_CNT_W;
  localparam integer LEN_W = `MTM_LEN_W;
  localparam integer ROW_W = 3 * CNT_W;
  localparam integer ENTRIES = 1 << ENTRY_W;
  localparam integer BIG_DEPTH = 8 * ENTRIES;
  localparam integer SMALL_DEPTH = ENTRIES + EXTRA;
  localparam integer BIG_ADDR_W = ENTRY_W + 3;

  localparam [3:0] ROW_ENQ = 4'd0;
  localparam [3:0] ROW_SENT = 4'd1;
  localparam [3:0] ROW_SMALL = 4'd8;

  // Stage registers: 1 read data on the way, 2 add, 3 write
  reg stage1_valid_reg;
  reg [3:0] stage1_row_reg;
  reg [ENTRY_W-1:0] stage1_entry_reg;
  reg [LEN_W-1:0] stage1_value_reg;
  reg stage1_marked_reg;
  reg stage1_bypass_reg;
  reg stage2_valid_reg;
  reg [3:0] stage2_row_reg;
  reg [ENTRY_W-1:0] stage2_entry_reg;
  reg [3*LEN_W-1:0] stage2_add_reg;
  reg [3*LEN_W-1:0] lane_add;
  reg [ROW_W-1:0] sum;
  integer lane;
  reg stage2_bypass_reg;
  reg stage3_valid_reg;
  reg [3:0] stage3_row_reg;
  reg [ENTRY_W-1:0] stage3_entry_reg;

  // An op issued two cycles earlier is still in its add stage and has not written its
  // row, so a following op on the same row takes the sum instead of the RAM word
  wire op_bypass = stage2_valid_reg && (stage2_row_reg == op_row) && (stage2_entry_reg == op_entry);

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
      stage3_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= op_valid;
      stage2_valid_reg <= stage1_valid_reg;
      stage3_valid_reg <= stage2_valid_reg;
    end
  end

  always @(posedge clk) begin
    stage1_row_reg    <= op_row;
    stage1_entry_reg  <= op_entry;
    stage1_value_reg  <= op_value;
    stage1_marked_reg <= op_marked;
    stage1_bypass_reg <= op_bypass;
    stage2_row_reg    <= stage1_row_reg;
    stage2_entry_reg  <= stage1_entry_reg;
    stage2_add_reg    <= lane_add;
    stage2_bypass_reg <= stage1_bypass_reg;
    stage3_row_reg    <= stage2_row_reg;
    stage3_entry_reg  <= stage2_entry_reg;
  end

  // RAM ports: ops read in stage 0 and write in stage 3. The controller's accesses
  // come only while no op uses that RAM, and its writes to the big RAM clear words.
  wire op_big = op_valid && (op_row != ROW_SMALL);
  wire op_small = op_valid && (op_row == ROW_SMALL);
  wire write_big = stage3_valid_reg && (stage3_row_reg != ROW_SMALL);
  wire write_small = stage3_valid_reg && (stage3_row_reg == ROW_SMALL);

  wire big_en = op_big || write_big || acc_big;
  wire big_we = write_big || (acc_big && acc_big_write);
  wire [BIG_ADDR_W-1:0] big_addr = op_big ? {op_row[2:0], op_entry} :
      write_big ? {stage3_row_reg[2:0], stage3_entry_reg} : acc_big_addr;
  wire [ROW_W-1:0] big_wdata = write_big ? sum : {ROW_W{1'b0}};

  wire small_en = op_small || write_small || acc_small;
  wire small_we = write_small || (acc_small && acc_small_write);
  wire [SMALL_W-1:0] small_addr = op_small ? {{(SMALL_W - ENTRY_W) {1'b0}}, op_entry} :
      write_small ? {{(SMALL_W - ENTRY_W) {1'b0}}, stage3_entry_reg} : acc_small_addr;
  wire [ROW_W-1:0] small_wdata = write_small ? sum : acc_small_wdata;

  wire [ROW_W-1:0] big_rdata;
  wire [ROW_W-1:0] small_rdata;

  mtm_ram_sp #(
      .DEPTH         (BIG_DEPTH),
      .WIDTH         (ROW_W),
      .PARTIAL_WRITES(0)
  ) u_big (
      .clk  (clk),
      .en   (big_en),
      .we   (big_we),
      .addr (big_addr),
      .wdata(big_wdata),
      .wmask({ROW_W{1'b1}}),
      .rdata(big_rdata)
  );

  mtm_ram_sp #(
      .DEPTH         (SMALL_DEPTH),
      .WIDTH         (ROW_W),
      .PARTIAL_WRITES(0),
      .ADDR_W        (SMALL_W)
  ) u_small (
      .clk  (clk),
      .en   (small_en),
      .we   (small_we),
      .addr (small_addr),
      .wdata(small_wdata),
      .wmask({ROW_W{1'b1}}),
      .rdata(small_rdata)
  );

  // Register the word read in the previous cycle
  reg read_big_reg;
  reg read_small_reg;
  reg [ROW_W-1:0] data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_big_reg   <= 1'b0;
      read_small_reg <= 1'b0;
    end else begin
      read_big_reg   <= big_en && !big_we;
      read_small_reg <= small_en && !small_we;
    end
  end

  always @(posedge clk) begin
    if (read_big_reg) begin
      data_reg <= big_rdata;
    end else if (read_small_reg) begin
      data_reg <= small_rdata;
    end
  end

  assign data = data_reg;

  // Find the step of each counter of the row a cycle ahead of the add

  always @(*) begin
    lane_add = {(3 * LEN_W) {1'b0}};
    case (stage1_row_reg)
      ROW_ENQ: begin
        lane_add[0+:LEN_W] = {{(LEN_W - 1) {1'b0}}, 1'b1};
        lane_add[LEN_W+:LEN_W] = stage1_value_reg;
        lane_add[2*LEN_W+:LEN_W] = {{(LEN_W - 1) {1'b0}}, stage1_marked_reg};
      end
      ROW_SENT: begin
        lane_add[0+:LEN_W] = {{(LEN_W - 1) {1'b0}}, 1'b1};
        lane_add[LEN_W+:LEN_W] = stage1_value_reg;
      end
      default: begin
        for (lane = 0; lane < 3; lane = lane + 1) begin
          lane_add[lane*LEN_W+:LEN_W] = {
            {(LEN_W - 1) {1'b0}}, (stage1_value_reg[1:0] == lane[1:0])
          };
        end
      end
    endcase
  end

  // Add the step to the low 16 bits of each counter, and find each 16-bit piece above
  // plus one beside it, with no carry between pieces. The write stage picks each piece by
  // the carry that reaches it, so no carry chain is longer than 16 bits in any cycle.
  localparam integer PIECE_W = 16;
  localparam integer PIECES = CNT_W / PIECE_W;
  localparam integer HIGH_W = CNT_W - PIECE_W;
  localparam integer UPPER = PIECES - 1;

  reg [3*(PIECE_W+1)-1:0] low_reg;
  reg [3*HIGH_W-1:0] high_reg;
  reg [3*HIGH_W-1:0] high_plus_reg;
  reg [3*UPPER-1:0] high_full_reg;
  reg [ROW_W-1:0] base;
  reg [3*(PIECE_W+1)-1:0] low_next;
  reg [3*HIGH_W-1:0] high_plus_next;
  reg [3*UPPER-1:0] high_full_next;
  reg carry;
  integer piece;

  always @(*) begin
    for (lane = 0; lane < 3; lane = lane + 1) begin
      sum[lane*CNT_W+:PIECE_W] = low_reg[lane*(PIECE_W+1)+:PIECE_W];
      carry = low_reg[lane*(PIECE_W+1)+PIECE_W];
      for (piece = 0; piece < UPPER; piece = piece + 1) begin
        sum[lane*CNT_W+PIECE_W+piece*PIECE_W+:PIECE_W] = carry ?
            high_plus_reg[lane*HIGH_W+piece*PIECE_W+:PIECE_W] :
            high_reg[lane*HIGH_W+piece*PIECE_W+:PIECE_W];
        carry = carry && high_full_reg[lane*UPPER+piece];
      end
    end
    base = stage2_bypass_reg ? sum : data_reg;
    for (lane = 0; lane < 3; lane = lane + 1) begin
      low_next[lane*(PIECE_W+1)+:PIECE_W+1] = {1'b0, base[lane*CNT_W+:PIECE_W]} +
          {{(PIECE_W + 1 - LEN_W) {1'b0}}, stage2_add_reg[lane*LEN_W+:LEN_W]};
      for (piece = 0; piece < UPPER; piece = piece + 1) begin
        high_plus_next[lane*HIGH_W+piece*PIECE_W+:PIECE_W] =
            base[lane*CNT_W+PIECE_W+piece*PIECE_W+:PIECE_W] + 1'b1;
        high_full_next[lane*UPPER+piece] =
            (base[lane*CNT_W+PIECE_W+piece*PIECE_W+:PIECE_W] == {PIECE_W{1'b1}});
      end
    end
  end

  always @(posedge clk) begin
    if (stage2_valid_reg) begin
      low_reg <= low_next;
      for (lane = 0; lane < 3; lane = lane + 1) begin
        high_reg[lane*HIGH_W+:HIGH_W] <= base[lane*CNT_W+PIECE_W+:HIGH_W];
      end
      high_plus_reg <= high_plus_next;
      high_full_reg <= high_full_next;
    end
  end

  assign busy = stage1_valid_reg || stage2_valid_reg || stage3_valid_reg;

endmodule
