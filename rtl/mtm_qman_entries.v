// Malaga-TM queue entry RAM and free list

`include "mtm_defs.vh"

module mtm_qman_entries #(
    parameter REC_W = `MTM_REC_W,
    parameter ENT_W = `MTM_ENT_W
) (
    input  wire             clk,
    input  wire             rst_n,
    output wire             init_done,
    output wire             fatal,
    output wire [  ENT_W:0] free_count,
    output wire             free_valid,
    input  wire             free_take,
    output wire [ENT_W-1:0] free_index,

    input  wire             return_push,
    input  wire [ENT_W-1:0] return_entry,
    output wire [      2:0] return_fill,
    output wire             return_take,

    input  wire                       stage_access,
    input  wire                       stage_en,
    input  wire                       stage_we,
    input  wire [          ENT_W-1:0] stage_addr,
    input  wire [`MTM_ENT_DATA_W-1:0] stage_wfields,
    input  wire [                6:0] stage_wcheck,
    output wire [          ENT_W-1:0] read_next,
    output wire [     `MTM_LEN_W-1:0] read_length,
    output wire [          REC_W-1:0] read_record,
    output wire                       read_double,

    input  wire             sc_req_valid,
    output wire             sc_req_ready,
    input  wire [ENT_W-1:0] sc_req_index,
    output wire             sc_rsp_valid,
    output wire             sc_rsp_single,
    output wire             sc_rsp_double,

    input  wire inject_arm,
    input  wire inject_double,
    output wire inject_done
);

  localparam NUM_ENTRIES = 1 << ENT_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam FIFO_DEPTH = 4;
  localparam ENT_DATA_W = `MTM_ENT_DATA_W;
  localparam ENT_CHECK_W = 7;
  localparam ENT_WORD_W = ENT_DATA_W + ENT_CHECK_W;

  // Free list port
  wire                  return_valid;
  wire                  return_ready;
  wire [     ENT_W-1:0] return_head;
  wire                  list_req_valid;
  wire                  list_req_ready;
  wire                  list_req_write;
  wire [     ENT_W-1:0] list_req_addr;
  wire [     ENT_W-1:0] list_req_link;
  wire [     ENT_W-1:0] list_rsp_link;
  wire                  list_rsp_error;

  // Encode free-list links
  reg  [ENT_DATA_W-1:0] list_fields;
  always @(*) begin
    list_fields = {ENT_DATA_W{1'b0}};
    list_fields[`MTM_ENT_NEXT_LSB+:ENT_W] = list_req_link;
  end

  wire [ENT_CHECK_W-1:0] list_check;
  mtm_secded_enc #(
      .DATA_W(ENT_DATA_W)
  ) u_list_enc (
      .data (list_fields),
      .check(list_check)
  );

  // Give the RAM to stage 2 of the pipeline, to the free list otherwise, and to the
  // scrub when neither wants it
  assign list_req_ready = !stage_access;
  wire list_grant = list_req_valid && list_req_ready;
  wire scrub_slot = init_done && !stage_access && !list_req_valid;
  wire scrub_read;
  wire scrub_write;
  wire [ENT_W-1:0] scrub_addr;
  wire [ENT_WORD_W-1:0] scrub_word;
  wire datapath_write = stage_access ? (stage_en && stage_we) : (list_grant && list_req_write);

  // Spoil the next datapath write when the host has armed an injection. The flip sits
  // after the encoder, so the word keeps the check bits of the true data. The arm
  // stays up until the controller sees inject_done, so remember the use.
  reg inject_used_reg;
  reg inject_done_reg;
  wire inject_now = inject_arm && !inject_used_reg && datapath_write;
  wire [ENT_WORD_W-1:0] inject_flip = {{(ENT_WORD_W - 2) {1'b0}}, inject_double, inject_now};

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_used_reg <= 1'b0;
      inject_done_reg <= 1'b0;
    end else begin
      inject_used_reg <= inject_arm && (inject_used_reg || inject_now);
      inject_done_reg <= inject_now;
    end
  end

  assign inject_done = inject_done_reg;

  wire ram_en = stage_access ? stage_en : (list_grant || scrub_read || scrub_write);
  wire ram_we = stage_access ? stage_we : list_grant ? list_req_write : scrub_write;
  wire [ENT_W-1:0] ram_addr = stage_access ? stage_addr : list_grant ? list_req_addr :
      scrub_addr;
  wire [ENT_WORD_W-1:0] datapath_wdata = stage_access ? {stage_wcheck, stage_wfields} :
      {list_check, list_fields};
  wire [ENT_WORD_W-1:0] ram_wdata = scrub_write ? scrub_word :
      datapath_wdata ^ (inject_now ? inject_flip : {ENT_WORD_W{1'b0}});
  wire [ENT_WORD_W-1:0] ram_rdata;

  // Register each macro output in the wrapper, because the large macros give their data
  // late in the cycle. A read then shows on rdata two cycles after it was issued.
  mtm_ram_sp #(
      .DEPTH         (NUM_ENTRIES),
      .WIDTH         (ENT_WORD_W),
      .PARTIAL_WRITES(0),
      .OUT_REG       (1)
  ) u_entry_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .wmask({ENT_WORD_W{1'b1}}),
      .rdata(ram_rdata)
  );

  // Decode the pipeline read in stage 4
  wire [ENT_DATA_W-1:0] read_fields;
  wire                  read_single;
  mtm_secded_dec #(
      .DATA_W(ENT_DATA_W)
  ) u_read_dec (
      .data        (ram_rdata[ENT_DATA_W-1:0]),
      .check       (ram_rdata[ENT_WORD_W-1:ENT_DATA_W]),
      .data_out    (read_fields),
      .single_error(read_single),
      .double_error(read_double)
  );

  assign read_next   = read_fields[`MTM_ENT_NEXT_LSB+:ENT_W];
  assign read_length = read_fields[`MTM_ENT_NLEN_LSB+:LEN_W];
  assign read_record = read_fields[`MTM_ENT_NREC_LSB+:REC_W];

  // Capture free-list link reads
  reg list_read1_reg;
  reg list_read2_reg;
  reg list_raw_valid_reg;
  reg [ENT_WORD_W-1:0] list_raw_reg;
  reg scrub_read1_reg;
  reg scrub_read2_reg;
  reg scrub_raw_valid_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      list_read1_reg      <= 1'b0;
      list_read2_reg      <= 1'b0;
      list_raw_valid_reg  <= 1'b0;
      scrub_read1_reg     <= 1'b0;
      scrub_read2_reg     <= 1'b0;
      scrub_raw_valid_reg <= 1'b0;
    end else begin
      list_read1_reg      <= list_grant && !list_req_write;
      list_read2_reg      <= list_read1_reg;
      list_raw_valid_reg  <= list_read2_reg;
      scrub_read1_reg     <= scrub_read;
      scrub_read2_reg     <= scrub_read1_reg;
      scrub_raw_valid_reg <= scrub_read2_reg;
    end
    if (list_read2_reg || scrub_read2_reg) begin
      list_raw_reg <= ram_rdata;
    end
  end

  wire [ENT_DATA_W-1:0] list_read_fields;
  wire                  list_single;
  mtm_secded_dec #(
      .DATA_W(ENT_DATA_W)
  ) u_list_dec (
      .data        (list_raw_reg[ENT_DATA_W-1:0]),
      .check       (list_raw_reg[ENT_WORD_W-1:ENT_DATA_W]),
      .data_out    (list_read_fields),
      .single_error(list_single),
      .double_error(list_rsp_error)
  );
  assign list_rsp_link = list_read_fields[`MTM_ENT_NEXT_LSB+:ENT_W];

  // Scrub reads share the free list's raw register and decoder
  mtm_scrub_port #(
      .ADDR_W (ENT_W),
      .DATA_W (ENT_DATA_W),
      .CHECK_W(ENT_CHECK_W)
  ) u_scrub (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (sc_req_valid),
      .req_ready  (sc_req_ready),
      .req_index  (sc_req_index),
      .rsp_valid  (sc_rsp_valid),
      .rsp_single (sc_rsp_single),
      .rsp_double (sc_rsp_double),
      .slot_free  (scrub_slot),
      .grant_read (scrub_read),
      .grant_write(scrub_write),
      .addr       (scrub_addr),
      .wdata      (scrub_word),
      .write_seen (datapath_write),
      .write_addr (ram_addr),
      .read_return(scrub_raw_valid_reg),
      .read_data  (list_read_fields),
      .read_single(list_single),
      .read_double(list_rsp_error),
      .read_modify(1'b0)
  );

  // Datapath reads correct a single-bit error on the fly, and the entry word keeps the
  // full-size field positions, so some decoded bits have no reader at small sizes
  wire unused_decode = &{1'b0, read_single, read_fields};

  mtm_freelist #(
      .IDX_W       (ENT_W),
      .PREFETCH    (8),
      .RETURN_DEPTH(4)
  ) u_freelist (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .fatal        (fatal),
      .free_count   (free_count),
      .m_valid      (free_valid),
      .m_ready      (free_take),
      .m_index      (free_index),
      .s_valid      (return_valid),
      .s_ready      (return_ready),
      .s_head       (return_head),
      .s_tail       (return_head),
      .s_count      ({{ENT_W{1'b0}}, 1'b1}),
      .mem_req_valid(list_req_valid),
      .mem_req_ready(list_req_ready),
      .mem_req_write(list_req_write),
      .mem_req_addr (list_req_addr),
      .mem_req_link (list_req_link),
      .mem_rsp_valid(list_raw_valid_reg),
      .mem_rsp_link (list_rsp_link),
      .mem_rsp_error(list_rsp_error)
  );

  // Queue popped and removed entries for the free list. Issue leaves room for every
  // command in flight, so the FIFO is never full when an entry arrives.
  wire unused_return_ready;
  mtm_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_return_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(return_push),
      .s_ready(unused_return_ready),
      .s_data (return_entry),
      .m_valid(return_valid),
      .m_ready(return_ready),
      .m_data (return_head),
      .count  (return_fill)
  );

  assign return_take = return_valid && return_ready;

endmodule
