// Scheduler proof harness

`include "mtm_defs.vh"

module mtm_sched_formal #(
    parameter QUEUE_W       = 3,
    parameter BEAM_W        = 1,
    parameter SERVICE_WAIT  = 6 * ((1 << BEAM_W) + 1) + 16,
    parameter CHECK_DEFICIT = 1,
    parameter CHECK_SERVICE = 1,
    parameter HOST_ANY_TIME = 0
) (
    input wire clk,

    input wire [(1<<BEAM_W)-1:0] xoff,
    input wire                   pop_ready,

    input wire                  command_enqueue,
    input wire                  command_answer,
    input wire [   QUEUE_W-1:0] command_queue,
    input wire [`MTM_LEN_W-1:0] command_length,
    input wire                  qe_take,
    input wire                  close_now,

    input wire                    host_offer,
    input wire                    host_req_beam,
    input wire [   `MTM_OP_W-1:0] host_req_op,
    input wire [`MTM_FIELD_W-1:0] host_req_field,
    input wire [     QUEUE_W-1:0] host_req_queue,
    input wire [            15:0] host_req_quantum,

    input wire [BEAM_W-1:0] watched_beam_in,

    input wire                   commit_in,
    input wire [(1<<BEAM_W)-1:0] pir_ok_in
);

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam NUM_QUEUES = 1 << QUEUE_W;
  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam [17:0] MAX_PKT = `MTM_MAX_PKT;
  localparam MODEL_DEPTH = 8;
  localparam [2:0] MODEL_LIMIT = 3'd6;

  // Leave the host port idle and every length at 64 bytes when only service is checked,
  // which keeps the proof small
  wire [LEN_W-1:0] event_length = CHECK_DEFICIT ? command_length : 64;
  wire host_req_valid = CHECK_DEFICIT && host_offer;

  // Hold reset in the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Pick the beam whose class 0 queue is watched
  reg [BEAM_W-1:0] watched_beam;
  always @(posedge clk) begin
    if (!rst_n) begin
      watched_beam <= watched_beam_in;
    end
  end
  wire [   QUEUE_W-1:0] watched_queue = {watched_beam, {CLASS_W{1'b0}}};

  wire                  init_done;
  wire                  host_rsp_valid;
  wire [ `MTM_RC_W-1:0] host_rsp_code;
  wire [          63:0] host_rsp_data;
  wire                  pop_valid;
  wire [   QUEUE_W-1:0] pop_queue;
  wire                  qe_ready;
  wire                  host_req_ready;

  reg                   qe_valid_reg;
  reg  [   QUEUE_W-1:0] qe_queue_reg;
  reg  [`MTM_QEV_W-1:0] qe_kind_reg;
  reg  [     LEN_W-1:0] qe_length_reg;
  reg                   qe_length_valid_reg;

  reg                   close_valid_reg;
  reg  [     LEN_W-1:0] answer_length_reg;
  reg  [    BEAM_W-1:0] close_beam_reg;
  reg  [     LEN_W-1:0] close_length_reg;

  mtm_sched #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst         (1'b0),
      .init_done      (init_done),
      .xoff           (xoff),
      .sh_queue_ok    ({NUM_QUEUES{1'b1}}),
      .sh_cir_ok      (CHECK_SERVICE ? {NUM_BEAMS{1'b1}} : {NUM_BEAMS{1'b0}}),
      .sh_pir_ok      (CHECK_SERVICE ? {NUM_BEAMS{1'b1}} : pir_ok_in),
      .sh_link_ok     (1'b1),
      .dc_valid       (),
      .dc_queue       (),
      .dc_length      (),
      .qq_valid       (1'b0),
      .qq_queue       ({QUEUE_W{1'b0}}),
      .commit_pulse   (CHECK_DEFICIT && commit_in),
      .shadow_busy    (),
      .pop_valid      (pop_valid),
      .pop_ready      (pop_ready),
      .pop_queue      (pop_queue),
      .qe_valid       (qe_valid_reg),
      .qe_ready       (qe_ready),
      .qe_queue       (qe_queue_reg),
      .qe_kind        (qe_kind_reg),
      .qe_length      (qe_length_reg),
      .qe_length_valid(qe_length_valid_reg),
      .fq_block_valid (1'b0),
      .fq_block_ready (),
      .fq_block_queue ({QUEUE_W{1'b0}}),
      .fq_ack_valid   (),
      .fq_ack_queue   (),
      .fq_resume_valid(1'b0),
      .fq_resume_ready(),
      .fq_resume_queue({QUEUE_W{1'b0}}),
      .ob_valid       (1'b0),
      .ob_beam        ({BEAM_W{1'b0}}),
      .ob_bytes       (5'd0),
      .sc_valid       (close_valid_reg && close_now),
      .sc_beam        (close_beam_reg),
      .sc_length      (close_length_reg),
      .sc_sent        ({LEN_W{1'b0}}),
      .host_req_valid (host_req_valid),
      .host_req_ready (host_req_ready),
      .host_req_table (host_req_beam ? `MTM_TBL_SCHED_BEAM : `MTM_TBL_SCHED_QUEUE),
      .host_req_op    (host_req_op),
      .host_req_field (host_req_field),
      .host_req_index (host_req_beam ? {{(16 - BEAM_W) {1'b0}}, host_req_queue[BEAM_W-1:0]} :
                                       {{(16 - QUEUE_W) {1'b0}}, host_req_queue}),
      .host_req_data  ({48'd0, host_req_quantum}),
      .host_rsp_valid (host_rsp_valid),
      .host_rsp_code  (host_rsp_code),
      .host_rsp_data  (host_rsp_data)
  );

  // Model the queue manager: copies per queue and the pops it has taken, answered in order
  reg [2:0] model_count[0:NUM_QUEUES-1];
  reg [QUEUE_W-1:0] model_pop[0:MODEL_DEPTH-1];
  reg [LEN_W-1:0] model_pop_length[0:MODEL_DEPTH-1];
  reg [1:0] known_count[0:NUM_QUEUES-1];
  reg [LEN_W-1:0] known_first[0:NUM_QUEUES-1];
  reg [LEN_W-1:0] known_second[0:NUM_QUEUES-1];
  reg [2:0] pop_write_reg;
  reg [2:0] pop_read_reg;
  reg [3:0] pop_fill_reg;

  wire pop_fire = pop_valid && pop_ready;
  wire qe_fire = qe_valid_reg && qe_ready;
  wire event_free = !qe_valid_reg || qe_fire;
  wire [QUEUE_W-1:0] answer_queue = model_pop[pop_read_reg];
  wire [2:0] answer_count = model_count[answer_queue];
  wire [2:0] enqueue_count = model_count[command_queue];
  wire answer = rst_n && event_free && command_answer && pop_fill_reg != 0 &&
      (answer_count == 0 || !close_valid_reg);
  wire enqueue = rst_n && event_free && !answer && command_enqueue && enqueue_count != MODEL_LIMIT;

  integer queue_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (queue_index = 0; queue_index < NUM_QUEUES; queue_index = queue_index + 1) begin
        model_count[queue_index] <= 3'd0;
      end
      pop_write_reg <= 3'd0;
      pop_read_reg  <= 3'd0;
      pop_fill_reg  <= 4'd0;
      qe_valid_reg  <= 1'b0;
    end else begin
      if (pop_fire) begin
        model_pop[pop_write_reg]        <= pop_queue;
        model_pop_length[pop_write_reg] <= known_first[pop_queue];
        pop_write_reg                   <= pop_write_reg + 3'd1;
      end
      pop_fill_reg <= pop_fill_reg + pop_fire - answer;

      if (qe_fire) begin
        qe_valid_reg <= 1'b0;
      end
      if (answer) begin
        answer_length_reg <= model_pop_length[pop_read_reg];
        pop_read_reg      <= pop_read_reg + 3'd1;
        qe_valid_reg      <= 1'b1;
        qe_queue_reg      <= answer_queue;
        qe_length_reg     <= event_length;
        if (answer_count == 0) begin
          qe_kind_reg         <= `MTM_QEV_POP_MISS;
          qe_length_valid_reg <= 1'b0;
        end else begin
          model_count[answer_queue] <= answer_count - 3'd1;
          qe_kind_reg               <= `MTM_QEV_POP_DONE;
          qe_length_valid_reg       <= answer_count >= 3;
        end
      end
      if (enqueue) begin
        model_count[command_queue] <= enqueue_count + 3'd1;
        if (enqueue_count < 2) begin
          qe_valid_reg        <= 1'b1;
          qe_queue_reg        <= command_queue;
          qe_kind_reg         <= `MTM_QEV_APPEND;
          qe_length_reg       <= event_length;
          qe_length_valid_reg <= 1'b1;
        end
      end
    end
  end

  // Keep the lengths the scheduler has been told and not yet popped, two at most per queue
  wire qe_length_fire = qe_fire && qe_length_valid_reg && qe_kind_reg != `MTM_QEV_POP_MISS;
  wire qe_miss_fire = qe_fire && qe_kind_reg == `MTM_QEV_POP_MISS;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (queue_index = 0; queue_index < NUM_QUEUES; queue_index = queue_index + 1) begin
        known_count[queue_index] <= 2'd0;
      end
    end else begin
      for (queue_index = 0; queue_index < NUM_QUEUES; queue_index = queue_index + 1) begin
        if (qe_miss_fire && qe_queue_reg == queue_index) begin
          known_count[queue_index] <= 2'd0;
        end else if (pop_fire && pop_queue == queue_index) begin
          known_first[queue_index] <= known_second[queue_index];
          if (qe_length_fire && qe_queue_reg == queue_index) begin
            if (known_count[queue_index] == 2'd1) begin
              known_first[queue_index] <= qe_length_reg;
            end else begin
              known_second[queue_index] <= qe_length_reg;
            end
          end else begin
            known_count[queue_index] <= known_count[queue_index] - 2'd1;
          end
        end else if (qe_length_fire && qe_queue_reg == queue_index) begin
          known_count[queue_index] <= known_count[queue_index] + 2'd1;
          if (known_count[queue_index] == 2'd0) begin
            known_first[queue_index] <= qe_length_reg;
          end else begin
            known_second[queue_index] <= qe_length_reg;
          end
        end
      end
    end
  end

  // Model the reader: close each copy that the queue manager sent, with nothing sent
  wire close_fire = close_valid_reg && close_now;
  always @(posedge clk) begin
    if (!rst_n) begin
      close_valid_reg <= 1'b0;
    end else begin
      if (close_fire) begin
        close_valid_reg <= 1'b0;
      end
      if (qe_fire && qe_kind_reg == `MTM_QEV_POP_DONE) begin
        close_valid_reg  <= 1'b1;
        close_beam_reg   <= qe_queue_reg[QUEUE_W-1:CLASS_W];
        close_length_reg <= CHECK_DEFICIT ? answer_length_reg : 64;
      end
    end
  end

  // Send one host request at a time and hold it until taken
  wire                    host_fire = host_req_valid && host_req_ready;

  reg                     host_wait_reg;
  reg                     host_busy_reg;
  reg  [   `MTM_OP_W-1:0] host_op_reg;
  reg  [`MTM_FIELD_W-1:0] host_field_reg;
  reg  [     QUEUE_W-1:0] host_queue_reg;
  reg  [            15:0] host_quantum_reg;
  reg                     host_beam_reg;
  always @(posedge clk) begin
    host_wait_reg <= rst_n && host_req_valid && !host_req_ready;
    if (!rst_n || host_rsp_valid) begin
      host_busy_reg <= 1'b0;
    end else if (host_fire) begin
      host_busy_reg <= 1'b1;
    end
    if (!host_busy_reg) begin
      host_op_reg      <= host_req_op;
      host_field_reg   <= host_req_field;
      host_queue_reg   <= host_req_queue;
      host_quantum_reg <= host_req_quantum;
      host_beam_reg    <= host_req_beam;
    end
  end

  // Keep the largest quantum each queue has had, the largest weight of each beam, and the
  // queues that have had traffic
  reg [15:0] quantum_top[0:NUM_QUEUES-1];
  reg [15:0] weight_top[0:NUM_BEAMS-1];
  reg [NUM_QUEUES-1:0] used_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {NUM_QUEUES{1'b0}};
    end else if (enqueue) begin
      used_reg[command_queue] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (queue_index = 0; queue_index < NUM_QUEUES; queue_index = queue_index + 1) begin
        quantum_top[queue_index] <= 16'd1500;
      end
    end else if (host_fire && !host_req_beam && host_req_op == `MTM_OP_WRITE &&
                 host_req_field == `MTM_FLD_SQ_QUANTUM &&
                 host_req_quantum > quantum_top[host_req_queue]) begin
      quantum_top[host_req_queue] <= host_req_quantum;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (queue_index = 0; queue_index < NUM_BEAMS; queue_index = queue_index + 1) begin
        weight_top[queue_index] <= 16'd1500;
      end
    end else if (host_fire && host_req_beam && host_req_op == `MTM_OP_WRITE &&
                 host_req_field == `MTM_FLD_SB_WEIGHT &&
                 host_req_quantum > weight_top[host_req_queue[BEAM_W-1:0]]) begin
      weight_top[host_req_queue[BEAM_W-1:0]] <= host_req_quantum;
    end
  end

  always @(*) begin
    assume (command_length != 0 && command_length <= `MTM_MAX_PKT);
    if (host_wait_reg) begin
      assume (host_req_valid && host_req_op == host_op_reg && host_req_field == host_field_reg &&
              host_req_queue == host_queue_reg && host_req_quantum == host_quantum_reg);
    end
    if (host_busy_reg) begin
      assume (!host_req_valid);
    end
    if (!HOST_ANY_TIME && host_req_valid && host_req_op == `MTM_OP_WRITE && !host_req_beam) begin
      assume (!used_reg[host_req_queue]);
    end
    if (host_wait_reg) begin
      assume (host_req_beam == host_beam_reg);
    end
  end

  // Answer every pop as soon as the event channel is free, which meets the bound's
  // condition that the queue manager answers within 16 cycles
  always @(*) begin
    if (CHECK_SERVICE && pop_fill_reg != 0) begin
      assume (command_answer);
    end
  end

  // Count the cycles since the conditions of the service bound last failed: the watched
  // queue has a length that the scheduler knows, its beam's xoff bit is clear and the
  // queue manager takes pops. Every beam is in the CIR tier and every bucket allows.
  wire watched_free = init_done && !xoff[watched_beam] && pop_ready &&
                      known_count[watched_queue] != 2'd0;
  wire watched_served = pop_valid && pop_queue == watched_queue;
  reg [6:0] wait_reg;
  always @(posedge clk) begin
    if (!rst_n || !watched_free || watched_served) begin
      wait_reg <= 7'd0;
    end else if (wait_reg != 7'h7f) begin
      wait_reg <= wait_reg + 7'd1;
    end
  end

  // Show how far the deficit proofs reach: every DRR class of a beam on its ActiveList,
  // and a beam turn that ends while the beam still has traffic, for every beam
  localparam NUM_CLASSES = 1 << CLASS_W;
  localparam FIRST_DRR = 2;

  wire [NUM_BEAMS-1:0] beam_turn = u_dut.u_beam.beam_turn_reg;
  wire [NUM_BEAMS-1:0] backlogged = u_dut.u_beam.backlogged;
  wire [NUM_QUEUES-1:0] on_list = u_dut.on_list_reg;
  wire [NUM_BEAMS-1:0] list_full;
  reg [NUM_BEAMS-1:0] turn_before_reg;
  reg [NUM_BEAMS-1:0] backlogged_before_reg;
  reg [NUM_BEAMS-1:0] list_full_seen_reg;
  reg [NUM_BEAMS-1:0] turn_done_reg;

  genvar beam;
  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_reach
      if (NUM_CLASSES > FIRST_DRR) begin : g_drr
        assign list_full[beam] =
            &on_list[beam*NUM_CLASSES+FIRST_DRR+:NUM_CLASSES-FIRST_DRR];
      end else begin : g_strict
        assign list_full[beam] = 1'b0;
      end
    end
  endgenerate

  // Start from the second cycle after reset, when the registers sampled here are reset
  reg running_reg = 1'b0;
  always @(posedge clk) begin
    running_reg           <= rst_n;
    turn_before_reg       <= beam_turn;
    backlogged_before_reg <= backlogged;
    if (!running_reg) begin
      list_full_seen_reg <= {NUM_BEAMS{1'b0}};
      turn_done_reg      <= {NUM_BEAMS{1'b0}};
    end else begin
      list_full_seen_reg <= list_full_seen_reg | list_full;
      turn_done_reg      <= turn_done_reg | (turn_before_reg & backlogged_before_reg & ~beam_turn);
    end
  end

  // Show how far the service proof reaches: the watched queue served after a wait in
  // which every other beam was served
  wire [NUM_BEAMS-1:0] watched_mask = {{(NUM_BEAMS - 1) {1'b0}}, 1'b1} << watched_beam;
  wire [NUM_BEAMS-1:0] pop_beam_mask = {{(NUM_BEAMS - 1) {1'b0}}, pop_fire} <<
                                       pop_queue[QUEUE_W-1:CLASS_W];
  reg [NUM_BEAMS-1:0] served_while_waiting_reg;
  always @(posedge clk) begin
    if (!rst_n || !watched_free || watched_served) begin
      served_while_waiting_reg <= {NUM_BEAMS{1'b0}};
    end else begin
      served_while_waiting_reg <= served_while_waiting_reg | pop_beam_mask;
    end
  end

  generate
    if (CHECK_DEFICIT && NUM_CLASSES > FIRST_DRR) begin : g_list_cover
      always @(posedge clk) begin
        if (running_reg) begin
          cover (list_full != 0);
          cover (&list_full_seen_reg);
        end
      end
    end
    if (CHECK_DEFICIT) begin : g_turn_cover
      always @(posedge clk) begin
        if (running_reg) begin
          cover (&turn_done_reg);
        end
      end
    end
    if (CHECK_SERVICE) begin : g_service_cover
      always @(posedge clk) begin
        if (running_reg) begin
          cover (watched_served && wait_reg != 0 &&
                 (served_while_waiting_reg | watched_mask) == {NUM_BEAMS{1'b1}});
        end
      end
    end
  endgenerate

  // Check deficits as the host reads them, and service of the watched queue
  wire [CLASS_W-1:0] read_class = host_queue_reg[CLASS_W-1:0];
  wire [17:0] read_limit = {2'd0, quantum_top[host_queue_reg]} + MAX_PKT;
  wire [17:0] beam_limit = {2'd0, weight_top[host_queue_reg[BEAM_W-1:0]]} + MAX_PKT;
  always @(posedge clk) begin
    if (rst_n) begin
      if (CHECK_DEFICIT && host_rsp_valid && host_rsp_code == `MTM_RC_OK && host_op_reg == `MTM_OP_READ &&
          !host_beam_reg && host_field_reg == `MTM_FLD_SQ_DEFICIT && read_class >= 2) begin
        assert (host_rsp_data[63:17] == 0 && {1'b0, host_rsp_data[16:0]} < read_limit);
      end
      if (CHECK_DEFICIT && host_rsp_valid && host_rsp_code == `MTM_RC_OK && host_op_reg == `MTM_OP_READ &&
          host_beam_reg && host_field_reg == `MTM_FLD_SB_DEFICIT) begin
        assert (host_rsp_data[63:17] == 0 && {1'b0, host_rsp_data[16:0]} < beam_limit);
      end
      // Leave the pop, length and model checks to the deficit proofs, which keeps the
      // service proof small enough to decide at its depth
      if (CHECK_DEFICIT) begin
        if (pop_fire) begin
          assert (known_count[pop_queue] != 2'd0);
        end
        if (qe_length_fire) begin
          assert (known_count[qe_queue_reg] != 2'd2 || (pop_fire && pop_queue == qe_queue_reg));
        end
      end
      if (CHECK_SERVICE) begin
        assert (wait_reg < SERVICE_WAIT);
      end
      if (CHECK_DEFICIT) begin
        assert (pop_fill_reg <= MODEL_DEPTH);
      end
    end
  end

endmodule
