// Queue order checker

module mtm_qman_formal_sva #(
    parameter QUEUE_W = 8,
    parameter REC_W   = 14
) (
    input wire               clk,
    input wire               rst_n,
    input wire               dp_rst,
    input wire               eq_valid,
    input wire               eq_ready,
    input wire [QUEUE_W-1:0] eq_queue,
    input wire [  REC_W-1:0] eq_record,
    input wire               pc_valid,
    input wire               pc_ready,
    input wire [QUEUE_W-1:0] pc_queue,
    input wire [  REC_W-1:0] pc_record,
    input wire               qd_valid,
    input wire               qd_ready,
    input wire [QUEUE_W-1:0] qd_queue,
    input wire [  REC_W-1:0] qd_record
);

  `include "mtm_sva.vh"

  localparam NUM_QUEUES = 1 << QUEUE_W;

  wire eq_fire = eq_valid && eq_ready;
  wire pc_fire = pc_valid && pc_ready;
  wire qd_fire = qd_valid && qd_ready;
  wire [QUEUE_W+REC_W-1:0] eq_key = {eq_queue, eq_record};
  wire [QUEUE_W+REC_W-1:0] pc_key = {pc_queue, pc_record};
  wire [QUEUE_W+REC_W-1:0] qd_key = {qd_queue, qd_record};

  // Number every copy in arrival order within its queue, and keep the last number popped
  longint arrival[bit [QUEUE_W+REC_W-1:0]];
  longint arrivals[NUM_QUEUES];
  longint last_pop[NUM_QUEUES];

  // Judge each pop and drop before the tables change, and check the verdict a cycle later
  reg pop_seen_reg;
  reg pop_ok_reg;
  reg drop_seen_reg;
  reg drop_ok_reg;
  longint pops_checked = 0;

  always @(posedge clk) begin
    if (pc_fire) pops_checked++;
    pop_seen_reg  <= pc_fire;
    pop_ok_reg    <= arrival.exists(pc_key) && arrival[pc_key] > last_pop[pc_queue];
    drop_seen_reg <= qd_fire;
    drop_ok_reg   <= arrival.exists(qd_key);
    if (!rst_n || dp_rst) begin
      arrival.delete();
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        arrivals[queue] = 0;
        last_pop[queue] = -1;
      end
    end else begin
      if (pc_fire && arrival.exists(pc_key)) begin
        last_pop[pc_queue] = arrival[pc_key];
        arrival.delete(pc_key);
      end
      if (qd_fire && arrival.exists(qd_key)) begin
        arrival.delete(qd_key);
      end
      if (eq_fire) begin
        arrival[eq_key] = arrivals[eq_queue];
        arrivals[eq_queue]++;
      end
    end
  end

  // Check that every popped copy was queued, leaves once and follows the copies popped before it
  pop_in_arrival_order :
  assert property (@(posedge clk) disable iff (reset_window || dp_rst) pop_seen_reg |-> pop_ok_reg);

  drop_of_queued_copy :
  assert property (@(posedge clk) disable iff (reset_window || dp_rst)
      drop_seen_reg |-> drop_ok_reg);

  final $display("mtm_qman_formal_sva: %0d pops checked for order", pops_checked);

endmodule

bind mtm_qman mtm_qman_formal_sva #(
    .QUEUE_W(QUEUE_W),
    .REC_W  (REC_W)
) u_mtm_qman_formal_sva (.*);
