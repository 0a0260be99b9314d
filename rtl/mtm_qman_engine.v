// Malaga-TM queue state pipeline

`include "mtm_defs.vh"

module mtm_qman_engine #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter REC_W   = `MTM_REC_W,
    parameter ENT_W   = `MTM_ENT_W
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    input wire                    issue,
    input wire [             2:0] issue_cmd,
    input wire [     QUEUE_W-1:0] issue_queue,
    input wire [       REC_W-1:0] issue_record,
    input wire [  `MTM_LEN_W-1:0] issue_length,
    input wire                    issue_marked,
    input wire [       ENT_W-1:0] issue_entry,
    input wire [`MTM_FIELD_W-1:0] issue_field,

    output wire                       entry_access,
    output wire                       entry_en,
    output wire                       entry_we,
    output wire [          ENT_W-1:0] entry_addr,
    output wire [`MTM_ENT_DATA_W-1:0] entry_wfields,
    output wire [                6:0] entry_wcheck,
    input  wire [          ENT_W-1:0] read_next,
    input  wire [     `MTM_LEN_W-1:0] read_length,
    input  wire [          REC_W-1:0] read_record,
    input  wire                       read_double,

    output wire                  pc_push,
    output wire [   QUEUE_W-1:0] out_queue,
    output wire [     REC_W-1:0] out_record,
    output wire [`MTM_LEN_W-1:0] out_length,
    output wire                  qe_push,
    output wire [   QUEUE_W-1:0] qe_push_queue,
    output wire [`MTM_QEV_W-1:0] qe_push_kind,
    output wire [`MTM_LEN_W-1:0] qe_push_length,
    output wire                  qe_push_length_valid,
    output wire                  qd_push,
    output wire [`MTM_DROP_W-1:0] qd_push_reason,
    output wire                  return_push,
    output wire [     ENT_W-1:0] return_entry,

    output wire                 flush_set,
    output wire                 remove_done,
    output wire                 resume_answered,
    output wire                 resume_wait,
    output wire [  QUEUE_W-1:0] stage_queue,
    output wire                 idle,
    output wire                 rsp_valid,
    output wire [`MTM_RC_W-1:0] rsp_code,
    output wire [         63:0] rsp_data,

    output wire                   count_valid,
    output wire [    QUEUE_W-1:0] count_queue,
    output wire [ `MTM_LEN_W-1:0] count_length,
    output wire                   count_marked,
    output wire                   entry_free,
    output wire                   qf_valid,
    output wire [    QUEUE_W-1:0] qf_queue,
    output wire                   qf_flush,
    output wire                   qf_quarantine,
    output wire                   qf_raised,
    output wire                   entry_lost,
    output wire [      ENT_W-1:0] entry_lost_index
);

  localparam NUM_QUEUES = 1 << QUEUE_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam PACKETS_W = ENT_W + 1;
  localparam BYTES_W = ENT_W + LEN_W;
  localparam HIGH_W = BYTES_W - LEN_W;

  // Entry word
  localparam ENT_DATA_W = `MTM_ENT_DATA_W;
  localparam ENT_CHECK_W = 7;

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
  localparam [2:0] CMD_QUARANTINE = 3'd6;

  localparam [PACKETS_W-1:0] PACKETS_ONE = 1;
  localparam [PACKETS_W-1:0] PACKETS_TWO = 2;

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
  reg                      marked1_reg;
  reg                      marked2_reg;
  reg                      marked3_reg;
  reg                      marked4_reg;
  reg  [       LEN_W-1:0] len2_reg;
  reg  [       ENT_W-1:0] new1_reg;
  reg  [       ENT_W-1:0] new2_reg;
  reg  [`MTM_FIELD_W-1:0] field1_reg;
  reg  [`MTM_FIELD_W-1:0] field2_reg;
  reg  [  ENT_DATA_W-1:0] link2_reg;
  reg  [ ENT_CHECK_W-1:0] link_check2_reg;
  reg                     forward4_reg;
  reg                     forward5_reg;
  wire [        QS_W-1:0] qs_rdata;

  // State after stage 2, and final state
  reg  [        QS_W-1:0] st3_reg;
  reg  [        QS_W-1:0] st4_reg;
  reg                     write3_reg;
  reg                     write4_reg;
  reg                     read3_reg;
  reg [ENT_W-1:0] read_entry3_reg;
  reg [ENT_W-1:0] read_entry4_reg;
  reg                     read4_reg;
  reg                     change3_reg;
  reg                     change_down3_reg;
  reg  [       LEN_W-1:0] change_operand3_reg;
  reg                     high_up4_reg;
  reg                     high_down4_reg;
  reg                     st5_valid_reg;
  reg                     write5_reg;
  reg  [     QUEUE_W-1:0] q5_reg;
  reg  [        QS_W-1:0] st5_reg;

  // Initialization
  reg                     init_active_reg;
  reg  [     QUEUE_W-1:0] init_index_reg;
  reg                     init_done_reg;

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

  // Encode the tail link of an enqueue in stage 1
  wire [ ENT_DATA_W-1:0] link_fields = entry_data(new1_reg, len1_reg, rec1_reg);
  wire [ENT_CHECK_W-1:0] link_check;
  mtm_secded_enc #(
      .DATA_W(ENT_DATA_W)
  ) u_link_enc (
      .data (link_fields),
      .check(link_check)
  );

  // Carry the byte count into its high half in stage 4
  wire [HIGH_W-1:0] high4 = st4_reg[QS_BYTES+LEN_W+:HIGH_W];
  wire [HIGH_W-1:0] high_final = high_up4_reg ? high4 + 1'b1 :
      high_down4_reg ? high4 - 1'b1 : high4;

  // Finish a pop with the entry it read. An uncorrectable word quarantines the queue and
  // leaves its copies where they are, so its undefined fields must never become the second
  // copy, which a later removal would take.
  reg [QS_W-1:0] s4_final;
  always @(*) begin
    s4_final = st4_reg;
    s4_final[QS_BYTES+LEN_W+:HIGH_W] = high_final;
    if (read4_reg && read_double) begin
      s4_final[QS_QUARANTINE] = 1'b1;
    end else if (read4_reg) begin
      s4_final[QS_SECOND_ENTRY+:ENT_W] = read_next;
      s4_final[QS_SECOND_REC+:REC_W]   = read_record;
      s4_final[QS_SECOND_LEN+:LEN_W]   = read_length;
    end
  end

  wire read_lost = read4_reg && read_double;

  // Merge the newest state of the queue in stage 2. The queue compares were made in stage 1,
  // so only the state mux sits between the RAM word and the command.
  wire [QS_W-1:0] merged = forward4_reg ? s4_final : forward5_reg ? st5_reg : qs_rdata;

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

  // Use the entry RAM whatever the queue's flags, which keeps the flags off the RAM enables.
  // A dropped arrival then rewrites the tail's word, which is read only after a later arrival
  // has written it again, and the word read for a refused pop is never used.
  wire link_access = cmd2_reg == CMD_ENQ && !empty && !single;
  wire read_access = (cmd2_reg == CMD_POP || cmd2_reg == CMD_REMOVE) && !empty && !single && !pair;

  reg [QS_W-1:0] s2_state;
  reg s2_write;
  reg s2_read;
  reg s2_pc;
  reg s2_qe;
  reg [`MTM_QEV_W-1:0] s2_qe_kind;
  reg s2_qe_length_valid;
  reg s2_qd;
  reg s2_return;
  reg [ENT_W-1:0] s2_return_entry;
  reg s2_count;
  reg [`MTM_DROP_W-1:0] s2_drop_reason;
  reg s2_free;
  reg s2_qf;
  reg s2_raise;
  reg s2_rsp;
  reg [`MTM_RC_W-1:0] s2_rsp_code;
  reg [63:0] s2_rsp_data;
  reg s2_remove_done;
  reg s2_take;
  reg s2_resume_wait;

  always @(*) begin
    s2_state = merged;
    s2_write = 1'b0;
    s2_read = 1'b0;
    s2_pc = 1'b0;
    s2_qe = 1'b0;
    s2_qe_kind = `MTM_QEV_APPEND;
    s2_qe_length_valid = 1'b0;
    s2_qd = 1'b0;
    s2_return = 1'b0;
    s2_return_entry = first_entry;
    s2_count = 1'b0;
    s2_drop_reason = `MTM_DROP_FLUSH;
    s2_free = 1'b0;
    s2_qf = 1'b0;
    s2_raise = 1'b0;
    s2_rsp = 1'b0;
    s2_rsp_code = `MTM_RC_OK;
    s2_rsp_data = 64'd0;
    s2_remove_done = 1'b0;
    s2_take = 1'b0;
    s2_resume_wait = 1'b0;

    if (v2_reg) begin
      case (cmd2_reg)
        CMD_ENQ: begin
          if (flushing || quarantined) begin
            // Drop the arrival and give its entry back
            s2_qd = 1'b1;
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
            end
            s2_state[QS_TAIL+:ENT_W] = new2_reg;
            s2_qe = empty || single;
            s2_qe_kind = `MTM_QEV_APPEND;
            s2_qe_length_valid = 1'b1;
          end
        end

        CMD_POP, CMD_REMOVE: begin
          if (cmd2_reg == CMD_POP) begin
            s2_qe = 1'b1;
          end

          // Take nothing from a quarantined queue, whose chain may be broken
          if (cmd2_reg == CMD_REMOVE && (empty || single || quarantined)) begin
            s2_remove_done = 1'b1;
          end
          if (empty || quarantined || (cmd2_reg == CMD_POP && flushing)) begin
            s2_qe_kind = `MTM_QEV_POP_MISS;
          end else begin
            // Take the first entry, promote the second, read the third
            s2_write = 1'b1;
            s2_qe_kind = `MTM_QEV_POP_DONE;
            s2_pc = cmd2_reg == CMD_POP;
            s2_qd = cmd2_reg == CMD_REMOVE;
            s2_free = 1'b1;
            s2_return = 1'b1;
            s2_state[QS_FIRST_ENTRY+:ENT_W] = second_entry;
            s2_state[QS_FIRST_REC+:REC_W] = merged[QS_SECOND_REC+:REC_W];
            s2_state[QS_FIRST_LEN+:LEN_W] = merged[QS_SECOND_LEN+:LEN_W];
            s2_take = 1'b1;
            if (!single && !pair) begin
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

        CMD_QUARANTINE: begin
          s2_write = 1'b1;
          s2_state[QS_QUARANTINE] = 1'b1;
          s2_qf = !quarantined;
          s2_raise = !quarantined;
        end

        // Resume a quarantined queue whatever it holds. Its copies stay until a soft reset.
        default: begin
          if (!empty && !quarantined) begin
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

  // Results carried from stage 2 to stage 4. An arrival reports its own record and length,
  // a pop or removal those of the head it takes.
  localparam OUT_W = 1 + 1 + REC_W + LEN_W + 1 + `MTM_QEV_W + 1 + 1 + 1 + ENT_W + 1 +
      `MTM_DROP_W + 1 + 1 + 1 + 1 + 1 + 1 + `MTM_RC_W + 64;

  wire is_enq2 = cmd2_reg == CMD_ENQ;

  wire [OUT_W-1:0] s2_out = {
    s2_pc,
    s2_qe,
    is_enq2 ? rec2_reg : first_record,
    is_enq2 ? len2_reg : first_length,
    s2_qe_length_valid,
    s2_qe_kind,
    s2_qd,
    is_enq2,
    s2_return,
    s2_return_entry,
    s2_count,
    s2_drop_reason,
    s2_free,
    s2_qf,
    s2_raise,
    s2_state[QS_FLUSH],
    s2_state[QS_QUARANTINE],
    s2_rsp,
    s2_rsp_code,
    s2_rsp_data
  };

  reg [OUT_W-1:0] out3_reg;
  reg [OUT_W-1:0] out4_reg;

  // Unpack the stage 4 results
  wire out_pc;
  wire out_qe;
  wire out_qe_length_valid;
  wire [`MTM_QEV_W-1:0] out_qe_kind;
  wire out_qd;
  wire out_is_enq;
  wire out_return;
  wire out_count;
  wire [`MTM_DROP_W-1:0] out_drop_reason;
  wire out_free;
  wire out_qf;
  wire out_raise;
  wire out_flush;
  wire out_quarantine;
  wire out_rsp;
  assign {out_pc, out_qe, out_record, out_length, out_qe_length_valid, out_qe_kind,
          out_qd, out_is_enq, out_return, return_entry, out_count,
          out_drop_reason, out_free, out_qf, out_raise, out_flush, out_quarantine, out_rsp,
          rsp_code, rsp_data} = out4_reg;

  // Send an event that needs no entry read from stage 3, a cycle ahead of the others.
  // Commands issue at least two cycles apart, so a stage 3 event never meets a stage 4 one
  // and the events keep the order of their commands.
  wire out3_qe = out3_reg[OUT_W-2];
  wire [LEN_W-1:0] out3_length = out3_reg[OUT_W-3-REC_W-:LEN_W];
  wire out3_qe_length_valid = out3_reg[OUT_W-3-REC_W-LEN_W];
  wire [`MTM_QEV_W-1:0] out3_qe_kind = out3_reg[OUT_W-4-REC_W-LEN_W-:`MTM_QEV_W];
  wire out3_is_enq = out3_reg[OUT_W-5-REC_W-LEN_W-`MTM_QEV_W];
  wire early3 = v3_reg && out3_qe && (out3_is_enq || !out3_qe_length_valid);
  wire late4 = v4_reg && out_qe && !out_is_enq && out_qe_length_valid;

  // Count the copy in stage 3: packets and the low half of the bytes, whose carry goes into
  // the high half in stage 4. No carry chain is then longer than a copy length.
  wire [PACKETS_W-1:0] packets3 = st3_reg[QS_PACKETS+:PACKETS_W];
  wire [PACKETS_W-1:0] packets_next3 = change_down3_reg ? packets3 - 1'b1 : packets3 + 1'b1;
  wire [LEN_W-1:0] low3 = st3_reg[QS_BYTES+:LEN_W];
  wire [LEN_W:0] low_sum = {1'b0, low3} + {1'b0, change_operand3_reg} +
      {{LEN_W{1'b0}}, change_down3_reg};
  wire low_carry = low_sum[LEN_W];

  reg [QS_W-1:0] st3_next;
  always @(*) begin
    st3_next = st3_reg;
    if (change3_reg) begin
      st3_next[QS_PACKETS+:PACKETS_W] = packets_next3;
      st3_next[QS_BYTES+:LEN_W] = low_sum[LEN_W-1:0];
    end
  end

  // Advance the pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      v1_reg        <= 1'b0;
      v2_reg        <= 1'b0;
      v3_reg        <= 1'b0;
      v4_reg        <= 1'b0;
      st5_valid_reg <= 1'b0;
      write5_reg    <= 1'b0;
    end else begin
      v1_reg <= issue;
      v2_reg <= v1_reg;
      v3_reg <= v2_reg;
      v4_reg <= v3_reg;
      if (v4_reg) begin
        st5_valid_reg <= 1'b1;
      end
      write5_reg <= v4_reg && write4_reg;
    end
  end

  always @(posedge clk) begin
    // Load stage 1 in every cycle, which keeps the issue decision off the register enables.
    // Only a cycle with v1_reg set passes its command on.
    cmd1_reg   <= issue_cmd;
    q1_reg     <= issue_queue;
    rec1_reg   <= issue_record;
    len1_reg   <= issue_length;
    marked1_reg <= issue_marked;
    new1_reg   <= issue_entry;
    field1_reg <= issue_field;

    // Compare queues one stage early for the stage 2 merge
    if (v1_reg) begin
      cmd2_reg        <= cmd1_reg;
      q2_reg          <= q1_reg;
      rec2_reg        <= rec1_reg;
      len2_reg        <= len1_reg;
      marked2_reg     <= marked1_reg;
      new2_reg        <= new1_reg;
      field2_reg      <= field1_reg;
      link2_reg       <= link_fields;
      link_check2_reg <= link_check;
      forward4_reg    <= v3_reg && q3_reg == q1_reg;
      forward5_reg    <= v4_reg ? q4_reg == q1_reg : st5_valid_reg && q5_reg == q1_reg;
    end

    if (v2_reg) begin
      q3_reg              <= q2_reg;
      marked3_reg         <= marked2_reg;
      st3_reg             <= s2_state;
      write3_reg          <= s2_write;
      read3_reg           <= s2_read;
      read_entry3_reg     <= entry_addr;
      change3_reg         <= s2_count || s2_take;
      change_down3_reg    <= s2_take;
      change_operand3_reg <= s2_take ? ~first_length : len2_reg;
      out3_reg            <= s2_out;
    end

    if (v3_reg) begin
      q4_reg         <= q3_reg;
      marked4_reg    <= marked3_reg;
      st4_reg        <= st3_next;
      high_up4_reg   <= change3_reg && !change_down3_reg && low_carry;
      high_down4_reg <= change3_reg && change_down3_reg && !low_carry;
      write4_reg     <= write3_reg;
      read4_reg      <= read3_reg;
      read_entry4_reg <= read_entry3_reg;
      out4_reg       <= out3_reg;
    end

    if (v4_reg) begin
      q5_reg  <= q4_reg;
      st5_reg <= s4_final;
    end
  end

  // Send pulses to admit and the counters
  reg count_reg;
  reg [QUEUE_W-1:0] count_queue_reg;
  reg [LEN_W-1:0] count_length_reg;
  reg count_marked_reg;
  reg free_reg;
  reg qf_valid_reg;
  reg [QUEUE_W-1:0] qf_queue_reg;
  reg qf_flush_reg;
  reg qf_quarantine_reg;
  reg qf_raised_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg         <= 1'b0;
      count_queue_reg   <= {QUEUE_W{1'b0}};
      count_length_reg  <= {LEN_W{1'b0}};
      count_marked_reg  <= 1'b0;
      free_reg          <= 1'b0;
      qf_valid_reg      <= 1'b0;
      qf_queue_reg      <= {QUEUE_W{1'b0}};
      qf_flush_reg      <= 1'b0;
      qf_quarantine_reg <= 1'b0;
      qf_raised_reg     <= 1'b0;
    end else begin
      count_reg         <= v4_reg && out_count;
      count_queue_reg   <= q4_reg;
      count_length_reg  <= out_length;
      count_marked_reg  <= marked4_reg;
      free_reg          <= v4_reg && out_free;
      qf_valid_reg      <= v4_reg && (out_qf || read_lost);
      qf_queue_reg      <= q4_reg;
      qf_flush_reg      <= out_flush;
      qf_quarantine_reg <= out_quarantine || read_lost;
      qf_raised_reg     <= v4_reg && (out_raise || read_lost);
    end
  end

  // Serve the queue state RAM. Each macro output is registered in the wrapper, which gives
  // the word in stage 2 as a direct read would have after its own register.
  wire qs_en = init_active_reg || issue || write5_reg;
  wire qs_we = init_active_reg || write5_reg;
  wire [QUEUE_W-1:0] qs_addr = init_active_reg ? init_index_reg : write5_reg ? q5_reg : issue_queue;
  wire [QS_W-1:0] qs_wdata = init_active_reg ? {QS_W{1'b0}} : st5_reg;

  mtm_ram_sp #(
      .DEPTH         (NUM_QUEUES),
      .WIDTH         (QS_W),
      .PARTIAL_WRITES(0),
      .OUT_REG       (1)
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
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_index_reg  <= {QUEUE_W{1'b0}};
      init_done_reg   <= 1'b0;
    end else if (init_active_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (&init_index_reg) begin
        init_active_reg <= 1'b0;
        init_done_reg   <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  assign entry_access = v2_reg;
  assign entry_en = v2_reg && (link_access || read_access);
  assign entry_we = cmd2_reg == CMD_ENQ;
  assign entry_addr = (cmd2_reg == CMD_ENQ) ? tail_entry : second_entry;
  assign entry_wfields = link2_reg;
  assign entry_wcheck = link_check2_reg;

  assign pc_push = v4_reg && out_pc;
  assign qe_push = early3 || late4;
  assign qe_push_queue = early3 ? q3_reg : q4_reg;
  assign qd_push = v4_reg && out_qd;
  assign qd_push_reason = out_drop_reason;
  assign return_push = v4_reg && out_return;
  assign out_queue = q4_reg;
  assign qe_push_kind = early3 ? out3_qe_kind : out_qe_kind;
  assign qe_push_length = early3 ? out3_length : read_length;
  assign qe_push_length_valid = early3 ? out3_qe_length_valid : !read_lost;

  assign flush_set = v2_reg && cmd2_reg == CMD_FLUSH;
  assign remove_done = s2_remove_done;
  assign resume_answered = v2_reg && cmd2_reg == CMD_RESUME && !s2_resume_wait;
  assign resume_wait = s2_resume_wait;
  assign stage_queue = q2_reg;
  assign idle = !v2_reg && !v3_reg && !v4_reg;
  assign rsp_valid = v4_reg && out_rsp;

  assign count_valid = count_reg;
  assign count_queue = count_queue_reg;
  assign count_length = count_length_reg;
  assign count_marked = count_marked_reg;
  assign entry_free = free_reg;
  assign qf_valid = qf_valid_reg;
  assign qf_queue = qf_queue_reg;
  assign qf_flush = qf_flush_reg;
  assign qf_quarantine = qf_quarantine_reg;
  assign qf_raised = qf_raised_reg;
  assign entry_lost = v4_reg && read_lost;
  assign entry_lost_index = read_entry4_reg;

endmodule
