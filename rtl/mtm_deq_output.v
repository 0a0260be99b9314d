// Malaga-TM reader output

`include "mtm_defs.vh"

module mtm_deq_output #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W = `MTM_BEAM_W,
    parameter STAGE_W = 8,
    parameter DATA_W = `MTM_DATA_W,
    parameter EVENT_SLOTS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire dp_stop,

    input wire [`MTM_CHARGE_FREE_W-1:0] ch_free_count,
    input wire                          ev_free,

    input  wire                    out_has,
    input  wire                    out_marker,
    input  wire                    out_poison,
    input  wire [  `MTM_LEN_W-1:0] out_len_m1,
    input  wire [     QUEUE_W-1:0] out_queue,
    input  wire [`MTM_COLOR_W-1:0] out_color,
    input  wire                    out_aborted,
    input  wire [       STAGE_W:0] out_stage_end,
    output wire                    out_close,
    output wire                    out_started,
    output wire                    out_skip,

    input  wire [  STAGE_W:0] stage_wr,
    output wire               stage_rd_en,
    output wire [STAGE_W-1:0] stage_rd_addr,
    input  wire [ DATA_W-1:0] stage_rd_data,
    output wire [  STAGE_W:0] room_release,

    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [          DATA_W-1:0] m_axis_tdata,
    output wire [     `MTM_KEEP_W-1:0] m_axis_tkeep,
    output wire                        m_axis_tlast,
    output wire [    `MTM_TDEST_W-1:0] m_axis_tdest,
    output wire [`MTM_TUSER_OUT_W-1:0] m_axis_tuser,

    output wire              ob_valid,
    output wire [BEAM_W-1:0] ob_beam,
    output wire [       4:0] ob_bytes,

    output wire                  sc_valid,
    output wire [    BEAM_W-1:0] sc_beam,
    output wire [`MTM_LEN_W-1:0] sc_length,
    output wire [`MTM_LEN_W-1:0] sc_sent,

    output wire                   ev_valid,
    output wire [  `MTM_EV_W-1:0] ev_kind,
    output wire [`MTM_DROP_W-1:0] ev_reason,
    output wire [    QUEUE_W-1:0] ev_queue,
    output wire [            1:0] ev_color,
    output wire [ `MTM_LEN_W-1:0] ev_length
);

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam KEEP_W = `MTM_KEEP_W;
  localparam BEATS_W = LEN_W - 4;

  localparam CHARGE_COUNT_W = $clog2(`MTM_CHARGE_SLOTS + 1);
  localparam EVENT_COUNT_W = $clog2(EVENT_SLOTS + 1);
  localparam [CHARGE_COUNT_W-1:0] CHARGE_SLOTS = `MTM_CHARGE_SLOTS;
  localparam [EVENT_COUNT_W-1:0] EVENT_SLOT_COUNT = EVENT_SLOTS;

  wire [BEAM_W-1:0] out_beam = out_queue[QUEUE_W-1:CLASS_W];

  reg [BEATS_W-1:0] out_beat_reg;
  reg out_started_reg;
  reg [STAGE_W:0] stage_rd_reg;
  reg stage_fetched_reg;
  reg [STAGE_W:0] room_release_reg;

  reg o2_valid_reg;
  reg o2_last_reg;
  reg o2_error_reg;
  reg [DATA_W-1:0] o2_data_reg;
  reg [KEEP_W-1:0] o2_keep_reg;
  reg [QUEUE_W-1:0] o2_queue_reg;
  reg [`MTM_COLOR_W-1:0] o2_color_reg;
  reg o2_close_reg;
  reg o2_drop_reg;
  reg [LEN_W-1:0] o2_length_reg;
  reg [LEN_W-1:0] o2_sent_m1_reg;

  wire out_is_last = (out_beat_reg == out_len_m1[LEN_W-1:4]);

  // Every beat before the last is full, so the bytes sent up to and with this beat,
  // less one, need no adder
  wire [LEN_W-1:0] out_sent_m1 = out_is_last ? out_len_m1 : {out_beat_reg, 4'hF};
  wire out_avail = stage_fetched_reg;
  wire out_advance = !o2_valid_reg || m_axis_tready;
  wire o2_fire = o2_valid_reg && m_axis_tready;
  wire o2_close_fire = o2_fire && o2_close_reg;
  wire out_normal = out_has && !out_marker;

  // Start a copy only with a charge slot in the shaper and an event slot in the statistics
  // unit, so that neither ever meets a full FIFO. A close without bytes needs an event slot.
  reg [CHARGE_COUNT_W-1:0] charge_free_reg;
  reg [EVENT_COUNT_W-1:0] event_free_reg;
  wire charge_ok = (charge_free_reg != {CHARGE_COUNT_W{1'b0}});
  wire event_ok = (event_free_reg != {EVENT_COUNT_W{1'b0}});
  wire start_ok = out_started_reg || (charge_ok && event_ok);

  wire act_data = out_advance && out_normal && !out_aborted && !dp_stop && out_avail && start_ok;
  wire act_error = out_advance && out_normal && out_started_reg && (out_aborted || dp_stop);
  wire act_quiet = out_has && !dp_stop && !(o2_valid_reg && o2_close_reg) &&
      (!out_normal || (out_aborted && !out_started_reg)) && event_ok;
  wire first_beat = act_data && !out_started_reg;
  wire close = (act_data && out_is_last) || act_error || act_quiet;
  wire skip = (act_error || act_quiet) && out_normal && out_aborted;

  assign out_close    = close;
  assign out_started  = out_started_reg;
  assign out_skip     = skip;
  assign room_release = room_release_reg;

  // Fetch one beat ahead. A word is read only after its write, and a skip reads again
  // at the stage end.
  wire [STAGE_W:0] stage_rd_step = stage_rd_reg + 1'b1;
  wire here_written = (stage_wr != stage_rd_reg);
  wire step_written = (stage_wr != stage_rd_step);

  assign stage_rd_en   = act_data ? step_written : (!stage_fetched_reg && here_written);
  assign stage_rd_addr = act_data ? stage_rd_step[STAGE_W-1:0] : stage_rd_reg[STAGE_W-1:0];

  always @(posedge clk) begin
    if (clear || skip) begin
      stage_fetched_reg <= 1'b0;
    end else begin
      stage_fetched_reg <= stage_rd_en || (stage_fetched_reg && !act_data);
    end
  end

  // Count free charge slots. The shaper empties its slots on dp_rst, so start again with it.
  wire [CHARGE_COUNT_W-1:0] charge_returned = {
    {(CHARGE_COUNT_W - `MTM_CHARGE_FREE_W) {1'b0}}, ch_free_count
  };

  always @(posedge clk) begin
    if (clear) begin
      charge_free_reg <= CHARGE_SLOTS;
    end else begin
      charge_free_reg <= charge_free_reg - {{(CHARGE_COUNT_W - 1) {1'b0}}, first_beat} +
          charge_returned;
    end
  end

  // Count free event slots. The statistics unit keeps its FIFOs through dp_rst, so only
  // rst_n starts the count again. A copy cut short by dp_stop gives no event and hands its
  // slot back at once.
  wire event_take = first_beat || act_quiet;
  wire event_back = act_error && !out_aborted;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_free_reg <= EVENT_SLOT_COUNT;
    end else begin
      event_free_reg <= event_free_reg - {{(EVENT_COUNT_W - 1) {1'b0}}, event_take} +
          {{(EVENT_COUNT_W - 1) {1'b0}}, event_back} + {{(EVENT_COUNT_W - 1) {1'b0}}, ev_free};
    end
  end

  // Keep lanes of the last beat
  reg [KEEP_W-1:0] last_keep;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < KEEP_W; lane = lane + 1) begin
      last_keep[lane] = (lane <= out_len_m1[3:0]);
    end
  end

  // Staging read pointer and the room it gives back. The gap to the stage end is
  // subtracted beside the choice of step, not after it.
  wire [STAGE_W:0] skip_gap = out_stage_end - stage_rd_reg;

  always @(posedge clk) begin
    if (clear) begin
      stage_rd_reg     <= {(STAGE_W + 1) {1'b0}};
      room_release_reg <= {(STAGE_W + 1) {1'b0}};
    end else if (act_data) begin
      stage_rd_reg     <= stage_rd_reg + 1'b1;
      room_release_reg <= {{STAGE_W{1'b0}}, 1'b1};
    end else if (skip) begin
      stage_rd_reg     <= out_stage_end;
      room_release_reg <= skip_gap;
    end else begin
      room_release_reg <= {(STAGE_W + 1) {1'b0}};
    end
  end

  // Output progress within the current copy
  always @(posedge clk) begin
    if (clear) begin
      out_beat_reg    <= {BEATS_W{1'b0}};
      out_started_reg <= 1'b0;
    end else if (close) begin
      out_beat_reg    <= {BEATS_W{1'b0}};
      out_started_reg <= 1'b0;
    end else if (act_data) begin
      out_beat_reg    <= out_beat_reg + 1'b1;
      out_started_reg <= 1'b1;
    end
  end

  // Output beat register
  always @(posedge clk) begin
    if (clear) begin
      o2_valid_reg <= 1'b0;
    end else if (act_data || act_error) begin
      o2_valid_reg <= 1'b1;
    end else if (m_axis_tready) begin
      o2_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (act_data || act_error) begin
      o2_last_reg <= out_is_last || act_error;
      o2_error_reg <= act_error;
      o2_keep_reg <= (out_is_last && !act_error) ? last_keep : {KEEP_W{1'b1}};
      o2_queue_reg <= out_queue;
      o2_color_reg <= out_color;
      o2_close_reg <= close;
      o2_drop_reg <= act_error && out_aborted;
      o2_length_reg <= out_len_m1 + 1'b1;
      o2_sent_m1_reg <= out_sent_m1;
    end
    if (act_data) begin
      o2_data_reg <= stage_rd_data;
    end
  end

  assign m_axis_tvalid = o2_valid_reg;
  assign m_axis_tdata  = o2_data_reg;
  assign m_axis_tkeep  = o2_keep_reg;
  assign m_axis_tlast  = o2_last_reg;
  assign m_axis_tdest  = {{(`MTM_TDEST_W - BEAM_W) {1'b0}}, o2_queue_reg[QUEUE_W-1:CLASS_W]};
  assign m_axis_tuser  = {{(8 - QUEUE_W) {1'b0}}, o2_queue_reg, o2_color_reg, o2_error_reg};

  // Bytes of the beat on the port, from the low bits of the bytes sent
  wire [4:0] o2_bytes = {1'b0, o2_sent_m1_reg[3:0]} + 1'b1;

  // Beat and copy events
  reg ob_valid_reg;
  reg [BEAM_W-1:0] ob_beam_reg;
  reg [4:0] ob_bytes_reg;
  reg sc_valid_reg;
  reg [BEAM_W-1:0] sc_beam_reg;
  reg [LEN_W-1:0] sc_length_reg;
  reg [LEN_W-1:0] sc_sent_reg;
  reg sent_valid_reg;
  reg drop_valid_reg;
  reg [`MTM_DROP_W-1:0] drop_reason_reg;
  reg [QUEUE_W-1:0] ev_queue_reg;
  reg [`MTM_COLOR_W-1:0] ev_color_reg;

  always @(posedge clk) begin
    if (clear) begin
      ob_valid_reg   <= 1'b0;
      sc_valid_reg   <= 1'b0;
      sent_valid_reg <= 1'b0;
      drop_valid_reg <= 1'b0;
    end else begin
      ob_valid_reg   <= o2_fire;
      sc_valid_reg   <= o2_close_fire || act_quiet;
      sent_valid_reg <= o2_close_fire && !o2_error_reg;
      drop_valid_reg <= (o2_close_fire && o2_drop_reg) || act_quiet;
    end
  end

  always @(posedge clk) begin
    ob_beam_reg  <= o2_queue_reg[QUEUE_W-1:CLASS_W];
    ob_bytes_reg <= o2_bytes;
    if (act_quiet) begin
      sc_beam_reg     <= out_beam;
      sc_length_reg   <= out_len_m1 + 1'b1;
      sc_sent_reg     <= {LEN_W{1'b0}};
      drop_reason_reg <= (out_marker && !out_poison) ? `MTM_DROP_AGE : `MTM_DROP_ERROR;
      ev_queue_reg    <= out_queue;
      ev_color_reg    <= out_color;
    end else begin
      sc_beam_reg     <= o2_queue_reg[QUEUE_W-1:CLASS_W];
      sc_length_reg   <= o2_length_reg;
      sc_sent_reg     <= o2_sent_m1_reg + 1'b1;
      drop_reason_reg <= `MTM_DROP_ERROR;
      ev_queue_reg    <= o2_queue_reg;
      ev_color_reg    <= o2_color_reg;
    end
  end

  assign ob_valid  = ob_valid_reg;
  assign ob_beam   = ob_beam_reg;
  assign ob_bytes  = ob_bytes_reg;
  assign sc_valid  = sc_valid_reg;
  assign sc_beam   = sc_beam_reg;
  assign sc_length = sc_length_reg;
  assign sc_sent   = sc_sent_reg;

  // Statistics event of each closed copy
  assign ev_valid  = sent_valid_reg || drop_valid_reg;
  assign ev_kind   = sent_valid_reg ? `MTM_EV_SENT : `MTM_EV_DROP;
  assign ev_reason = drop_reason_reg;
  assign ev_queue  = ev_queue_reg;
  assign ev_color  = ev_color_reg;
  assign ev_length = sc_length_reg;

endmodule
