// Host register checker

`include "mtm_defs.vh"

module mtm_ctrl_sva (
    input wire clk,
    input wire rst_n,

    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [11:0] s_axil_araddr,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,

    input wire       irq,
    input wire [9:0] time_now,
    input wire       dp_stop,
    input wire       dp_rst,
    input wire [5:0] init_done_vec,
    input wire [1:0] idle_vec,

    input wire [ 3:0] host_req_table,
    input wire [ 3:0] host_req_op,
    input wire [ 7:0] host_req_field,
    input wire [15:0] host_req_index,
    input wire [63:0] host_req_data,
    input wire [ 5:0] host_req_valid_vec,
    input wire [ 5:0] host_req_ready_vec,

    input wire        commit_pulse,
    input wire        commit_pending_reg,

    input wire [11:0] irq_status_reg,
    input wire [11:0] irq_set,
    input wire [11:0] irq_clear,
    input wire [11:0] irq_enable_reg,
    input wire       idle_all_reg,
    input wire       resetting,
    input wire       ind_busy,
    input wire [5:0] ind_owner_reg,
    input wire       aw_held_reg,
    input wire       w_held_reg,
    input wire       b_valid_reg,
    input wire       ar_held_reg,
    input wire       r_valid_reg
);

  `include "mtm_sva.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (reset_window);

  // Hold payloads while stalled
  aw_held :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));

  w_held :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ));

  b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  ar_held :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata));

  host_req_held :
  assert property ((host_req_valid_vec & ~host_req_ready_vec) != 6'd0 |=> $stable(
      {
        host_req_valid_vec,
        host_req_table,
        host_req_op,
        host_req_field,
        host_req_index,
        host_req_data
      }
  ));

  // One access of each kind at a time, always OKAY
  one_write :
  assert property (b_valid_reg |-> !aw_held_reg && !w_held_reg);

  one_read :
  assert property (!(ar_held_reg && r_valid_reg));

  responses_okay :
  assert property ((s_axil_bvalid |-> s_axil_bresp == 2'b00) and
      (s_axil_rvalid |-> s_axil_rresp == 2'b00));

  // One owner at a time
  one_owner :
  assert property ((host_req_valid_vec & (host_req_valid_vec - 6'd1)) == 6'd0);

  // Soft reset pulse
  reset_pulse_single :
  assert property (dp_rst |=> !dp_rst);

  reset_pulse_stopped :
  assert property (dp_rst |-> dp_stop && $past(idle_all_reg));

  // Only a queue-state command may meet the pulse, and it has returned before the end
  reset_pulse_command :
  assert property (dp_rst |-> !ind_busy || ind_owner_reg == (6'd1 << `MTM_OWNER_QMAN));

  reset_ends_answered :
  assert property (resetting ##1 !resetting |-> !ind_busy);

  // Count from the pulse, which follows the last event that the bound of 33,000 cycles
  // is measured from
  bit pulse_seen;
  int unsigned reset_cycles;

  always @(posedge clk) begin
    if (!rst_n || !resetting) begin
      pulse_seen   <= 1'b0;
      reset_cycles <= 0;
    end else begin
      pulse_seen   <= pulse_seen || dp_rst;
      reset_cycles <= reset_cycles + (pulse_seen || dp_rst);
    end
  end

  reset_within_bound :
  assert property (reset_cycles < 33000);

  // Interrupt line and time base
  irq_follows_status :
  assert property (irq == $past(|(irq_status_reg & irq_enable_reg)));

  irq_set_wins :
  assert property (irq_status_reg == ($past(irq_status_reg) & ~$past(irq_clear) | $past(irq_set)));

  // Commit pulse
  commit_pulse_single :
  assert property (commit_pulse |=> !commit_pulse);

  commit_pulse_pending :
  assert property (commit_pulse |-> commit_pending_reg);

  time_steps_by_one :
  assert property (time_now == $past(time_now) || time_now == $past(time_now) + 10'd1);

endmodule

bind mtm_ctrl mtm_ctrl_sva u_mtm_ctrl_sva (.*);
