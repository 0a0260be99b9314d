// Single-port RAM wrapper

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

  localparam integer MACRO_TYPES = 18;

  // Macro table: depth, width, area in square microns, bit mask present
  function integer macro_depth(input integer macro_type);
    begin
      case (macro_type)
        0: macro_depth = 64;
        1, 2, 3, 4, 5: macro_depth = 256;
        6, 7, 8, 9: macro_depth = 512;
        10, 11, 12, 13: macro_depth = 1024;
        14: macro_depth = 2048;
        15, 16: macro_depth = 4096;
        default: macro_depth = 8192;
      endcase
    end
  endfunction

  function integer macro_width(input integer macro_type);
    begin
      case (macro_type)
        1, 6, 10, 15: macro_width = 8;
        2, 7, 11, 16: macro_width = 16;
        3, 8, 12, 17: macro_width = 32;
        4: macro_width = 48;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_area(input integer macro_type);
    begin
      case (macro_type)
        0: macro_area = 50489;
        1: macro_area = 17547;
        2: macro_area = 28127;
        3: macro_area = 49489;
        4: macro_area = 70850;
        5: macro_area = 93181;
        6: macro_area = 26138;
        7: macro_area = 45309;
        8: macro_area = 79720;
        9: macro_area = 150102;
        10: macro_area = 49419;
        11: macro_area = 79674;
        12: macro_area = 140183;
        13: macro_area = 263946;
        14: macro_area = 491634;
        15: macro_area = 146413;
        16: macro_area = 257609;
        default: macro_area = 939915;
      endcase
    end
  endfunction

  function integer macro_masked(input integer macro_type);
    begin
      macro_masked = (macro_type != 17) ? 1 : 0;
    end
  endfunction

  // Use the macro without a bit mask only where every write is a whole word
  function integer macro_usable(input integer macro_type);
    begin
      macro_usable = (macro_masked(macro_type) != 0 || PARTIAL_WRITES == 0) ? 1 : 0;
    end
  endfunction

  `include "mtm_ram_plan.vh"

  generate
    if (USE_MACROS == 0) begin : g_flops
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= (mem[addr] & ~wmask) | (wdata & wmask);
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      if (OUT_REG == 0) begin : g_direct
        assign rdata = rdata_reg;
      end else begin : g_staged
        reg             read_reg;
        reg [WIDTH-1:0] out_reg;

        // Stage the word once more, so that the latency matches the macro build
        always @(posedge clk) begin
          read_reg <= en && !we;
          if (read_reg) begin
            out_reg <= rdata_reg;
          end
        end

        assign rdata = out_reg;
      end

`ifndef SYNTHESIS
      // Fill with random words so that no test leans on a cleared RAM
      reg [WIDTH-1:0] fill;
      reg [31:0] draw;
      integer index;
      integer position;
      initial begin
        draw = 32'd0;
        for (index = 0; index <= DEPTH; index = index + 1) begin
          for (position = 0; position < WIDTH; position = position + 1) begin
            if (position % 32 == 0) begin
              draw = $urandom;
            end
            fill[position] = draw[position%32];
          end
          if (index < DEPTH) begin
            mem[index] = fill;
          end else begin
            rdata_reg = fill;
          end
        end
      end
`endif
    end else begin : g_macros
      localparam integer COLUMNS = column_count(WIDTH);
      localparam integer PAD_W = column_lsb(COLUMNS);
      localparam integer WIDE_ADDR_W = 32;

      // Widen the address and the word, because each column decodes its own address bits
      // and the padding bits of the top column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WIDE_ADDR_W-1:0] wide_addr = {{(WIDE_ADDR_W - ADDR_W) {1'b0}}, addr};
      wire [PAD_W-1:0] wide_wdata;
      wire [PAD_W-1:0] wide_wmask;
      wire [PAD_W-1:0] wide_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      // Pad the word up to the width of the columns
      assign wide_wdata[WIDTH-1:0] = wdata;
      assign wide_wmask[WIDTH-1:0] = wmask;
      if (PAD_W > WIDTH) begin : g_pad
        assign wide_wdata[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
        assign wide_wmask[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      genvar column;
      genvar bank;
      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        localparam integer TYPE = column_type(column);
        localparam integer LSB = column_lsb(column);
        localparam integer ROWS = macro_depth(TYPE);
        localparam integer BITS = macro_width(TYPE);
        localparam integer ROW_W = $clog2(ROWS);
        localparam integer BANKS = (DEPTH + ROWS - 1) / ROWS;
        localparam integer BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

        localparam integer SLOTS = 1 << BANK_W;

        wire [BITS-1:0] macro_rdata[0:SLOTS-1];
        wire [BANKS-1:0] bank_read;
        wire [ROW_W-1:0] row = wide_addr[ROW_W-1:0];
        wire [BANK_W-1:0] bank_select = wide_addr[ROW_W+:BANK_W];

        // Fill the unused slots of the read mux, so that every select value is defined
        for (bank = BANKS; bank < SLOTS; bank = bank + 1) begin : g_spare
          assign macro_rdata[bank] = {BITS{1'b0}};
        end

        if (OUT_REG == 0) begin : g_direct
          reg [BANK_W-1:0] bank_reg;

          // Track the bank of the last read, so rdata holds across writes
          always @(posedge clk) begin
            if (en && !we) begin
              bank_reg <= bank_select;
            end
          end

          assign wide_rdata[LSB+:BITS] = macro_rdata[bank_reg];

          wire unused_ok = &{1'b0, bank_read};
        end else begin : g_staged
          reg     [BANKS-1:0] bank_read_reg;
          reg     [BANKS-1:0] select_reg;
          reg     [ BITS-1:0] bank_data_reg [0:BANKS-1];
          reg     [ BITS-1:0] column_data;
          integer             slot;

          // Follow the bank of the last read
          always @(posedge clk) begin
            bank_read_reg <= bank_read;
            if (bank_read_reg != {BANKS{1'b0}}) begin
              select_reg <= bank_read_reg;
            end
          end

          // Register each macro output every cycle, with not even an enable in front, because
          // the large macros leave little of the cycle after their clock-to-data time. A macro
          // output only changes in a read, so the selected bank still holds the last word read.
          for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_hold
            always @(posedge clk) begin
              bank_data_reg[bank] <= macro_rdata[bank];
            end
          end

          // Pick the bank of the last read with a one-hot AND-OR
          always @(*) begin
            column_data = {BITS{1'b0}};
            for (slot = 0; slot < BANKS; slot = slot + 1) begin
              column_data = column_data | (bank_data_reg[slot] & {BITS{select_reg[slot]}});
            end
          end

          assign wide_rdata[LSB+:BITS] = column_data;
        end

        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
          wire hit = (BANKS == 1) || (bank_select == bank);
          wire macro_men = en && hit;
          wire macro_wen = en && we && hit;
          wire macro_ren = en && !we && hit;
          wire [BITS-1:0] macro_din = wide_wdata[LSB+:BITS];

          assign bank_read[bank] = macro_ren;

          if (TYPE == 17) begin : g_m8192x32
            RM_IHPSG13_1P_8192x32_c4 u_macro (
                .A_CLK (clk),
                .A_MEN (macro_men),
                .A_WEN (macro_wen),
                .A_REN (macro_ren),
                .A_ADDR(row),
                .A_DIN (macro_din),
                .A_DLY (1'b1),
                .A_DOUT(macro_rdata[bank])
            );
          end else begin : g_masked
            wire [ BITS-1:0] macro_bm = wide_wmask[LSB+:BITS];
            wire [ROW_W-1:0] bist_addr = {ROW_W{1'b0}};
            wire [ BITS-1:0] bist_data = {BITS{1'b0}};

            `define MTM_RAM_SP_MACRO(NAME) \
            NAME u_macro ( \
                .A_CLK(clk), \
                .A_MEN(macro_men), \
                .A_WEN(macro_wen), \
                .A_REN(macro_ren), \
                .A_ADDR(row), \
                .A_DIN(macro_din), \
                .A_BM(macro_bm), \
                .A_DLY(1'b1), \
                .A_DOUT(macro_rdata[bank]), \
                .A_BIST_CLK(1'b0), \
                .A_BIST_EN(1'b0), \
                .A_BIST_MEN(1'b0), \
                .A_BIST_WEN(1'b0), \
                .A_BIST_REN(1'b0), \
                .A_BIST_ADDR(bist_addr), \
                .A_BIST_DIN(bist_data), \
                .A_BIST_BM(bist_data) \
            )

            case (TYPE)
              0: begin : g_m64x64
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist);
              end
              1: begin : g_m256x8
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist);
              end
              2: begin : g_m256x16
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist);
              end
              3: begin : g_m256x32
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist);
              end
              4: begin : g_m256x48
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist);
              end
              5: begin : g_m256x64
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist);
              end
              6: begin : g_m512x8
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist);
              end
              7: begin : g_m512x16
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist);
              end
              8: begin : g_m512x32
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist);
              end
              9: begin : g_m512x64
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist);
              end
              10: begin : g_m1024x8
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist);
              end
              11: begin : g_m1024x16
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist);
              end
              12: begin : g_m1024x32
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist);
              end
              13: begin : g_m1024x64
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist);
              end
              14: begin : g_m2048x64
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist);
              end
              15: begin : g_m4096x8
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist);
              end
              default:
              begin : g_m4096x16
                `MTM_RAM_SP_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist);
              end
            endcase

            `undef MTM_RAM_SP_MACRO
          end
        end
      end

      assign rdata = wide_rdata[WIDTH-1:0];
    end
  endgenerate

endmodule
