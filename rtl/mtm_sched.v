// Malaga-TM scheduler

`include "mtm_defs.vh"

module mtm_sched #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W
) (
    input  wire clk,
    input  wire rst_n,
    input  wire dp_rst,
    output wire init_done,

    input wire [(1<<BEAM_W)-1:0] xoff,

    input wire [(1<<QUEUE_W)-1:0] sh_queue_ok,
    input wire [ (1<<BEAM_W)-1:0] sh_cir_ok,
    input wire [ (1<<BEAM_W)-1:0] sh_pir_ok,
    input wire                    sh_link_ok,

    output wire                  dc_valid,
    output wire [   QUEUE_W-1:0] dc_queue,
    output wire [`MTM_LEN_W-1:0] dc_length,

    input wire               qq_valid,
    input wire [QUEUE_W-1:0] qq_queue,

    input  wire commit_pulse,
    output wire shadow_busy,

    output wire               pop_valid,
    input  wire               pop_ready,
    output wire [QUEUE_W-1:0] pop_queue,

    input  wire                  qe_valid,
    output wire                  qe_ready,
    input  wire [   QUEUE_W-1:0] qe_queue,
    input  wire [`MTM_QEV_W-1:0] qe_kind,
    input  wire [`MTM_LEN_W-1:0] qe_length,
    input  wire                  qe_length_valid,

    input  wire               fq_block_valid,
    output wire               fq_block_ready,
    input  wire [QUEUE_W-1:0] fq_block_queue,
    output wire               fq_ack_valid,
    output wire [QUEUE_W-1:0] fq_ack_queue,
    input  wire               fq_resume_valid,
    output wire               fq_resume_ready,
    input  wire [QUEUE_W-1:0] fq_resume_queue,

    input wire                  ob_valid,
    input wire [    BEAM_W-1:0] ob_beam,
    input wire [           4:0] ob_bytes,
    input wire                  sc_valid,
    input wire [    BEAM_W-1:0] sc_beam,
    input wire [`MTM_LEN_W-1:0] sc_length,
    input wire [`MTM_LEN_W-1:0] sc_sent,

    input  wire                    host_req_valid,
    output wire                    host_req_ready,
    input  wire [`MTM_TABLE_W-1:0] host_req_table,
    input  wire [   `MTM_OP_W-1:0] host_req_op,
    input  wire [`MTM_FIELD_W-1:0] host_req_field,
    input  wire [            15:0] host_req_index,
    input  wire [            63:0] host_req_data,
    output wire                    host_rsp_valid,
    output wire [   `MTM_RC_W-1:0] host_rsp_code,
    output wire [            63:0] host_rsp_data
);

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam NUM_QUEUES = 1 << QUEUE_W;
  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam QUANTUM_W = 16;
  localparam DEFICIT_W = QUANTUM_W + 1;
  // Four pops in flight cover answers up to 18 cycles after their decisions, two more
  // than the service bound allows the queue manager
  localparam OUTSTANDING = 4;

  // Queue and beam state
  wire [       2*NUM_QUEUES-1:0] count_reg;
  wire [       2*NUM_QUEUES-1:0] pending_reg;
  wire [         NUM_QUEUES-1:0] on_list_reg;
  wire [         NUM_QUEUES-1:0] blocked_reg;
  wire [         NUM_QUEUES-1:0] quarantined_reg;
  wire [          NUM_BEAMS-1:0] cur_valid_reg;
  wire [  NUM_BEAMS*CLASS_W-1:0] cur_class_reg;
  wire [    NUM_BEAMS*LEN_W-1:0] cur_head_reg;
  wire [    NUM_BEAMS*LEN_W-1:0] cur_next_reg;
  wire [  NUM_BEAMS*CLASS_W-1:0] cur_link_reg;
  wire [NUM_BEAMS*DEFICIT_W-1:0] spendable_reg;
  wire [NUM_BEAMS*QUANTUM_W-1:0] quantum_reg;
  wire [          NUM_BEAMS-1:0] parked_reg;
  wire [          NUM_BEAMS-1:0] turn_reg;
  wire [          NUM_BEAMS-1:0] list_valid_reg;
  wire [  NUM_BEAMS*CLASS_W-1:0] list_head_reg;
  wire [  NUM_BEAMS*CLASS_W-1:0] list_tail_reg;
  wire [          NUM_BEAMS-1:0] dirty_reg;
  wire [          NUM_BEAMS-1:0] event_store_vec;
  wire [          NUM_BEAMS-1:0] event_first_vec;
  wire [          NUM_BEAMS-1:0] event_join_vec;
  wire [          NUM_BEAMS-1:0] event_next_vec;
  wire [          NUM_BEAMS-1:0] event_turn_end_vec;
  wire [          NUM_BEAMS-1:0] event_emptied_vec;
  wire [          NUM_BEAMS-1:0] event_is_cur_vec;
  wire [          NUM_BEAMS-1:0] event_mark_vec;
  wire [          NUM_BEAMS-1:0] event_aside_vec;

  // Decisions
  wire [          NUM_BEAMS-1:0] xoff_reg;
  wire                           grant_valid;
  wire                           slot_valid;
  wire                           commit_fire;
  wire [             BEAM_W-1:0] commit_beam;
  wire [            QUEUE_W-1:0] commit_queue;
  wire [              LEN_W-1:0] commit_length;
  wire [              LEN_W-1:0] commit_next;
  wire [                    1:0] commit_count;
  wire [                    1:0] commit_pending;
  wire                           commit_drr;
  wire [          DEFICIT_W-1:0] commit_deficit;
  wire                           commit_mark;
  wire                           commit_restart;
  wire [NUM_BEAMS*DEFICIT_W-1:0] beam_deficit_reg;

  // Engine operations
  wire                           event_fire;
  wire                           block_fire;
  wire                           resume_fire;
  wire                           remove_fire;
  wire [            QUEUE_W-1:0] remove_queue;
  wire                           op_fire;
  wire                           op_quiet;
  wire [             BEAM_W-1:0] op_beam;
  wire                           flush_fire;
  wire [             BEAM_W-1:0] flush_beam;
  wire                           flush_cur_clear;
  wire                           flush_turn_clear;
  wire                           eval_fire;
  wire [             BEAM_W-1:0] eval_beam;
  wire                           eval_cur_valid_we;
  wire                           eval_cur_valid_next;
  wire                           eval_turn_clear;
  wire                           eval_list_clear;
  wire                           eval_list_move;
  wire                           eval_list_rotate;
  wire [            CLASS_W-1:0] eval_list_head_next;
  wire [            CLASS_W-1:0] eval_list_tail_next;
  wire                           eval_dirty;
  wire                           eval_parked;
  wire                           eval_spendable_we;
  wire [          DEFICIT_W-1:0] eval_spendable_next;
  wire                           quantum_we;
  wire [             BEAM_W-1:0] quantum_beam;
  wire [          QUANTUM_W-1:0] quantum_new;
  wire                           weight_we;
  wire [             BEAM_W-1:0] weight_beam;
  wire [          QUANTUM_W-1:0] weight;
  wire                           retune_apply;
  wire [             BEAM_W-1:0] retune_beam;
  wire [          DEFICIT_W-1:0] retune_spendable;
  wire                           retune_hold;
  wire                           answer;
  wire                           miss;

  // RAM accesses and loads
  wire                           access_en;
  wire                           access_we;
  wire [            QUEUE_W-1:0] access_queue;
  wire                           access_quantum_we;
  wire                           access_deficit_we;
  wire                           access_head_we;
  wire                           access_next_we;
  wire                           access_load;
  wire                           access_host;
  wire                           access_sweep;
  wire                           access_weight_we;
  wire                           access_beam_table;
  wire [            CLASS_W-1:0] access_class;
  wire                           save_request;
  wire [            QUEUE_W-1:0] save_queue;
  wire                           save_drr;
  wire [          DEFICIT_W-1:0] save_spendable;
  wire [          QUANTUM_W-1:0] save_unspent;
  wire [              LEN_W-1:0] save_head;
  wire [              LEN_W-1:0] save_next;
  wire                           extra_request;
  wire [            QUEUE_W-1:0] extra_queue;
  wire [            CLASS_W-1:0] extra_link;
  wire                           port_busy;
  wire [          NUM_BEAMS-1:0] busy;
  wire [          NUM_BEAMS-1:0] reading;
  wire [          NUM_BEAMS-1:0] misplaced;
  wire                           load_fire;
  wire [             BEAM_W-1:0] load_beam;
  wire [            CLASS_W-1:0] load_class;
  wire [              LEN_W-1:0] load_head;
  wire [              LEN_W-1:0] load_next;
  wire [            CLASS_W-1:0] load_link;
  wire                           load_drr;
  wire [          DEFICIT_W-1:0] load_spendable;
  wire [          QUANTUM_W-1:0] load_quantum;
  wire                           load_dirty;
  wire                           early_fire;
  wire [             BEAM_W-1:0] early_beam;
  wire [            CLASS_W-1:0] early_class;
  wire [              LEN_W-1:0] early_head;
  wire                           rsp_request;
  wire [          `MTM_RC_W-1:0] rsp_request_code;
  wire                           deficit_read;
  wire [             BEAM_W-1:0] deficit_beam;
  wire                           rsp_busy;

  // Parameter banks
  wire                           bank;
  wire                           sweep_request;
  wire [            QUEUE_W-1:0] sweep_queue;
  wire                           ram_spare;
  wire                           sweep_spare;

  // Pops and their answers
  wire                           pop_in_ready;
  wire [                    1:0] pop_fill;
  wire                           outstanding_in_ready;
  wire                           outstanding_valid;
  wire [                    2:0] outstanding_fill;
  wire [              LEN_W-1:0] outstanding_length;

  // Hold the FIFOs in reset one cycle past dp_rst. The simulator judges a checker attempt by
  // the reset value at its last clock, so the FIFO hold checks would otherwise fail on a
  // transfer that the reset cut short.
  reg                            dp_rst_hold_reg;
  wire                           fifo_rst_n = rst_n & ~dp_rst & ~dp_rst_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_rst_hold_reg <= 1'b0;
    end else begin
      dp_rst_hold_reg <= dp_rst;
    end
  end

  mtm_sched_beam #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W)
  ) u_beam (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dp_rst              (dp_rst),
      .init_done           (init_done),
      .xoff                (xoff),
      .sh_queue_ok         (sh_queue_ok),
      .sh_cir_ok           (sh_cir_ok),
      .sh_pir_ok           (sh_pir_ok),
      .sh_link_ok          (sh_link_ok),
      .count_reg           (count_reg),
      .pending_reg         (pending_reg),
      .blocked_reg         (blocked_reg),
      .cur_valid_reg       (cur_valid_reg),
      .cur_class_reg       (cur_class_reg),
      .cur_head_reg        (cur_head_reg),
      .cur_next_reg        (cur_next_reg),
      .spendable_reg       (spendable_reg),
      .quantum_reg         (quantum_reg),
      .list_head_reg       (list_head_reg),
      .list_tail_reg       (list_tail_reg),
      .parked_reg          (parked_reg),
      .dirty_reg           (dirty_reg),
      .reading_vec         (reading),
      .misplaced           (misplaced),
      .op_fire             (op_fire),
      .op_quiet            (op_quiet),
      .op_beam             (op_beam),
      .event_fire          (event_fire),
      .event_beam          (qe_queue[QUEUE_W-1:CLASS_W]),
      .event_mark_vec      (event_mark_vec),
      .event_aside_vec     (event_aside_vec),
      .event_join_vec      (event_join_vec),
      .quiet_answer        (answer),
      .quiet_length        (qe_length),
      .load_fire           (load_fire),
      .load_beam           (load_beam),
      .load_class          (load_class),
      .load_head           (load_head),
      .load_dirty          (load_dirty),
      .early_fire          (early_fire),
      .early_beam          (early_beam),
      .early_class         (early_class),
      .early_head          (early_head),
      .hold                (retune_hold),
      .retune_fire         (retune_apply),
      .retune_beam         (retune_beam),
      .pop_in_ready        (pop_in_ready),
      .outstanding_in_ready(outstanding_in_ready),
      .quarantine_fire     (qq_valid),
      .quarantine_queue    (qq_queue),
      .weight_we           (weight_we),
      .weight_beam         (weight_beam),
      .weight              (weight),
      .miss_fire           (miss),
      .miss_beam           (qe_queue[QUEUE_W-1:CLASS_W]),
      .miss_length         (outstanding_length),
      .ob_valid            (ob_valid),
      .ob_beam             (ob_beam),
      .ob_bytes            (ob_bytes),
      .sc_valid            (sc_valid),
      .sc_beam             (sc_beam),
      .sc_length           (sc_length),
      .sc_sent             (sc_sent),
      .xoff_reg            (xoff_reg),
      .grant_valid_reg     (grant_valid),
      .slot_valid_reg      (slot_valid),
      .commit_fire         (commit_fire),
      .commit_beam         (commit_beam),
      .commit_queue        (commit_queue),
      .commit_length       (commit_length),
      .commit_next         (commit_next),
      .commit_count        (commit_count),
      .commit_pending      (commit_pending),
      .commit_drr          (commit_drr),
      .commit_deficit      (commit_deficit),
      .commit_mark         (commit_mark),
      .commit_restart      (commit_restart),
      .beam_deficit_reg    (beam_deficit_reg),
      .dc_valid            (dc_valid),
      .dc_queue            (dc_queue),
      .dc_length           (dc_length)
  );

  mtm_sched_engine #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W)
  ) u_engine (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dp_rst              (dp_rst),
      .init_done           (init_done),
      .qe_valid            (qe_valid),
      .qe_ready            (qe_ready),
      .qe_queue            (qe_queue),
      .qe_kind             (qe_kind),
      .qe_length           (qe_length),
      .fq_block_valid      (fq_block_valid),
      .fq_block_ready      (fq_block_ready),
      .fq_block_queue      (fq_block_queue),
      .fq_ack_valid        (fq_ack_valid),
      .fq_ack_queue        (fq_ack_queue),
      .fq_resume_valid     (fq_resume_valid),
      .fq_resume_ready     (fq_resume_ready),
      .fq_resume_queue     (fq_resume_queue),
      .host_req_valid      (host_req_valid),
      .host_req_ready      (host_req_ready),
      .host_req_table      (host_req_table),
      .host_req_op         (host_req_op),
      .host_req_field      (host_req_field),
      .host_req_index      (host_req_index),
      .sh_queue_ok         (sh_queue_ok),
      .bank                (bank),
      .shadow_busy         (shadow_busy),
      .sweep_request       (sweep_request),
      .sweep_queue         (sweep_queue),
      .ram_spare           (ram_spare),
      .sweep_spare         (sweep_spare),
      .quantum_we          (quantum_we),
      .quantum_beam        (quantum_beam),
      .quantum_new         (quantum_new),
      .count_reg           (count_reg),
      .pending_reg         (pending_reg),
      .blocked_reg         (blocked_reg),
      .cur_valid_reg       (cur_valid_reg),
      .cur_class_reg       (cur_class_reg),
      .cur_head_reg        (cur_head_reg),
      .cur_next_reg        (cur_next_reg),
      .cur_link_reg        (cur_link_reg),
      .spendable_reg       (spendable_reg),
      .quantum_reg         (quantum_reg),
      .parked_reg          (parked_reg),
      .turn_reg            (turn_reg),
      .list_valid_reg      (list_valid_reg),
      .list_head_reg       (list_head_reg),
      .list_tail_reg       (list_tail_reg),
      .dirty_reg           (dirty_reg),
      .event_store_vec     (event_store_vec),
      .event_first_vec     (event_first_vec),
      .event_join_vec      (event_join_vec),
      .event_next_vec      (event_next_vec),
      .event_turn_end_vec  (event_turn_end_vec),
      .event_emptied_vec   (event_emptied_vec),
      .event_is_cur_vec    (event_is_cur_vec),
      .xoff_reg            (xoff_reg),
      .busy                (busy),
      .port_busy           (port_busy),
      .commit_grant        (grant_valid),
      .commit_slot         (slot_valid),
      .commit_fire         (commit_fire),
      .commit_mark         (commit_mark),
      .commit_beam         (commit_beam),
      .event_fire          (event_fire),
      .block_fire          (block_fire),
      .resume_fire         (resume_fire),
      .remove_fire         (remove_fire),
      .remove_queue        (remove_queue),
      .misplaced           (misplaced),
      .op_fire             (op_fire),
      .op_quiet            (op_quiet),
      .op_beam             (op_beam),
      .flush_fire          (flush_fire),
      .flush_beam          (flush_beam),
      .flush_cur_clear     (flush_cur_clear),
      .flush_turn_clear    (flush_turn_clear),
      .eval_fire           (eval_fire),
      .eval_beam           (eval_beam),
      .eval_cur_valid_we   (eval_cur_valid_we),
      .eval_cur_valid_next (eval_cur_valid_next),
      .eval_turn_clear     (eval_turn_clear),
      .eval_list_clear     (eval_list_clear),
      .eval_list_move      (eval_list_move),
      .eval_list_rotate    (eval_list_rotate),
      .eval_list_head_next (eval_list_head_next),
      .eval_list_tail_next (eval_list_tail_next),
      .eval_dirty          (eval_dirty),
      .eval_parked         (eval_parked),
      .eval_spendable_we   (eval_spendable_we),
      .eval_spendable_next (eval_spendable_next),
      .retune_apply_reg    (retune_apply),
      .retune_beam_reg     (retune_beam),
      .retune_spendable_reg(retune_spendable),
      .retune_hold         (retune_hold),
      .access_en           (access_en),
      .access_we           (access_we),
      .access_queue        (access_queue),
      .access_quantum_we   (access_quantum_we),
      .access_deficit_we   (access_deficit_we),
      .access_head_we      (access_head_we),
      .access_next_we      (access_next_we),
      .access_load         (access_load),
      .access_host         (access_host),
      .access_sweep        (access_sweep),
      .access_weight_we    (access_weight_we),
      .access_beam_table   (access_beam_table),
      .access_class        (access_class),
      .save_request        (save_request),
      .save_queue          (save_queue),
      .save_drr            (save_drr),
      .save_spendable      (save_spendable),
      .save_unspent        (save_unspent),
      .save_head           (save_head),
      .save_next           (save_next),
      .extra_request       (extra_request),
      .extra_queue         (extra_queue),
      .extra_link          (extra_link),
      .answer              (answer),
      .miss                (miss),
      .rsp_request         (rsp_request),
      .rsp_request_code    (rsp_request_code),
      .deficit_read        (deficit_read),
      .deficit_beam        (deficit_beam),
      .rsp_busy            (rsp_busy)
  );

  mtm_sched_state #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W)
  ) u_state (
      .clk               (clk),
      .rst_n             (rst_n),
      .dp_rst            (dp_rst),
      .commit_fire       (commit_fire),
      .commit_queue      (commit_queue),
      .commit_count      (commit_count),
      .commit_pending    (commit_pending),
      .commit_drr        (commit_drr),
      .commit_mark       (commit_mark),
      .commit_next       (commit_next),
      .commit_deficit    (commit_deficit),
      .commit_restart    (commit_restart),
      .event_fire        (event_fire),
      .event_queue       (qe_queue),
      .event_kind        (qe_kind),
      .event_length_valid(qe_length_valid),
      .block_fire        (block_fire),
      .block_queue       (fq_block_queue),
      .resume_fire       (resume_fire),
      .resume_queue      (fq_resume_queue),
      .remove_fire       (remove_fire),
      .remove_queue      (remove_queue),
      .quarantine_fire   (qq_valid),
      .quarantine_queue  (qq_queue),
      .event_length      (qe_length),
      .flush_fire        (flush_fire),
      .flush_beam        (flush_beam),
      .flush_cur_clear   (flush_cur_clear),
      .flush_turn_clear  (flush_turn_clear),
      .eval_fire         (eval_fire),
      .eval_beam         (eval_beam),
      .eval_cur_valid_we (eval_cur_valid_we),
      .eval_cur_valid    (eval_cur_valid_next),
      .eval_turn_clear   (eval_turn_clear),
      .eval_list_clear   (eval_list_clear),
      .eval_list_move    (eval_list_move),
      .eval_list_rotate  (eval_list_rotate),
      .eval_list_head    (eval_list_head_next),
      .eval_list_tail    (eval_list_tail_next),
      .eval_dirty        (eval_dirty),
      .eval_parked       (eval_parked),
      .eval_spendable_we (eval_spendable_we),
      .eval_spendable    (eval_spendable_next),
      .quantum_we        (quantum_we),
      .quantum_beam      (quantum_beam),
      .quantum           (quantum_new),
      .retune_fire       (retune_apply),
      .retune_beam       (retune_beam),
      .retune_spendable  (retune_spendable),
      .load_fire         (load_fire),
      .load_beam         (load_beam),
      .load_class        (load_class),
      .load_head         (load_head),
      .load_next         (load_next),
      .load_link         (load_link),
      .load_drr          (load_drr),
      .load_spendable    (load_spendable),
      .load_quantum      (load_quantum),
      .load_dirty        (load_dirty),
      .count_reg         (count_reg),
      .pending_reg       (pending_reg),
      .on_list_reg       (on_list_reg),
      .blocked_reg       (blocked_reg),
      .quarantined_reg   (quarantined_reg),
      .cur_valid_reg     (cur_valid_reg),
      .cur_class_reg     (cur_class_reg),
      .cur_head_reg      (cur_head_reg),
      .cur_next_reg      (cur_next_reg),
      .cur_link_reg      (cur_link_reg),
      .spendable_reg     (spendable_reg),
      .quantum_reg       (quantum_reg),
      .parked_reg        (parked_reg),
      .turn_reg          (turn_reg),
      .list_valid_reg    (list_valid_reg),
      .list_head_reg     (list_head_reg),
      .list_tail_reg     (list_tail_reg),
      .dirty_reg         (dirty_reg),
      .event_store_vec   (event_store_vec),
      .event_first_vec   (event_first_vec),
      .event_join_vec    (event_join_vec),
      .event_next_vec    (event_next_vec),
      .event_turn_end_vec(event_turn_end_vec),
      .event_emptied_vec (event_emptied_vec),
      .event_is_cur_vec  (event_is_cur_vec),
      .event_mark_vec    (event_mark_vec),
      .event_aside_vec   (event_aside_vec)
  );

  mtm_sched_store #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W)
  ) u_store (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_rst           (dp_rst),
      .init_done        (init_done),
      .access_en        (access_en),
      .access_we        (access_we),
      .access_queue     (access_queue),
      .access_quantum_we(access_quantum_we),
      .access_deficit_we(access_deficit_we),
      .access_head_we   (access_head_we),
      .access_next_we   (access_next_we),
      .access_length    (qe_length),
      .access_quantum   (host_req_data[QUANTUM_W-1:0]),
      .access_load      (access_load),
      .access_host      (access_host),
      .access_sweep     (access_sweep),
      .access_weight_we (access_weight_we),
      .access_beam_table(access_beam_table),
      .access_class     (access_class),
      .access_field     (host_req_field),
      .commit_pulse     (commit_pulse),
      .bank_reg         (bank),
      .sweep_active_reg (shadow_busy),
      .sweep_request    (sweep_request),
      .sweep_queue      (sweep_queue),
      .sweep_fire       (access_sweep),
      .ram_spare        (ram_spare),
      .sweep_spare      (sweep_spare),
      .save_request     (save_request),
      .save_queue       (save_queue),
      .save_drr         (save_drr),
      .save_spendable   (save_spendable),
      .save_unspent     (save_unspent),
      .save_head        (save_head),
      .save_next        (save_next),
      .extra_request    (extra_request),
      .extra_queue      (extra_queue),
      .extra_link       (extra_link),
      .port_busy        (port_busy),
      .count_reg        (count_reg),
      .pending_reg      (pending_reg),
      .on_list_reg      (on_list_reg),
      .blocked_reg      (blocked_reg),
      .cur_valid_reg    (cur_valid_reg),
      .cur_class_reg    (cur_class_reg),
      .spendable_reg    (spendable_reg),
      .quantum_reg      (quantum_reg),
      .turn_reg         (turn_reg),
      .busy             (busy),
      .reading          (reading),
      .load_fire        (load_fire),
      .load_beam        (load_beam),
      .load_class       (load_class),
      .load_head        (load_head),
      .load_next        (load_next),
      .load_link        (load_link),
      .load_drr         (load_drr),
      .load_spendable   (load_spendable),
      .load_quantum     (load_quantum),
      .load_dirty       (load_dirty),
      .early_fire       (early_fire),
      .early_beam       (early_beam),
      .early_class      (early_class),
      .early_head       (early_head),
      .quantum_we       (quantum_we),
      .quantum_beam     (quantum_beam),
      .quantum_new      (quantum_new),
      .weight_we        (weight_we),
      .weight_beam      (weight_beam),
      .weight           (weight),
      .rsp_request      (rsp_request),
      .rsp_request_code (rsp_request_code),
      .deficit_read     (deficit_read),
      .deficit_beam     (deficit_beam),
      .beam_deficit_reg (beam_deficit_reg),
      .rsp_busy         (rsp_busy),
      .host_rsp_valid   (host_rsp_valid),
      .host_rsp_code    (host_rsp_code),
      .host_rsp_data    (host_rsp_data)
  );

  // Queue pops and their answers
  mtm_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(2)
  ) u_pop_fifo (
      .clk    (clk),
      .rst_n  (fifo_rst_n),
      .s_valid(commit_fire),
      .s_ready(pop_in_ready),
      .s_data (commit_queue),
      .m_valid(pop_valid),
      .m_ready(pop_ready),
      .m_data (pop_queue),
      .count  (pop_fill)
  );

  // Keep only the length of each pop in flight. The answers come in pop order, so the
  // queue of an answer is the queue of the pop it answers.
  mtm_fifo #(
      .WIDTH(LEN_W),
      .DEPTH(OUTSTANDING)
  ) u_outstanding_fifo (
      .clk    (clk),
      .rst_n  (fifo_rst_n),
      .s_valid(commit_fire),
      .s_ready(outstanding_in_ready),
      .s_data (commit_length),
      .m_valid(outstanding_valid),
      .m_ready(answer),
      .m_data (outstanding_length),
      .count  (outstanding_fill)
  );

endmodule
