// Scheduler deficit and service checker

`include "mtm_defs.vh"

module mtm_sched_formal_sva #(
    parameter QUEUE_W = 8,
    parameter BEAM_W  = 5
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   dp_rst,
    input wire                   init_done,
    input wire [(1<<BEAM_W)-1:0] xoff,
    input wire [(1<<QUEUE_W)-1:0] sh_queue_ok,
    input wire [(1<<BEAM_W)-1:0] sh_cir_ok,
    input wire                   sh_link_ok,
    input wire                   qq_valid,
    input wire [    QUEUE_W-1:0] qq_queue,
    input wire [(1<<BEAM_W)*14-1:0] unfinished_reg,
    input wire                   pop_valid,
    input wire                   pop_ready,
    input wire [    QUEUE_W-1:0] pop_queue,
    input wire                   qe_valid,
    input wire                   qe_ready,
    input wire [    QUEUE_W-1:0] qe_queue,
    input wire [            1:0] qe_kind,
    input wire [           13:0] qe_length,
    input wire                   qe_length_valid,
    input wire                   fq_block_valid,
    input wire                   fq_block_ready,
    input wire [    QUEUE_W-1:0] fq_block_queue,
    input wire                   fq_resume_valid,
    input wire                   fq_resume_ready,
    input wire [    QUEUE_W-1:0] fq_resume_queue,
    input wire                   sc_valid,
    input wire [     BEAM_W-1:0] sc_beam,
    input wire                   host_req_valid,
    input wire                   host_req_ready,
    input wire [            3:0] host_req_table,
    input wire [            3:0] host_req_op,
    input wire [            7:0] host_req_field,
    input wire [           15:0] host_req_index,
    input wire [           63:0] host_req_data,
    input wire                   host_rsp_valid,
    input wire [            3:0] host_rsp_code,
    input wire [           63:0] host_rsp_data
);

  `include "mtm_sva.vh"

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam NUM_QUEUES = 1 << QUEUE_W;
  localparam NUM_BEAMS = 1 << BEAM_W;

  // The service bound of the specification: one decision slot of 6 cycles for every beam
  // and one more, and 16 cycles for the answer to an earlier pop
  localparam SERVICE_WAIT = 6 * (NUM_BEAMS + 1) + 16;

  reg dp_rst_seen;
  always @(posedge clk) dp_rst_seen <= dp_rst;
  wire in_reset = reset_window || dp_rst || dp_rst_seen;

  wire host_fire = host_req_valid && host_req_ready;
  wire pop_fire = pop_valid && pop_ready;
  wire qe_fire = qe_valid && qe_ready;
  wire [BEAM_W-1:0] pop_beam = pop_queue[QUEUE_W-1:CLASS_W];
  wire [BEAM_W-1:0] qe_beam = qe_queue[QUEUE_W-1:CLASS_W];

  // Remember the request that each host response answers, and the largest quantum of each queue
  integer quantum_top[NUM_QUEUES];
  reg read_deficit_reg;
  reg [QUEUE_W-1:0] read_queue_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) quantum_top[queue] <= 1500;
      read_deficit_reg <= 1'b0;
    end else if (host_fire && host_req_table == `MTM_TBL_SCHED_QUEUE &&
                 host_req_index < NUM_QUEUES) begin
      read_deficit_reg <= host_req_op == `MTM_OP_READ && host_req_field == `MTM_FLD_SQ_DEFICIT;
      read_queue_reg   <= host_req_index[QUEUE_W-1:0];
      if (host_req_op == `MTM_OP_WRITE && host_req_field == `MTM_FLD_SQ_QUANTUM &&
          host_req_data[15:0] > quantum_top[host_req_index[QUEUE_W-1:0]]) begin
        quantum_top[host_req_index[QUEUE_W-1:0]] <= host_req_data[15:0];
      end
    end else if (host_fire) begin
      read_deficit_reg <= 1'b0;
    end
  end

  wire read_drr = read_queue_reg[CLASS_W-1:0] >= 2;
  wire deficit_in_range = host_rsp_data[63:17] == 0 &&
      int'(host_rsp_data[16:0]) < quantum_top[read_queue_reg] + `MTM_MAX_PKT;

  // Follow the lengths the scheduler knows of each queue, and the quarantined queues
  int lengths[NUM_QUEUES][$];
  bit blocked[NUM_QUEUES];
  bit quarantined[NUM_QUEUES];
  integer wait_count[NUM_BEAMS];
  reg served_in_time_reg;
  integer wait_most = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) quarantined[queue] = 1'b0;
    end else if (qq_valid) begin
      quarantined[qq_queue] = 1'b1;
    end
    if (in_reset) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        lengths[queue].delete();
        blocked[queue] = 1'b0;
      end
      for (int beam = 0; beam < NUM_BEAMS; beam++) wait_count[beam] = 0;
      served_in_time_reg <= 1'b1;
    end else begin
      // Count the cycles in which every condition of the bound holds for a class 0 queue
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        int queue;
        bit servable;
        queue = beam << CLASS_W;
        servable = init_done && lengths[queue].size() != 0 && !blocked[queue] &&
            !quarantined[queue] && !xoff[beam] && sh_queue_ok[queue] && sh_link_ok &&
            sh_cir_ok[beam] && pop_ready &&
            int'(unfinished_reg[beam*14+:14]) + lengths[queue][0] <= `MTM_MAX_PKT;
        if (!servable || (pop_valid && pop_queue == queue)) begin
          wait_count[beam] = 0;
        end else begin
          wait_count[beam]++;
        end
      end

      if (qe_fire) begin
        if (qe_kind == `MTM_QEV_POP_MISS) begin
          lengths[qe_queue].delete();
        end else if (qe_length_valid) begin
          lengths[qe_queue].push_back(int'(qe_length));
        end
      end
      if (pop_fire && lengths[pop_queue].size() != 0) begin
        void'(lengths[pop_queue].pop_front());
      end
      if (fq_block_valid && fq_block_ready) begin
        blocked[fq_block_queue] = 1'b1;
      end
      if (fq_resume_valid && fq_resume_ready) begin
        blocked[fq_resume_queue] = 1'b0;
        lengths[fq_resume_queue].delete();
      end

      served_in_time_reg <= 1'b1;
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        if (wait_count[beam] >= SERVICE_WAIT) served_in_time_reg <= 1'b0;
        if (wait_count[beam] > wait_most) wait_most = wait_count[beam];
      end
    end
  end


  // Check deficits as the host reads them, and service of every class 0 queue
  deficit_read_in_range :
  assert property (@(posedge clk) disable iff (reset_window)
      host_rsp_valid && host_rsp_code == `MTM_RC_OK && read_deficit_reg && read_drr |->
      deficit_in_range);

  class_zero_served :
  assert property (@(posedge clk) disable iff (in_reset) init_done |-> served_in_time_reg);

  final $display("mtm_sched_formal_sva: longest class 0 wait %0d cycles", wait_most);

endmodule

bind mtm_sched mtm_sched_formal_sva #(
    .QUEUE_W(QUEUE_W),
    .BEAM_W (BEAM_W)
) u_mtm_sched_formal_sva (
    .*,
    .unfinished_reg(u_beam.unfinished_reg)
);
