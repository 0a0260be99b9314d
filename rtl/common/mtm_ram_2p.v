// Two-port RAM wrapper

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

  localparam integer MACRO_TYPES = 10;

  // Macro table: depth, width, area in square microns
  function integer macro_depth(input integer macro_type);
    begin
      case (macro_type)
        0, 1: macro_depth = 64;
        2, 3, 4: macro_depth = 256;
        5, 6, 7: macro_depth = 512;
        default: macro_depth = 1024;
      endcase
    end
  endfunction

  function integer macro_width(input integer macro_type);
    begin
      case (macro_type)
        0: macro_width = 22;
        2, 5: macro_width = 8;
        3, 6, 8: macro_width = 16;
        default: macro_width = 32;
      endcase
    end
  endfunction

  function integer macro_area(input integer macro_type);
    begin
      case (macro_type)
        0: macro_area = 39384;
        1: macro_area = 52621;
        2: macro_area = 38148;
        3: macro_area = 57521;
        4: macro_area = 96267;
        5: macro_area = 57397;
        6: macro_area = 88482;
        7: macro_area = 150650;
        8: macro_area = 155154;
        default: macro_area = 264167;
      endcase
    end
  endfunction

  // Every two-port macro of the table can take any write
  function integer macro_usable(input integer macro_type);
    begin
      macro_usable = (macro_type < MACRO_TYPES) ? 1 : 0;
    end
  endfunction

  `include "mtm_ram_plan.vh"

  generate
    if (USE_MACROS == 0) begin : g_flops
      reg [WIDTH-1:0] mem         [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

`ifdef SYNTHESIS
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end
`else
      // Return X for a read of the address being written, so that misuse shows
      always @(posedge clk) begin
        if (rd_en) begin
          if (wr_en && wr_addr == rd_addr) begin
            rd_data_reg <= {WIDTH{1'bx}};
          end else begin
            rd_data_reg <= mem[rd_addr];
          end
        end
      end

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
            rd_data_reg = fill;
          end
        end
      end
`endif

      if (OUT_REG == 0) begin : g_direct
        assign rd_data = rd_data_reg;
      end else begin : g_staged
        reg             read_reg;
        reg [WIDTH-1:0] out_reg;

        // Stage the word once more, so that the latency matches the macro build
        always @(posedge clk) begin
          read_reg <= rd_en;
          if (read_reg) begin
            out_reg <= rd_data_reg;
          end
        end

        assign rd_data = out_reg;
      end
    end else begin : g_macros
      localparam integer COLUMNS = column_count(WIDTH);
      localparam integer PAD_W = column_lsb(COLUMNS);
      localparam integer WIDE_ADDR_W = 32;

      // Widen the address and the word, because each column decodes its own address bits
      // and the padding bits of the top column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WIDE_ADDR_W-1:0] wide_wr_addr = {{(WIDE_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      wire [WIDE_ADDR_W-1:0] wide_rd_addr = {{(WIDE_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      wire [PAD_W-1:0] wide_wr_data;
      wire [PAD_W-1:0] wide_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */

      // Pad the word up to the width of the columns
      assign wide_wr_data[WIDTH-1:0] = wr_data;
      if (PAD_W > WIDTH) begin : g_pad
        assign wide_wr_data[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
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

        wire [BITS-1:0] macro_rd_data[0:SLOTS-1];
        wire [BANKS-1:0] bank_read;
        wire [ROW_W-1:0] wr_row = wide_wr_addr[ROW_W-1:0];
        wire [ROW_W-1:0] rd_row = wide_rd_addr[ROW_W-1:0];
        wire [BANK_W-1:0] wr_bank = wide_wr_addr[ROW_W+:BANK_W];
        wire [BANK_W-1:0] rd_bank = wide_rd_addr[ROW_W+:BANK_W];
        wire [BITS-1:0] macro_din = wide_wr_data[LSB+:BITS];

        // Fill the unused slots of the read mux, so that every select value is defined
        for (bank = BANKS; bank < SLOTS; bank = bank + 1) begin : g_spare
          assign macro_rd_data[bank] = {BITS{1'b0}};
        end

        if (OUT_REG == 0) begin : g_direct
          reg [BANK_W-1:0] rd_bank_reg;

          // Track the bank of the last read, so rd_data holds between reads
          always @(posedge clk) begin
            if (rd_en) begin
              rd_bank_reg <= rd_bank;
            end
          end

          assign wide_rd_data[LSB+:BITS] = macro_rd_data[rd_bank_reg];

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
              bank_data_reg[bank] <= macro_rd_data[bank];
            end
          end

          // Pick the bank of the last read with a one-hot AND-OR
          always @(*) begin
            column_data = {BITS{1'b0}};
            for (slot = 0; slot < BANKS; slot = slot + 1) begin
              column_data = column_data | (bank_data_reg[slot] & {BITS{select_reg[slot]}});
            end
          end

          assign wide_rd_data[LSB+:BITS] = column_data;
        end

        // Leave the read data of the write port open, because that port only writes
        /* verilator lint_off PINCONNECTEMPTY */
        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
          wire wr_hit = wr_en && ((BANKS == 1) || (wr_bank == bank));
          wire rd_hit = rd_en && ((BANKS == 1) || (rd_bank == bank));

          assign bank_read[bank] = rd_hit;

          if (TYPE < 2) begin : g_plain
            `define MTM_RAM_2P_PLAIN(NAME) \
            NAME u_macro ( \
                .A_CLK(clk), \
                .A_MEN(wr_hit), \
                .A_WEN(wr_hit), \
                .A_REN(1'b0), \
                .A_ADDR(wr_row), \
                .A_DIN(macro_din), \
                .A_DLY(1'b1), \
                .A_DOUT(), \
                .B_CLK(clk), \
                .B_MEN(rd_hit), \
                .B_WEN(1'b0), \
                .B_REN(rd_hit), \
                .B_ADDR(rd_row), \
                .B_DIN(unused_data), \
                .B_DLY(1'b1), \
                .B_DOUT(macro_rd_data[bank]) \
            )

            wire [BITS-1:0] unused_data = {BITS{1'b0}};

            if (TYPE == 0) begin : g_m64x22
              `MTM_RAM_2P_PLAIN(RM_IHPSG13_2P_64x22_c2);
            end else begin : g_m64x32
              `MTM_RAM_2P_PLAIN(RM_IHPSG13_2P_64x32_c2);
            end

            `undef MTM_RAM_2P_PLAIN
          end else begin : g_masked
            `define MTM_RAM_2P_MACRO(NAME) \
            NAME u_macro ( \
                .A_CLK(clk), \
                .A_MEN(wr_hit), \
                .A_WEN(wr_hit), \
                .A_REN(1'b0), \
                .A_ADDR(wr_row), \
                .A_DIN(macro_din), \
                .A_BM(all_ones), \
                .A_DLY(1'b1), \
                .A_DOUT(), \
                .A_BIST_CLK(1'b0), \
                .A_BIST_EN(1'b0), \
                .A_BIST_MEN(1'b0), \
                .A_BIST_WEN(1'b0), \
                .A_BIST_REN(1'b0), \
                .A_BIST_ADDR(bist_addr), \
                .A_BIST_DIN(all_zeros), \
                .A_BIST_BM(all_zeros), \
                .B_CLK(clk), \
                .B_MEN(rd_hit), \
                .B_WEN(1'b0), \
                .B_REN(rd_hit), \
                .B_ADDR(rd_row), \
                .B_DIN(all_zeros), \
                .B_BM(all_zeros), \
                .B_DLY(1'b1), \
                .B_DOUT(macro_rd_data[bank]), \
                .B_BIST_CLK(1'b0), \
                .B_BIST_EN(1'b0), \
                .B_BIST_MEN(1'b0), \
                .B_BIST_WEN(1'b0), \
                .B_BIST_REN(1'b0), \
                .B_BIST_ADDR(bist_addr), \
                .B_BIST_DIN(all_zeros), \
                .B_BIST_BM(all_zeros) \
            )

            wire [ROW_W-1:0] bist_addr = {ROW_W{1'b0}};
            wire [ BITS-1:0] all_zeros = {BITS{1'b0}};
            wire [ BITS-1:0] all_ones = {BITS{1'b1}};

            case (TYPE)
              2: begin : g_m256x8
                `MTM_RAM_2P_MACRO(RM_IHPSG13_2P_256x8_c2_bm_bist);
              end
              3: begin : g_m256x16
                `MTM_RAM_2P_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist);
              end
              4: begin : g_m256x32
                `MTM_RAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist);
              end
              5: begin : g_m512x8
                `MTM_RAM_2P_MACRO(RM_IHPSG13_2P_512x8_c2_bm_bist);
              end
              6: begin : g_m512x16
                `MTM_RAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist);
              end
              7: begin : g_m512x32
                `MTM_RAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist);
              end
              8: begin : g_m1024x16
                `MTM_RAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist);
              end
              default:
              begin : g_m1024x32
                `MTM_RAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist);
              end
            endcase

            `undef MTM_RAM_2P_MACRO
          end
        end
        /* verilator lint_on PINCONNECTEMPTY */
      end

      assign rd_data = wide_rd_data[WIDTH-1:0];
    end
  endgenerate

endmodule
