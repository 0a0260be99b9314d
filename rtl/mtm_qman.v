// Malaga-TM queue manager

`include "mtm_defs.vh"

module mtm_qman #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W,
    parameter REC_W   = `MTM_REC_W,
    parameter ENT_W   = `MTM_ENT_W
) (
    input  wire clk,
    input  wire rst_n,
    input  wire dp_rst,
    output wire init_done,
    output wire fatal,

    input  wire                  eq_valid,
    output wire                  eq_ready,
    input  wire [   QUEUE_W-1:0] eq_queue,
    input  wire [     REC_W-1:0] eq_record,
    input  wire [`MTM_LEN_W-1:0] eq_length,

    input  wire               pop_valid,
    output wire               pop_ready,
    input  wire [QUEUE_W-1:0] pop_queue,

    output wire                  pc_valid,
    input  wire                  pc_ready,
    output wire [   QUEUE_W-1:0] pc_queue,
    output wire [     REC_W-1:0] pc_record,
    output wire [`MTM_LEN_W-1:0] pc_length,

    output wire                  qe_valid,
    input  wire                  qe_ready,
    output wire [   QUEUE_W-1:0] qe_queue,
    output wire [`MTM_QEV_W-1:0] qe_kind,
    output wire [`MTM_LEN_W-1:0] qe_length,
    output wire                  qe_length_valid,

    output wire               fq_block_valid,
    input  wire               fq_block_ready,
    output wire [QUEUE_W-1:0] fq_block_queue,
    input  wire               fq_ack_valid,
    input  wire [QUEUE_W-1:0] fq_ack_queue,
    output wire               fq_resume_valid,
    input  wire               fq_resume_ready,
    output wire [QUEUE_W-1:0] fq_resume_queue,

    output wire               qd_valid,
    input  wire               qd_ready,
    output wire [  REC_W-1:0] qd_record,
    output wire [QUEUE_W-1:0] qd_queue,

    output wire               qf_valid,
    output wire [QUEUE_W-1:0] qf_queue,
    output wire               qf_flush,
    output wire               qf_quarantine,
    output wire               entry_free,

    input  wire                    host_req_valid,
    output wire                    host_req_ready,
    input  wire [`MTM_TABLE_W-1:0] host_req_table,
    input  wire [   `MTM_OP_W-1:0] host_req_op,
    input  wire [`MTM_FIELD_W-1:0] host_req_field,
    input  wire [            15:0] host_req_index,
    input  wire [            63:0] host_req_data,
    output wire                    host_rsp_valid,
    output wire [   `MTM_RC_W-1:0] host_rsp_code,
    output wire [            63:0] host_rsp_data,

    output wire                   count_valid,
    output wire                   drop_valid,
    output wire [`MTM_DROP_W-1:0] drop_reason
);

  localparam NUM_QUEUES = 1 << QUEUE_W;
  localparam NUM_ENTRIES = 1 << ENT_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam PACKETS_W = ENT_W + 1;
  localparam BYTES_W = ENT_W + LEN_W;
  localparam FIFO_DEPTH = 4;

  // Entry word
  localparam ENT_DATA_W = `MTM_ENT_DATA_W;
  localparam ENT_CHECK_W = 7;
  localparam ENT_WORD_W = ENT_DATA_W + ENT_CHECK_W;

  // Queue state word
  localparam QS_FIRST_ENTRY = 0;
  localparam QS_FIRST_REC = QS_FIRST_ENTRY + ENT_W;
  localparam QS_FIRST_LEN = QS_FIRST_REC + REC_W;
  localparam QS_SECOND_ENTRY = QS_FIRST_LEN + LEN_W;
  localparam QS_SECOND_REC = QS_SECOND_ENTRY + ENT_W;
  localparam QS_SECOND_LEN = QS_SECOND_REC + REC_W;
  localparam QS_TAIL = QS_SECOND_LEN + LEN_W;
  localparam QS_PACKETS = QS_TAIL + ENT_W;
  localparam QS_BYTES = QS_PACKETS + PACKETS_W;
  localparam QS_FLUSH = QS_BYTES + BYTES_W;
  localparam QS_QUARANTINE = QS_FLUSH + 1;
  localparam QS_W = QS_QUARANTINE + 1;

  // Pipeline commands
  localparam [2:0] CMD_ENQ = 3'd0;
  localparam [2:0] CMD_POP = 3'd1;
  localparam [2:0] CMD_REMOVE = 3'd2;
  localparam [2:0] CMD_READ = 3'd3;
  localparam [2:0] CMD_FLUSH = 3'd4;
  localparam [2:0] CMD_RESUME = 3'd5;

  // Issue requesters
  localparam REQ_ENQ = 0;
  localparam REQ_POP = 1;
  localparam REQ_HOST = 2;
  localparam REQ_REMOVE = 3;

  // Host sequencer
  localparam [2:0] HOST_IDLE = 3'd0;
  localparam [2:0] HOST_DRAIN = 3'd1;
  localparam [2:0] HOST_BLOCK = 3'd2;
  localparam [2:0] HOST_ACK = 3'd3;
  localparam [2:0] HOST_ISSUE = 3'd4;
  localparam [2:0] HOST_WAIT = 3'd5;

  localparam [PACKETS_W-1:0] PACKETS_ONE = 1;
  localparam [PACKETS_W-1:0] PACKETS_TWO = 2;

  function [ENT_DATA_W-1:0] entry_data;
    input [ENT_W-1:0] next;
    input [LEN_W-1:0] next_length;
    input [REC_W-1:0] next_record;
    begin
      entry_data = {ENT_DATA_W{1'b0}};
      entry_data[`MTM_ENT_NEXT_LSB+:ENT_W] = next;
      entry_data[`MTM_ENT_NLEN_LSB+:LEN_W] = next_length;
      entry_data[`MTM_ENT_NREC_LSB+:REC_W] = next_record;
    end
  endfunction

  // Hold the datapath in reset one cycle past dp_rst. The simulator judges a checker attempt
  // by the reset value at its last clock, so the shared blocks' hold checks would otherwise
  // fail on a transfer that the reset cut short.
  reg  dp_rst_hold_reg;
  wire datapath_rst_n = rst_n & ~dp_rst & ~dp_rst_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_rst_hold_reg <= 1'b0;
    end else begin
      dp_rst_hold_reg <= dp_rst;
    end
  end

  // Initialization
  reg                     init_active_reg;
  reg  [     QUEUE_W-1:0] init_index_reg;
  reg                     qs_init_done_reg;
  wire                    list_init_done;
  wire                    ready = qs_init_done_reg && list_init_done;

  // Issue slots every other cycle
  reg                     phase_reg;
  reg                     hold_reg;

  // Pipeline valid bits and commands
  reg                     v1_reg;
  reg                     v2_reg;
  reg                     v3_reg;
  reg                     v4_reg;
  reg  [             2:0] cmd1_reg;
  reg  [             2:0] cmd2_reg;
  reg  [     QUEUE_W-1:0] q1_reg;
  reg  [     QUEUE_W-1:0] q2_reg;
  reg  [     QUEUE_W-1:0] q3_reg;
  reg  [     QUEUE_W-1:0] q4_reg;
  reg  [       REC_W-1:0] rec1_reg;
  reg  [       REC_W-1:0] rec2_reg;
  reg  [       LEN_W-1:0] len1_reg;
  reg  [       LEN_W-1:0] len2_reg;
  reg  [       ENT_W-1:0] new1_reg;
  reg  [       ENT_W-1:0] new2_reg;
  reg  [`MTM_FIELD_W-1:0] field1_reg;
  reg  [`MTM_FIELD_W-1:0] field2_reg;
  reg  [        QS_W-1:0] qs_raw_reg;
  wire [        QS_W-1:0] qs_rdata;
  wire [  ENT_WORD_W-1:0] entry_rdata;

  // State after stage 2, and final state
  reg  [        QS_W-1:0] st3_reg;
  reg  [        QS_W-1:0] st4_reg;
  reg                     write3_reg;
  reg                     write4_reg;
  reg                     read3_reg;
  reg                     bytes_add3_reg;
  reg                     bytes_sub3_reg;
  reg  [       LEN_W-1:0] bytes_len3_reg;
  reg                     read4_reg;
  reg  [  ENT_WORD_W-1:0] entry_raw_reg;
  reg                     st5_valid_reg;
  reg                     write5_reg;
  reg  [     QUEUE_W-1:0] q5_reg;
  reg  [        QS_W-1:0] st5_reg;

  // Results carried from stage 2 to stage 4
  localparam OUT_W = 1 + 1 + REC_W + LEN_W + 1 + `MTM_QEV_W + LEN_W + 1 + 1 + 1 + ENT_W + 1 + 1 +
      `MTM_DROP_W + 1 + 1 + 1 + 1 + 1 + `MTM_RC_W + 64;
  reg  [               OUT_W-1:0] out3_reg;
  reg  [               OUT_W-1:0] out4_reg;

  // Host sequencer
  reg  [                     2:0] host_state_reg;
  reg  [                     2:0] host_cmd_reg;
  reg  [             QUEUE_W-1:0] host_queue_reg;
  reg  [        `MTM_FIELD_W-1:0] host_field_reg;
  reg                             block_valid_reg;
  reg                             resume_wait_reg;
  reg                             resume_valid_reg;
  reg                             rsp_valid_reg;
  reg  [           `MTM_RC_W-1:0] rsp_code_reg;
  reg  [                    63:0] rsp_data_reg;

  // Background removal of a flushed queue
  reg                             removing_reg;
  reg  [             QUEUE_W-1:0] remove_queue_reg;

  // Output FIFOs
  wire [$clog2(FIFO_DEPTH+1)-1:0] pc_fill;
  wire [$clog2(FIFO_DEPTH+1)-1:0] qe_fill;
  wire [$clog2(FIFO_DEPTH+1)-1:0] qd_fill;
  wire [$clog2(FIFO_DEPTH+1)-1:0] return_fill;
  localparam [$clog2(FIFO_DEPTH+1)-1:0] FILL_LIMIT = FIFO_DEPTH - 3;
  wire             pc_room = pc_fill <= FILL_LIMIT;
  wire             qe_room = qe_fill <= FILL_LIMIT;
  wire             qd_room = qd_fill <= FILL_LIMIT;
  wire             return_room = return_fill <= FILL_LIMIT;

  // Entry free list
  wire             free_valid;
  wire [ENT_W-1:0] free_index;
  wire             return_valid;
  wire             return_ready;
  wire [ENT_W-1:0] return_entry;
  wire             list_req_valid;
  wire             list_req_ready;
  wire             list_req_write;
  wire [ENT_W-1:0] list_req_addr;
  wire [ENT_W-1:0] list_req_link;
  wire [ENT_W-1:0] list_rsp_link;
  wire             list_rsp_error;
  wire [  ENT_W:0] free_count;

  // Arbitrate the issue slot
  wire             issue_slot = ready && !phase_reg && !hold_reg;
  wire [      3:0] issue_request;
  wire [      3:0] issue_grant;
  assign issue_request[REQ_ENQ] = eq_valid && free_valid && qe_room && qd_room && return_room;
  assign issue_request[REQ_POP] = pop_valid && pc_room && qe_room && return_room;
  assign issue_request[REQ_HOST] = host_state_reg == HOST_ISSUE;
  assign issue_request[REQ_REMOVE] = removing_reg && qd_room && return_room;
  wire issue = issue_slot && (|(issue_request & issue_grant));
  wire issue_enq = issue && issue_grant[REQ_ENQ];
  wire issue_pop = issue && issue_grant[REQ_POP];
  wire issue_host = issue && issue_grant[REQ_HOST];
  wire issue_remove = issue && issue_grant[REQ_REMOVE];

  mtm_rr_arb #(
      .N(4)
  ) u_issue_arb (
      .clk    (clk),
      .rst_n  (datapath_rst_n),
      .req    (issue_request),
      .grant  (issue_grant),
      .advance(issue)
  );

  reg [2:0] issue_cmd;
  reg [QUEUE_W-1:0] issue_queue;
  always @(*) begin
    issue_cmd   = CMD_ENQ;
    issue_queue = eq_queue;
    if (issue_pop) begin
      issue_cmd   = CMD_POP;
      issue_queue = pop_queue;
    end else if (issue_host) begin
      issue_cmd   = host_cmd_reg;
      issue_queue = host_queue_reg;
    end else if (issue_remove) begin
      issue_cmd   = CMD_REMOVE;
      issue_queue = remove_queue_reg;
    end
  end

  // Finish a pop with the entry it read in stage 4
  wire [ENT_DATA_W-1:0] entry_fields;
  wire                  entry_single;
  wire                  entry_double;
  mtm_secded_dec #(
      .DATA_W(ENT_DATA_W)
  ) u_entry_dec (
      .data        (entry_raw_reg[ENT_DATA_W-1:0]),
      .check       (entry_raw_reg[ENT_WORD_W-1:ENT_DATA_W]),
      .data_out    (entry_fields),
      .single_error(entry_single),
      .double_error(entry_double)
  );

  wire [ENT_W-1:0] read_next = entry_fields[`MTM_ENT_NEXT_LSB+:ENT_W];
  wire [LEN_W-1:0] read_length = entry_fields[`MTM_ENT_NLEN_LSB+:LEN_W];
  wire [REC_W-1:0] read_record = entry_fields[`MTM_ENT_NREC_LSB+:REC_W];
  wire read_lost = read4_reg && entry_double;

  reg [QS_W-1:0] s4_final;
  always @(*) begin
    s4_final = st4_reg;
    if (read4_reg) begin
      s4_final[QS_SECOND_ENTRY+:ENT_W] = read_next;
      s4_final[QS_SECOND_REC+:REC_W]   = read_record;
      s4_final[QS_SECOND_LEN+:LEN_W]   = read_length;
      if (entry_double) begin
        s4_final[QS_QUARANTINE] = 1'b1;
      end
    end
  end

  // Merge the newest state of the queue in stage 2
  wire forward4 = v4_reg && q4_reg == q2_reg;
  wire forward5 = st5_valid_reg && q5_reg == q2_reg;
  wire [QS_W-1:0] merged = forward4 ? s4_final : forward5 ? st5_reg : qs_raw_reg;

  wire [ENT_W-1:0] first_entry = merged[QS_FIRST_ENTRY+:ENT_W];
  wire [REC_W-1:0] first_record = merged[QS_FIRST_REC+:REC_W];
  wire [LEN_W-1:0] first_length = merged[QS_FIRST_LEN+:LEN_W];
  wire [ENT_W-1:0] second_entry = merged[QS_SECOND_ENTRY+:ENT_W];
  wire [ENT_W-1:0] tail_entry = merged[QS_TAIL+:ENT_W];
  wire [PACKETS_W-1:0] packets = merged[QS_PACKETS+:PACKETS_W];
  wire [BYTES_W-1:0] bytes = merged[QS_BYTES+:BYTES_W];
  wire flushing = merged[QS_FLUSH];
  wire quarantined = merged[QS_QUARANTINE];
  wire empty = packets == {PACKETS_W{1'b0}};
  wire single = packets == PACKETS_ONE;
  wire pair = packets == PACKETS_TWO;

  reg [QS_W-1:0] s2_state;
  reg s2_write;
  reg s2_entry_en;
  reg s2_entry_we;
  reg [ENT_W-1:0] s2_entry_addr;
  reg s2_read;

  reg s2_pc;
  reg s2_qe;
  reg [`MTM_QEV_W-1:0] s2_qe_kind;
  reg s2_qe_length_valid;
  reg s2_qd;
  reg s2_return;
  reg [ENT_W-1:0] s2_return_entry;
  reg s2_count;
  reg s2_drop;
  reg [`MTM_DROP_W-1:0] s2_drop_reason;
  reg s2_free;
  reg s2_qf;
  reg s2_rsp;
  reg [`MTM_RC_W-1:0] s2_rsp_code;
  reg [63:0] s2_rsp_data;
  reg s2_remove_done;
  reg s2_bytes_add;
  reg s2_bytes_sub;
  reg s2_resume_wait;

  always @(*) begin
    s2_state = merged;
    s2_write = 1'b0;
    s2_entry_en = 1'b0;
    s2_entry_we = 1'b0;
    s2_entry_addr = tail_entry;
    s2_read = 1'b0;
    s2_pc = 1'b0;
    s2_qe = 1'b0;
    s2_qe_kind = `MTM_QEV_APPEND;
    s2_qe_length_valid = 1'b0;
    s2_qd = 1'b0;
    s2_return = 1'b0;
    s2_return_entry = first_entry;
    s2_count = 1'b0;
    s2_drop = 1'b0;
    s2_drop_reason = `MTM_DROP_FLUSH;
    s2_free = 1'b0;
    s2_qf = 1'b0;
    s2_rsp = 1'b0;
    s2_rsp_code = `MTM_RC_OK;
    s2_rsp_data = 64'd0;
    s2_remove_done = 1'b0;
    s2_bytes_add = 1'b0;
    s2_bytes_sub = 1'b0;
    s2_resume_wait = 1'b0;

    if (v2_reg) begin
      case (cmd2_reg)
        CMD_ENQ: begin
          if (flushing || quarantined) begin
            // Drop the arrival and give its entry back
            s2_qd = 1'b1;
            s2_drop = 1'b1;
            s2_drop_reason = flushing ? `MTM_DROP_FLUSH : `MTM_DROP_ERROR;
            s2_free = 1'b1;
            s2_return = 1'b1;
            s2_return_entry = new2_reg;
          end else begin
            s2_write = 1'b1;
            s2_count = 1'b1;
            if (empty) begin
              s2_state[QS_FIRST_ENTRY+:ENT_W] = new2_reg;
              s2_state[QS_FIRST_REC+:REC_W]   = rec2_reg;
              s2_state[QS_FIRST_LEN+:LEN_W]   = len2_reg;
            end else if (single) begin
              s2_state[QS_SECOND_ENTRY+:ENT_W] = new2_reg;
              s2_state[QS_SECOND_REC+:REC_W]   = rec2_reg;
              s2_state[QS_SECOND_LEN+:LEN_W]   = len2_reg;
            end else begin
              s2_entry_en = 1'b1;
              s2_entry_we = 1'b1;
            end
            s2_state[QS_TAIL+:ENT_W] = new2_reg;
            s2_state[QS_PACKETS+:PACKETS_W] = packets + 1'b1;
            s2_bytes_add = 1'b1;
            s2_qe = empty || single;
            s2_qe_kind = `MTM_QEV_APPEND;
            s2_qe_length_valid = 1'b1;
          end
        end

        CMD_POP, CMD_REMOVE: begin
          if (cmd2_reg == CMD_POP) begin
            s2_qe = 1'b1;
          end
          if (cmd2_reg == CMD_REMOVE && (empty || single)) begin
            s2_remove_done = 1'b1;
          end
          if (empty || (cmd2_reg == CMD_POP && (flushing || quarantined))) begin
            s2_qe_kind = `MTM_QEV_POP_MISS;
          end else begin
            // Take the first entry, promote the second, read the third
            s2_write = 1'b1;
            s2_qe_kind = `MTM_QEV_POP_DONE;
            s2_pc = cmd2_reg == CMD_POP;
            s2_qd = cmd2_reg == CMD_REMOVE;
            s2_drop = cmd2_reg == CMD_REMOVE;
            s2_free = 1'b1;
            s2_return = 1'b1;
            s2_state[QS_FIRST_ENTRY+:ENT_W] = second_entry;
            s2_state[QS_FIRST_REC+:REC_W] = merged[QS_SECOND_REC+:REC_W];
            s2_state[QS_FIRST_LEN+:LEN_W] = merged[QS_SECOND_LEN+:LEN_W];
            s2_state[QS_PACKETS+:PACKETS_W] = packets - 1'b1;
            s2_bytes_sub = 1'b1;
            if (!single && !pair) begin
              s2_entry_en = 1'b1;
              s2_entry_addr = second_entry;
              s2_read = 1'b1;
              s2_qe_length_valid = 1'b1;
            end
          end
        end

        CMD_READ: begin
          s2_rsp = 1'b1;
          if (field2_reg == `MTM_FLD_QS_PACKETS) begin
            s2_rsp_data[PACKETS_W-1:0] = packets;
          end else if (field2_reg == `MTM_FLD_QS_BYTES) begin
            s2_rsp_data[BYTES_W-1:0] = bytes;
          end else begin
            s2_rsp_data[`MTM_QFLAG_FLUSH] = flushing;
            s2_rsp_data[`MTM_QFLAG_QUARANTINE] = quarantined;
          end
        end

        CMD_FLUSH: begin
          s2_write = 1'b1;
          s2_state[QS_FLUSH] = 1'b1;
          s2_qf = 1'b1;
          s2_rsp = 1'b1;
        end

        default: begin
          if (!empty) begin
            s2_rsp = 1'b1;
            s2_rsp_code = `MTM_RC_BUSY;
          end else if (!flushing) begin
            s2_rsp = 1'b1;
          end else begin
            s2_write = 1'b1;
            s2_state[QS_FLUSH] = 1'b0;
            s2_qf = 1'b1;
            s2_resume_wait = 1'b1;
          end
        end
      endcase
    end
  end

  wire [OUT_W-1:0] s2_out = {
    s2_pc,
    s2_qe,
    (cmd2_reg == CMD_ENQ) ? rec2_reg : first_record,
    first_length,
    s2_qe_length_valid,
    s2_qe_kind,
    len2_reg,
    s2_qd,
    (cmd2_reg == CMD_ENQ),
    s2_return,
    s2_return_entry,
    s2_count,
    s2_drop,
    s2_drop_reason,
    s2_free,
    s2_qf,
    s2_state[QS_FLUSH],
    s2_state[QS_QUARANTINE],
    s2_rsp,
    s2_rsp_code,
    s2_rsp_data
  };

  // Unpack the stage 4 results
  wire out_pc;
  wire out_qe;
  wire [REC_W-1:0] out_record;
  wire [LEN_W-1:0] out_length;
  wire out_qe_length_valid;
  wire [`MTM_QEV_W-1:0] out_qe_kind;
  wire [LEN_W-1:0] out_enq_length;
  wire out_qd;
  wire out_is_enq;
  wire out_return;
  wire [ENT_W-1:0] out_return_entry;
  wire out_count;
  wire out_drop;
  wire [`MTM_DROP_W-1:0] out_drop_reason;
  wire out_free;
  wire out_qf;
  wire out_flush;
  wire out_quarantine;
  wire out_rsp;
  wire [`MTM_RC_W-1:0] out_rsp_code;
  wire [63:0] out_rsp_data;
  assign {out_pc, out_qe, out_record, out_length, out_qe_length_valid, out_qe_kind,
          out_enq_length, out_qd, out_is_enq, out_return, out_return_entry, out_count, out_drop,
          out_drop_reason, out_free, out_qf, out_flush, out_quarantine, out_rsp, out_rsp_code,
          out_rsp_data} = out4_reg;

  wire push_pc = v4_reg && out_pc;
  wire push_qe = v4_reg && out_qe;
  wire push_qd = v4_reg && out_qd;
  wire push_return = v4_reg && out_return;
  wire [LEN_W-1:0] qe_push_length = out_is_enq ? out_enq_length : read_length;
  wire qe_push_length_valid = out_qe_length_valid && !read_lost;

  // Apply the byte change in stage 3, which keeps the adder off the merge
  wire [BYTES_W-1:0] bytes3 = st3_reg[QS_BYTES+:BYTES_W];
  wire [BYTES_W-1:0] bytes_change3 = {{(BYTES_W - LEN_W) {1'b0}}, bytes_len3_reg};
  reg  [   QS_W-1:0] st3_bytes;
  always @(*) begin
    st3_bytes = st3_reg;
    if (bytes_add3_reg) begin
      st3_bytes[QS_BYTES+:BYTES_W] = bytes3 + bytes_change3;
    end else if (bytes_sub3_reg) begin
      st3_bytes[QS_BYTES+:BYTES_W] = bytes3 - bytes_change3;
    end
  end

  // Advance the pipeline
  always @(posedge clk) begin
    if (!datapath_rst_n) begin
      v1_reg        <= 1'b0;
      v2_reg        <= 1'b0;
      v3_reg        <= 1'b0;
      v4_reg        <= 1'b0;
      st5_valid_reg <= 1'b0;
      write5_reg    <= 1'b0;
      phase_reg     <= 1'b0;
    end else begin
      phase_reg <= ready ? ~phase_reg : 1'b0;
      v1_reg    <= issue;
      v2_reg    <= v1_reg;
      v3_reg    <= v2_reg;
      v4_reg    <= v3_reg;
      if (v4_reg) begin
        st5_valid_reg <= 1'b1;
      end
      write5_reg <= v4_reg && write4_reg;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      cmd1_reg   <= issue_cmd;
      q1_reg     <= issue_queue;
      rec1_reg   <= eq_record;
      len1_reg   <= eq_length;
      new1_reg   <= free_index;
      field1_reg <= host_field_reg;
    end
    if (v1_reg) begin
      cmd2_reg   <= cmd1_reg;
      q2_reg     <= q1_reg;
      rec2_reg   <= rec1_reg;
      len2_reg   <= len1_reg;
      new2_reg   <= new1_reg;
      field2_reg <= field1_reg;
      qs_raw_reg <= qs_rdata;
    end
    if (v2_reg) begin
      q3_reg         <= q2_reg;
      st3_reg        <= s2_state;
      write3_reg     <= s2_write;
      read3_reg      <= s2_read;
      bytes_add3_reg <= s2_bytes_add;
      bytes_sub3_reg <= s2_bytes_sub;
      bytes_len3_reg <= s2_bytes_add ? len2_reg : first_length;
      out3_reg       <= s2_out;
    end
    if (v3_reg) begin
      q4_reg     <= q3_reg;
      st4_reg    <= st3_bytes;
      write4_reg <= write3_reg;
      read4_reg  <= read3_reg;
      out4_reg   <= out3_reg;
    end
    if (v3_reg && read3_reg) begin
      entry_raw_reg <= entry_rdata;
    end
    if (v4_reg) begin
      q5_reg  <= q4_reg;
      st5_reg <= s4_final;
    end
  end

  // Track removal, the resume hold and host commands
  wire host_table_ok = host_req_table == `MTM_TBL_QUEUE_STATE;
  wire host_index_ok = host_req_index < NUM_QUEUES;
  wire host_read_field_ok = host_req_field == `MTM_FLD_QS_PACKETS ||
                            host_req_field == `MTM_FLD_QS_BYTES ||
                            host_req_field == `MTM_FLD_QS_FLAGS;
  wire host_take = host_req_valid && host_state_reg == HOST_IDLE;
  wire resume_done = resume_valid_reg && fq_resume_ready;
  wire resume_clear = resume_wait_reg && !resume_valid_reg && qe_fill == 0 && !v2_reg &&
                      !v3_reg && !v4_reg;

  always @(posedge clk) begin
    if (!datapath_rst_n) begin
      removing_reg     <= 1'b0;
      remove_queue_reg <= {QUEUE_W{1'b0}};
      hold_reg         <= 1'b0;
      resume_wait_reg  <= 1'b0;
      resume_valid_reg <= 1'b0;
    end else begin
      if (v2_reg && cmd2_reg == CMD_FLUSH) begin
        removing_reg     <= 1'b1;
        remove_queue_reg <= q2_reg;
      end else if (s2_remove_done && q2_reg == remove_queue_reg) begin
        removing_reg <= 1'b0;
      end

      // Run a resume alone, so that no later event overtakes it
      if (issue_host && host_cmd_reg == CMD_RESUME) begin
        hold_reg <= 1'b1;
      end
      if (v2_reg && cmd2_reg == CMD_RESUME && !s2_resume_wait) begin
        hold_reg <= 1'b0;
      end
      if (s2_resume_wait) begin
        resume_wait_reg <= 1'b1;
      end
      if (resume_clear) begin
        resume_valid_reg <= 1'b1;
      end
      if (resume_done) begin
        resume_valid_reg <= 1'b0;
        resume_wait_reg  <= 1'b0;
        hold_reg         <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      host_state_reg  <= HOST_IDLE;
      host_cmd_reg    <= CMD_READ;
      host_queue_reg  <= {QUEUE_W{1'b0}};
      host_field_reg  <= {`MTM_FIELD_W{1'b0}};
      block_valid_reg <= 1'b0;
      rsp_valid_reg   <= 1'b0;
      rsp_code_reg    <= `MTM_RC_OK;
      rsp_data_reg    <= 64'd0;
    end else begin
      rsp_valid_reg <= 1'b0;
      if (dp_rst) begin
        // Answer a command cut off by the datapath reset
        host_state_reg  <= HOST_IDLE;
        block_valid_reg <= 1'b0;
        if (host_state_reg != HOST_IDLE) begin
          rsp_valid_reg <= 1'b1;
          rsp_code_reg  <= `MTM_RC_BUSY;
          rsp_data_reg  <= 64'd0;
        end
      end else begin
        case (host_state_reg)
          HOST_IDLE: begin
            if (host_take) begin
              host_queue_reg <= host_req_index[QUEUE_W-1:0];
              host_field_reg <= host_req_field;
              rsp_data_reg   <= 64'd0;
              if (!ready) begin
                rsp_valid_reg <= 1'b1;
                rsp_code_reg  <= `MTM_RC_BUSY;
              end else if (!host_table_ok) begin
                rsp_valid_reg <= 1'b1;
                rsp_code_reg  <= `MTM_RC_BAD_TABLE;
              end else if (!host_index_ok) begin
                rsp_valid_reg <= 1'b1;
                rsp_code_reg  <= `MTM_RC_BAD_INDEX;
              end else if (host_req_op == `MTM_OP_READ) begin
                if (host_read_field_ok) begin
                  host_cmd_reg   <= CMD_READ;
                  host_state_reg <= HOST_ISSUE;
                end else begin
                  rsp_valid_reg <= 1'b1;
                  rsp_code_reg  <= `MTM_RC_BAD_FIELD;
                end
              end else if (host_req_op == `MTM_OP_WRITE) begin
                rsp_valid_reg <= 1'b1;
                rsp_code_reg  <= `MTM_RC_BAD_FIELD;
              end else if (host_req_op == `MTM_OP_FLUSH) begin
                host_cmd_reg   <= CMD_FLUSH;
                host_state_reg <= HOST_DRAIN;
              end else if (host_req_op == `MTM_OP_RESUME) begin
                host_cmd_reg   <= CMD_RESUME;
                host_state_reg <= HOST_ISSUE;
              end else begin
                rsp_valid_reg <= 1'b1;
                rsp_code_reg  <= `MTM_RC_BAD_OP;
              end
            end
          end

          HOST_DRAIN: begin
            // Wait for the removal of another flushed queue to finish
            if (!removing_reg || remove_queue_reg == host_queue_reg) begin
              block_valid_reg <= 1'b1;
              host_state_reg  <= HOST_BLOCK;
            end
          end

          HOST_BLOCK: begin
            if (fq_block_ready) begin
              block_valid_reg <= 1'b0;
              host_state_reg  <= (fq_ack_valid && fq_ack_queue == host_queue_reg) ? HOST_ISSUE :
                  HOST_ACK;
            end
          end

          HOST_ACK: begin
            if (fq_ack_valid && fq_ack_queue == host_queue_reg) begin
              host_state_reg <= HOST_ISSUE;
            end
          end

          HOST_ISSUE: begin
            if (issue_host) begin
              host_state_reg <= HOST_WAIT;
            end
          end

          default: begin
            if (v4_reg && out_rsp) begin
              rsp_valid_reg  <= 1'b1;
              rsp_code_reg   <= out_rsp_code;
              rsp_data_reg   <= out_rsp_data;
              host_state_reg <= HOST_IDLE;
            end else if (resume_done) begin
              rsp_valid_reg  <= 1'b1;
              rsp_code_reg   <= `MTM_RC_OK;
              rsp_data_reg   <= 64'd0;
              host_state_reg <= HOST_IDLE;
            end
          end
        endcase
      end
    end
  end

  // Send pulses to admit and the counters
  reg count_reg;
  reg drop_reg;
  reg [`MTM_DROP_W-1:0] drop_reason_reg;
  reg free_reg;
  reg qf_valid_reg;
  reg [QUEUE_W-1:0] qf_queue_reg;
  reg qf_flush_reg;
  reg qf_quarantine_reg;

  always @(posedge clk) begin
    if (!datapath_rst_n) begin
      count_reg         <= 1'b0;
      drop_reg          <= 1'b0;
      drop_reason_reg   <= `MTM_DROP_FLUSH;
      free_reg          <= 1'b0;
      qf_valid_reg      <= 1'b0;
      qf_queue_reg      <= {QUEUE_W{1'b0}};
      qf_flush_reg      <= 1'b0;
      qf_quarantine_reg <= 1'b0;
    end else begin
      count_reg         <= v4_reg && out_count;
      drop_reg          <= v4_reg && out_drop;
      drop_reason_reg   <= out_drop_reason;
      free_reg          <= v4_reg && out_free;
      qf_valid_reg      <= v4_reg && (out_qf || read_lost);
      qf_queue_reg      <= q4_reg;
      qf_flush_reg      <= out_flush;
      qf_quarantine_reg <= out_quarantine || read_lost;
    end
  end

  // Serve the queue state RAM
  wire qs_en = init_active_reg || issue || write5_reg;
  wire qs_we = init_active_reg || write5_reg;
  wire [QUEUE_W-1:0] qs_addr = init_active_reg ? init_index_reg : write5_reg ? q5_reg : issue_queue;
  wire [QS_W-1:0] qs_wdata = init_active_reg ? {QS_W{1'b0}} : st5_reg;

  mtm_ram_sp #(
      .DEPTH         (NUM_QUEUES),
      .WIDTH         (QS_W),
      .PARTIAL_WRITES(0)
  ) u_state_ram (
      .clk  (clk),
      .en   (qs_en),
      .we   (qs_we),
      .addr (qs_addr),
      .wdata(qs_wdata),
      .wmask({QS_W{1'b1}}),
      .rdata(qs_rdata)
  );

  // Clear every queue word after a reset
  always @(posedge clk) begin
    if (!datapath_rst_n) begin
      init_active_reg  <= 1'b1;
      init_index_reg   <= {QUEUE_W{1'b0}};
      qs_init_done_reg <= 1'b0;
    end else if (init_active_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (&init_index_reg) begin
        init_active_reg  <= 1'b0;
        qs_init_done_reg <= 1'b1;
      end
    end
  end

  // Give the entry RAM to the pipeline in stage 2 and to the free list otherwise
  wire [ENT_DATA_W-1:0] write_fields = s2_entry_we ? entry_data(
      new2_reg, len2_reg, rec2_reg
  ) : entry_data(
      list_req_link, {LEN_W{1'b0}}, {REC_W{1'b0}}
  );
  wire [ENT_CHECK_W-1:0] write_check;
  mtm_secded_enc #(
      .DATA_W(ENT_DATA_W)
  ) u_entry_enc (
      .data (write_fields),
      .check(write_check)
  );

  assign list_req_ready = !v2_reg;
  wire list_grant = list_req_valid && list_req_ready;
  wire entry_en = s2_entry_en || list_grant;
  wire entry_we = s2_entry_en ? s2_entry_we : list_req_write;
  wire [ENT_W-1:0] entry_addr = s2_entry_en ? s2_entry_addr : list_req_addr;

  mtm_ram_sp #(
      .DEPTH         (NUM_ENTRIES),
      .WIDTH         (ENT_WORD_W),
      .PARTIAL_WRITES(0)
  ) u_entry_ram (
      .clk  (clk),
      .en   (entry_en),
      .we   (entry_we),
      .addr (entry_addr),
      .wdata({write_check, write_fields}),
      .wmask({ENT_WORD_W{1'b1}}),
      .rdata(entry_rdata)
  );

  // Decode free-list link reads
  reg list_read_reg;
  reg list_raw_valid_reg;
  reg [ENT_WORD_W-1:0] list_raw_reg;
  always @(posedge clk) begin
    if (!datapath_rst_n) begin
      list_read_reg      <= 1'b0;
      list_raw_valid_reg <= 1'b0;
    end else begin
      list_read_reg      <= list_grant && !list_req_write;
      list_raw_valid_reg <= list_read_reg;
    end
    if (list_read_reg) begin
      list_raw_reg <= entry_rdata;
    end
  end

  wire [ENT_DATA_W-1:0] list_fields;
  wire                  list_single;
  mtm_secded_dec #(
      .DATA_W(ENT_DATA_W)
  ) u_list_dec (
      .data        (list_raw_reg[ENT_DATA_W-1:0]),
      .check       (list_raw_reg[ENT_WORD_W-1:ENT_DATA_W]),
      .data_out    (list_fields),
      .single_error(list_single),
      .double_error(list_rsp_error)
  );
  assign list_rsp_link = list_fields[`MTM_ENT_NEXT_LSB+:ENT_W];

  mtm_freelist #(
      .IDX_W       (ENT_W),
      .PREFETCH    (8),
      .RETURN_DEPTH(4)
  ) u_freelist (
      .clk          (clk),
      .rst_n        (datapath_rst_n),
      .init_done    (list_init_done),
      .fatal        (fatal),
      .free_count   (free_count),
      .m_valid      (free_valid),
      .m_ready      (issue_enq),
      .m_index      (free_index),
      .s_valid      (return_valid),
      .s_ready      (return_ready),
      .s_head       (return_entry),
      .s_tail       (return_entry),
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

  // Buffer the outputs
  mtm_fifo #(
      .WIDTH(QUEUE_W + REC_W + LEN_W),
      .DEPTH(FIFO_DEPTH)
  ) u_pc_fifo (
      .clk    (clk),
      .rst_n  (datapath_rst_n),
      .s_valid(push_pc),
      .s_ready(),
      .s_data ({q4_reg, out_record, out_length}),
      .m_valid(pc_valid),
      .m_ready(pc_ready),
      .m_data ({pc_queue, pc_record, pc_length}),
      .count  (pc_fill)
  );

  mtm_fifo #(
      .WIDTH(QUEUE_W + `MTM_QEV_W + LEN_W + 1),
      .DEPTH(FIFO_DEPTH)
  ) u_qe_fifo (
      .clk    (clk),
      .rst_n  (datapath_rst_n),
      .s_valid(push_qe),
      .s_ready(),
      .s_data ({q4_reg, out_qe_kind, qe_push_length, qe_push_length_valid}),
      .m_valid(qe_valid),
      .m_ready(qe_ready),
      .m_data ({qe_queue, qe_kind, qe_length, qe_length_valid}),
      .count  (qe_fill)
  );

  mtm_fifo #(
      .WIDTH(QUEUE_W + REC_W),
      .DEPTH(FIFO_DEPTH)
  ) u_qd_fifo (
      .clk    (clk),
      .rst_n  (datapath_rst_n),
      .s_valid(push_qd),
      .s_ready(),
      .s_data ({q4_reg, out_record}),
      .m_valid(qd_valid),
      .m_ready(qd_ready),
      .m_data ({qd_queue, qd_record}),
      .count  (qd_fill)
  );

  mtm_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_return_fifo (
      .clk    (clk),
      .rst_n  (datapath_rst_n),
      .s_valid(push_return),
      .s_ready(),
      .s_data (out_return_entry),
      .m_valid(return_valid),
      .m_ready(return_ready),
      .m_data (return_entry),
      .count  (return_fill)
  );

  assign init_done = ready;
  assign eq_ready = issue_enq;
  assign pop_ready = issue_pop;
  assign fq_block_valid = block_valid_reg;
  assign fq_block_queue = host_queue_reg;
  assign fq_resume_valid = resume_valid_reg;
  assign fq_resume_queue = host_queue_reg;
  assign qf_valid = qf_valid_reg;
  assign qf_queue = qf_queue_reg;
  assign qf_flush = qf_flush_reg;
  assign qf_quarantine = qf_quarantine_reg;
  assign entry_free = free_reg;
  assign host_req_ready = host_take;
  assign host_rsp_valid = rsp_valid_reg;
  assign host_rsp_code = rsp_code_reg;
  assign host_rsp_data = rsp_data_reg;
  assign count_valid = count_reg;
  assign drop_valid = drop_reg;
  assign drop_reason = drop_reason_reg;

endmodule
