// SRAM macro models for simulation of the macro build

// Each model writes and reads in the clock edge where its port is enabled, and its
// output holds between reads, like the kit's behavioral models.

module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 5:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire [63:0] A_BM,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 5:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  reg [63:0] memory[0:63];
  reg [63:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_256x8_c3_bm_bist (
    input  wire       A_CLK,
    input  wire       A_MEN,
    input  wire       A_WEN,
    input  wire       A_REN,
    input  wire [7:0] A_ADDR,
    input  wire [7:0] A_DIN,
    input  wire [7:0] A_BM,
    input  wire       A_DLY,
    output wire [7:0] A_DOUT,
    input  wire       A_BIST_CLK,
    input  wire       A_BIST_EN,
    input  wire       A_BIST_MEN,
    input  wire       A_BIST_WEN,
    input  wire       A_BIST_REN,
    input  wire [7:0] A_BIST_ADDR,
    input  wire [7:0] A_BIST_DIN,
    input  wire [7:0] A_BIST_BM
);

  reg [7:0] memory[0:255];
  reg [7:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_256x16_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [15:0] A_DIN,
    input  wire [15:0] A_BM,
    input  wire        A_DLY,
    output wire [15:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [15:0] A_BIST_DIN,
    input  wire [15:0] A_BIST_BM
);

  reg [15:0] memory[0:255];
  reg [15:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_256x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire [31:0] A_BM,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM
);

  reg [31:0] memory[0:255];
  reg [31:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_256x48_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [47:0] A_DIN,
    input  wire [47:0] A_BM,
    input  wire        A_DLY,
    output wire [47:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [47:0] A_BIST_DIN,
    input  wire [47:0] A_BIST_BM
);

  reg [47:0] memory[0:255];
  reg [47:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_256x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire [63:0] A_BM,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  reg [63:0] memory[0:255];
  reg [63:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_512x8_c3_bm_bist (
    input  wire       A_CLK,
    input  wire       A_MEN,
    input  wire       A_WEN,
    input  wire       A_REN,
    input  wire [8:0] A_ADDR,
    input  wire [7:0] A_DIN,
    input  wire [7:0] A_BM,
    input  wire       A_DLY,
    output wire [7:0] A_DOUT,
    input  wire       A_BIST_CLK,
    input  wire       A_BIST_EN,
    input  wire       A_BIST_MEN,
    input  wire       A_BIST_WEN,
    input  wire       A_BIST_REN,
    input  wire [8:0] A_BIST_ADDR,
    input  wire [7:0] A_BIST_DIN,
    input  wire [7:0] A_BIST_BM
);

  reg [7:0] memory[0:511];
  reg [7:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_512x16_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 8:0] A_ADDR,
    input  wire [15:0] A_DIN,
    input  wire [15:0] A_BM,
    input  wire        A_DLY,
    output wire [15:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 8:0] A_BIST_ADDR,
    input  wire [15:0] A_BIST_DIN,
    input  wire [15:0] A_BIST_BM
);

  reg [15:0] memory[0:511];
  reg [15:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_512x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 8:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire [31:0] A_BM,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 8:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM
);

  reg [31:0] memory[0:511];
  reg [31:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 8:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire [63:0] A_BM,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 8:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  reg [63:0] memory[0:511];
  reg [63:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_1024x8_c2_bm_bist (
    input  wire       A_CLK,
    input  wire       A_MEN,
    input  wire       A_WEN,
    input  wire       A_REN,
    input  wire [9:0] A_ADDR,
    input  wire [7:0] A_DIN,
    input  wire [7:0] A_BM,
    input  wire       A_DLY,
    output wire [7:0] A_DOUT,
    input  wire       A_BIST_CLK,
    input  wire       A_BIST_EN,
    input  wire       A_BIST_MEN,
    input  wire       A_BIST_WEN,
    input  wire       A_BIST_REN,
    input  wire [9:0] A_BIST_ADDR,
    input  wire [7:0] A_BIST_DIN,
    input  wire [7:0] A_BIST_BM
);

  reg [7:0] memory[0:1023];
  reg [7:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_1024x16_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 9:0] A_ADDR,
    input  wire [15:0] A_DIN,
    input  wire [15:0] A_BM,
    input  wire        A_DLY,
    output wire [15:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 9:0] A_BIST_ADDR,
    input  wire [15:0] A_BIST_DIN,
    input  wire [15:0] A_BIST_BM
);

  reg [15:0] memory[0:1023];
  reg [15:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_1024x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 9:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire [31:0] A_BM,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 9:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM
);

  reg [31:0] memory[0:1023];
  reg [31:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_1024x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 9:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire [63:0] A_BM,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 9:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  reg [63:0] memory[0:1023];
  reg [63:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_2048x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [10:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire [63:0] A_BM,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [10:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  reg [63:0] memory[0:2047];
  reg [63:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_4096x8_c3_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [11:0] A_ADDR,
    input  wire [ 7:0] A_DIN,
    input  wire [ 7:0] A_BM,
    input  wire        A_DLY,
    output wire [ 7:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [11:0] A_BIST_ADDR,
    input  wire [ 7:0] A_BIST_DIN,
    input  wire [ 7:0] A_BIST_BM
);

  reg [7:0] memory[0:4095];
  reg [7:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_4096x16_c3_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [11:0] A_ADDR,
    input  wire [15:0] A_DIN,
    input  wire [15:0] A_BM,
    input  wire        A_DLY,
    output wire [15:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [11:0] A_BIST_ADDR,
    input  wire [15:0] A_BIST_DIN,
    input  wire [15:0] A_BIST_BM
);

  reg [15:0] memory[0:4095];
  reg [15:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_1P_8192x32_c4 (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [12:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT
);

  reg [31:0] memory[0:8191];
  reg [31:0] a_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~{32{1'b1}}) | (A_DIN & {32{1'b1}});
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;

endmodule

module RM_IHPSG13_2P_64x22_c2 (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 5:0] A_ADDR,
    input  wire [21:0] A_DIN,
    input  wire        A_DLY,
    output wire [21:0] A_DOUT,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 5:0] B_ADDR,
    input  wire [21:0] B_DIN,
    input  wire        B_DLY,
    output wire [21:0] B_DOUT
);

  reg [21:0] memory[0:63];
  reg [21:0] a_out_reg;
  reg [21:0] b_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~{22{1'b1}}) | (A_DIN & {22{1'b1}});
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~{22{1'b1}}) | (B_DIN & {22{1'b1}});
    end else if (B_MEN && B_REN) begin
      b_out_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;
  assign B_DOUT = b_out_reg;

endmodule

module RM_IHPSG13_2P_64x32_c2 (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 5:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 5:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT
);

  reg [31:0] memory[0:63];
  reg [31:0] a_out_reg;
  reg [31:0] b_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~{32{1'b1}}) | (A_DIN & {32{1'b1}});
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~{32{1'b1}}) | (B_DIN & {32{1'b1}});
    end else if (B_MEN && B_REN) begin
      b_out_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;
  assign B_DOUT = b_out_reg;

endmodule

module RM_IHPSG13_2P_256x8_c2_bm_bist (
    input  wire       A_CLK,
    input  wire       A_MEN,
    input  wire       A_WEN,
    input  wire       A_REN,
    input  wire [7:0] A_ADDR,
    input  wire [7:0] A_DIN,
    input  wire [7:0] A_BM,
    input  wire       A_DLY,
    output wire [7:0] A_DOUT,
    input  wire       A_BIST_CLK,
    input  wire       A_BIST_EN,
    input  wire       A_BIST_MEN,
    input  wire       A_BIST_WEN,
    input  wire       A_BIST_REN,
    input  wire [7:0] A_BIST_ADDR,
    input  wire [7:0] A_BIST_DIN,
    input  wire [7:0] A_BIST_BM,
    input  wire       B_CLK,
    input  wire       B_MEN,
    input  wire       B_WEN,
    input  wire       B_REN,
    input  wire [7:0] B_ADDR,
    input  wire [7:0] B_DIN,
    input  wire [7:0] B_BM,
    input  wire       B_DLY,
    output wire [7:0] B_DOUT,
    input  wire       B_BIST_CLK,
    input  wire       B_BIST_EN,
    input  wire       B_BIST_MEN,
    input  wire       B_BIST_WEN,
    input  wire       B_BIST_REN,
    input  wire [7:0] B_BIST_ADDR,
    input  wire [7:0] B_BIST_DIN,
    input  wire [7:0] B_BIST_BM
);

  reg [7:0] memory[0:255];
  reg [7:0] a_out_reg;
  reg [7:0] b_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
    end else if (B_MEN && B_REN) begin
      b_out_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;
  assign B_DOUT = b_out_reg;

endmodule

module RM_IHPSG13_2P_256x16_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [15:0] A_DIN,
    input  wire [15:0] A_BM,
    input  wire        A_DLY,
    output wire [15:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [15:0] A_BIST_DIN,
    input  wire [15:0] A_BIST_BM,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 7:0] B_ADDR,
    input  wire [15:0] B_DIN,
    input  wire [15:0] B_BM,
    input  wire        B_DLY,
    output wire [15:0] B_DOUT,
    input  wire        B_BIST_CLK,
    input  wire        B_BIST_EN,
    input  wire        B_BIST_MEN,
    input  wire        B_BIST_WEN,
    input  wire        B_BIST_REN,
    input  wire [ 7:0] B_BIST_ADDR,
    input  wire [15:0] B_BIST_DIN,
    input  wire [15:0] B_BIST_BM
);

  reg [15:0] memory[0:255];
  reg [15:0] a_out_reg;
  reg [15:0] b_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
    end else if (B_MEN && B_REN) begin
      b_out_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;
  assign B_DOUT = b_out_reg;

endmodule

module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire [31:0] A_BM,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 7:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire [31:0] B_BM,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT,
    input  wire        B_BIST_CLK,
    input  wire        B_BIST_EN,
    input  wire        B_BIST_MEN,
    input  wire        B_BIST_WEN,
    input  wire        B_BIST_REN,
    input  wire [ 7:0] B_BIST_ADDR,
    input  wire [31:0] B_BIST_DIN,
    input  wire [31:0] B_BIST_BM
);

  reg [31:0] memory[0:255];
  reg [31:0] a_out_reg;
  reg [31:0] b_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
    end else if (B_MEN && B_REN) begin
      b_out_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;
  assign B_DOUT = b_out_reg;

endmodule

module RM_IHPSG13_2P_512x8_c2_bm_bist (
    input  wire       A_CLK,
    input  wire       A_MEN,
    input  wire       A_WEN,
    input  wire       A_REN,
    input  wire [8:0] A_ADDR,
    input  wire [7:0] A_DIN,
    input  wire [7:0] A_BM,
    input  wire       A_DLY,
    output wire [7:0] A_DOUT,
    input  wire       A_BIST_CLK,
    input  wire       A_BIST_EN,
    input  wire       A_BIST_MEN,
    input  wire       A_BIST_WEN,
    input  wire       A_BIST_REN,
    input  wire [8:0] A_BIST_ADDR,
    input  wire [7:0] A_BIST_DIN,
    input  wire [7:0] A_BIST_BM,
    input  wire       B_CLK,
    input  wire       B_MEN,
    input  wire       B_WEN,
    input  wire       B_REN,
    input  wire [8:0] B_ADDR,
    input  wire [7:0] B_DIN,
    input  wire [7:0] B_BM,
    input  wire       B_DLY,
    output wire [7:0] B_DOUT,
    input  wire       B_BIST_CLK,
    input  wire       B_BIST_EN,
    input  wire       B_BIST_MEN,
    input  wire       B_BIST_WEN,
    input  wire       B_BIST_REN,
    input  wire [8:0] B_BIST_ADDR,
    input  wire [7:0] B_BIST_DIN,
    input  wire [7:0] B_BIST_BM
);

  reg [7:0] memory[0:511];
  reg [7:0] a_out_reg;
  reg [7:0] b_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
    end else if (B_MEN && B_REN) begin
      b_out_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;
  assign B_DOUT = b_out_reg;

endmodule

module RM_IHPSG13_2P_512x16_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 8:0] A_ADDR,
    input  wire [15:0] A_DIN,
    input  wire [15:0] A_BM,
    input  wire        A_DLY,
    output wire [15:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 8:0] A_BIST_ADDR,
    input  wire [15:0] A_BIST_DIN,
    input  wire [15:0] A_BIST_BM,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 8:0] B_ADDR,
    input  wire [15:0] B_DIN,
    input  wire [15:0] B_BM,
    input  wire        B_DLY,
    output wire [15:0] B_DOUT,
    input  wire        B_BIST_CLK,
    input  wire        B_BIST_EN,
    input  wire        B_BIST_MEN,
    input  wire        B_BIST_WEN,
    input  wire        B_BIST_REN,
    input  wire [ 8:0] B_BIST_ADDR,
    input  wire [15:0] B_BIST_DIN,
    input  wire [15:0] B_BIST_BM
);

  reg [15:0] memory[0:511];
  reg [15:0] a_out_reg;
  reg [15:0] b_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
    end else if (B_MEN && B_REN) begin
      b_out_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;
  assign B_DOUT = b_out_reg;

endmodule

module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 8:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire [31:0] A_BM,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 8:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 8:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire [31:0] B_BM,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT,
    input  wire        B_BIST_CLK,
    input  wire        B_BIST_EN,
    input  wire        B_BIST_MEN,
    input  wire        B_BIST_WEN,
    input  wire        B_BIST_REN,
    input  wire [ 8:0] B_BIST_ADDR,
    input  wire [31:0] B_BIST_DIN,
    input  wire [31:0] B_BIST_BM
);

  reg [31:0] memory[0:511];
  reg [31:0] a_out_reg;
  reg [31:0] b_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
    end else if (B_MEN && B_REN) begin
      b_out_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;
  assign B_DOUT = b_out_reg;

endmodule

module RM_IHPSG13_2P_1024x16_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 9:0] A_ADDR,
    input  wire [15:0] A_DIN,
    input  wire [15:0] A_BM,
    input  wire        A_DLY,
    output wire [15:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 9:0] A_BIST_ADDR,
    input  wire [15:0] A_BIST_DIN,
    input  wire [15:0] A_BIST_BM,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 9:0] B_ADDR,
    input  wire [15:0] B_DIN,
    input  wire [15:0] B_BM,
    input  wire        B_DLY,
    output wire [15:0] B_DOUT,
    input  wire        B_BIST_CLK,
    input  wire        B_BIST_EN,
    input  wire        B_BIST_MEN,
    input  wire        B_BIST_WEN,
    input  wire        B_BIST_REN,
    input  wire [ 9:0] B_BIST_ADDR,
    input  wire [15:0] B_BIST_DIN,
    input  wire [15:0] B_BIST_BM
);

  reg [15:0] memory[0:1023];
  reg [15:0] a_out_reg;
  reg [15:0] b_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
    end else if (B_MEN && B_REN) begin
      b_out_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;
  assign B_DOUT = b_out_reg;

endmodule

module RM_IHPSG13_2P_1024x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 9:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire [31:0] A_BM,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 9:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 9:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire [31:0] B_BM,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT,
    input  wire        B_BIST_CLK,
    input  wire        B_BIST_EN,
    input  wire        B_BIST_MEN,
    input  wire        B_BIST_WEN,
    input  wire        B_BIST_REN,
    input  wire [ 9:0] B_BIST_ADDR,
    input  wire [31:0] B_BIST_DIN,
    input  wire [31:0] B_BIST_BM
);

  reg [31:0] memory[0:1023];
  reg [31:0] a_out_reg;
  reg [31:0] b_out_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      a_out_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
    end else if (B_MEN && B_REN) begin
      b_out_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = a_out_reg;
  assign B_DOUT = b_out_reg;

endmodule
