// Queue order proof harness

`include "mtm_defs.vh"

module mtm_qman_formal #(
    parameter QUEUE_W = 2,
    parameter BEAM_W  = 1,
    parameter REC_W   = 3,
    parameter ENT_W   = 3
) (
    input wire clk,

    input wire               eq_valid,
    input wire [QUEUE_W-1:0] eq_queue,
    input wire [  REC_W-1:0] eq_record,
    input wire               pop_valid,
    input wire [QUEUE_W-1:0] pop_queue,
    input wire               pc_ready,
    input wire               qe_ready,
    input wire               qd_ready,
    input wire               fq_block_ready,
    input wire               fq_ack_valid,
    input wire [QUEUE_W-1:0] fq_ack_queue,
    input wire               fq_resume_ready,
    input wire               qf_room,

    input wire                 host_req_valid,
    input wire [`MTM_OP_W-1:0] host_req_op,
    input wire [  QUEUE_W-1:0] host_req_queue,

    input wire [QUEUE_W-1:0] chosen_queue_in,
    input wire [  REC_W-1:0] first_record_in,
    input wire [  REC_W-1:0] second_record_in
);

  // Hold reset in the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Pick the queue and the two records once
  reg [QUEUE_W-1:0] chosen_queue;
  reg [  REC_W-1:0] first_record;
  reg [  REC_W-1:0] second_record;
  always @(posedge clk) begin
    if (!rst_n) begin
      chosen_queue  <= chosen_queue_in;
      first_record  <= first_record_in;
      second_record <= second_record_in;
    end
  end

  wire               eq_ready;
  wire               pop_ready;
  wire               pc_valid;
  wire [QUEUE_W-1:0] pc_queue;
  wire [  REC_W-1:0] pc_record;
  wire               qd_valid;
  wire [QUEUE_W-1:0] qd_queue;
  wire [  REC_W-1:0] qd_record;
  wire               host_req_ready;

  mtm_qman #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .REC_W  (REC_W),
      .ENT_W  (ENT_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst         (1'b0),
      .dp_stop        (1'b0),
      .init_done      (),
      .fatal          (),
      .eq_valid       (eq_valid),
      .eq_ready       (eq_ready),
      .eq_queue       (eq_queue),
      .eq_record      (eq_record),
      .eq_length      (`MTM_LEN_W'd64),
      .eq_marked      (1'b0),
      .pop_valid      (pop_valid),
      .pop_ready      (pop_ready),
      .pop_queue      (pop_queue),
      .pc_valid       (pc_valid),
      .pc_ready       (pc_ready),
      .pc_queue       (pc_queue),
      .pc_record      (pc_record),
      .pc_length      (),
      .qe_valid       (),
      .qe_ready       (qe_ready),
      .qe_queue       (),
      .qe_kind        (),
      .qe_length      (),
      .qe_length_valid(),
      .fq_block_valid (),
      .fq_block_ready (fq_block_ready),
      .fq_block_queue (),
      .fq_ack_valid   (fq_ack_valid),
      .fq_ack_queue   (fq_ack_queue),
      .fq_resume_valid(),
      .fq_resume_ready(fq_resume_ready),
      .fq_resume_queue(),
      .qd_valid       (qd_valid),
      .qd_ready       (qd_ready),
      .qd_record      (qd_record),
      .qd_queue       (qd_queue),
      .qd_length      (),
      .qf_valid       (),
      .qf_queue       (),
      .qf_flush       (),
      .qf_quarantine  (),
      .qf_raised      (),
      .qf_room        (qf_room),
      .entry_free     (),
      .host_req_valid (host_req_valid),
      .host_req_ready (host_req_ready),
      .host_req_table (`MTM_TBL_QUEUE_STATE),
      .host_req_op    (host_req_op),
      .host_req_field (`MTM_FLD_QS_PACKETS),
      .host_req_index ({{(16 - QUEUE_W) {1'b0}}, host_req_queue}),
      .host_req_data  (64'd0),
      .host_rsp_valid (),
      .host_rsp_code  (),
      .host_rsp_data  (),
      .qr_valid       (1'b0),
      .qr_ready       (),
      .qr_queue       ({QUEUE_W{1'b0}}),
      .entry_error_valid(),
      .entry_error_index(),
      .sc_req_valid   (1'b0),
      .sc_req_ready   (),
      .sc_req_index   ({ENT_W{1'b0}}),
      .sc_rsp_valid   (),
      .sc_rsp_single  (),
      .sc_rsp_double  (),
      .inject_arm     (1'b0),
      .inject_double  (1'b0),
      .inject_done    ()
  );

  // Follow the two chosen records to the pop and removal ports
  wire pc_fire = pc_valid && pc_ready;
  wire qd_fire = qd_valid && qd_ready;
  wire first_popped = pc_fire && pc_record == first_record;
  wire second_popped = pc_fire && pc_record == second_record;
  wire first_dropped = qd_fire && qd_record == first_record;
  wire second_dropped = qd_fire && qd_record == second_record;

  reg  first_sent_reg;
  reg  second_sent_reg;
  reg  first_out_reg;
  reg  second_out_reg;
  reg  second_popped_reg;
  wire eq_fire = eq_valid && eq_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_sent_reg    <= 1'b0;
      second_sent_reg   <= 1'b0;
      first_out_reg     <= 1'b0;
      second_out_reg    <= 1'b0;
      second_popped_reg <= 1'b0;
    end else begin
      if (eq_fire && eq_record == first_record) first_sent_reg <= 1'b1;
      if (eq_fire && eq_record == second_record) second_sent_reg <= 1'b1;
      if (first_popped || first_dropped) first_out_reg <= 1'b1;
      if (second_popped || second_dropped) second_out_reg <= 1'b1;
      if (second_popped) second_popped_reg <= 1'b1;
    end
  end

  // Hold every offered request until it is taken
  reg                 eq_wait_reg;
  reg [  QUEUE_W-1:0] eq_queue_reg;
  reg [    REC_W-1:0] eq_record_reg;
  reg                 pop_wait_reg;
  reg [  QUEUE_W-1:0] pop_queue_reg;
  reg                 host_wait_reg;
  reg [`MTM_OP_W-1:0] host_op_reg;
  reg [  QUEUE_W-1:0] host_queue_reg;

  always @(posedge clk) begin
    eq_wait_reg    <= rst_n && eq_valid && !eq_ready;
    eq_queue_reg   <= eq_queue;
    eq_record_reg  <= eq_record;
    pop_wait_reg   <= rst_n && pop_valid && !pop_ready;
    pop_queue_reg  <= pop_queue;
    host_wait_reg  <= rst_n && host_req_valid && !host_req_ready;
    host_op_reg    <= host_req_op;
    host_queue_reg <= host_req_queue;
  end

  always @(*) begin
    if (eq_wait_reg) begin
      assume (eq_valid && eq_queue == eq_queue_reg && eq_record == eq_record_reg);
    end
    if (pop_wait_reg) begin
      assume (pop_valid && pop_queue == pop_queue_reg);
    end
    if (host_wait_reg) begin
      assume (host_req_valid && host_req_op == host_op_reg && host_req_queue == host_queue_reg);
    end

    // Send each chosen record once, the first ahead of the second, both to the chosen queue
    assume (first_record != second_record);
    if (eq_valid && eq_record == first_record) begin
      assume (eq_queue == chosen_queue && (!first_sent_reg || eq_wait_reg));
    end
    if (eq_valid && eq_record == second_record) begin
      assume (eq_queue == chosen_queue && first_sent_reg && (!second_sent_reg || eq_wait_reg));
    end
  end

  // Check that pops of the chosen queue follow arrival order, and that no copy leaves twice
  always @(posedge clk) begin
    if (rst_n) begin
      if (first_popped) begin
        assert (pc_queue == chosen_queue);
      end
      if (first_dropped) begin
        assert (qd_queue == chosen_queue);
      end
      if (first_popped || first_dropped) begin
        assert (first_sent_reg && !first_out_reg);
      end
      if (second_popped || second_dropped) begin
        assert (second_sent_reg && !second_out_reg);
      end
      if (first_popped) begin
        assert (!second_popped_reg);
      end
      cover (second_popped && first_out_reg);
      cover (second_dropped && first_out_reg);
    end
  end

endmodule
