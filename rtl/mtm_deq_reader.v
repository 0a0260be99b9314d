// Malaga-TM reader chain walker

`include "mtm_defs.vh"

module mtm_deq_reader #(
    parameter BUF_W   = `MTM_BUF_W,
    parameter BEATS_W = 10,
    parameter ROOM_W  = 9
) (
    input wire       clk,
    input wire       clear,
    input wire       dp_stop,
    input wire [8:0] cfg_buffer_base,

    input  wire               take_walk,
    input  wire [  BUF_W-1:0] take_head,
    input  wire [BEATS_W-1:0] take_beats_m1,
    output wire               walk_active,

    input  wire             track_free,
    output wire             burst_load,
    output wire [      3:0] burst_beats_m1,
    output wire             burst_last,
    output wire             abort_push,
    output wire             tail_set,
    output wire [BUF_W-1:0] tail_buffer,
    output wire             link_error,

    input wire [ROOM_W-1:0] room_release,
    input wire              discard_release,

    output wire             nb_req_valid,
    input  wire             nb_req_ready,
    output wire [BUF_W-1:0] nb_req_buffer,
    input  wire             nb_rsp_valid,
    input  wire [BUF_W-1:0] nb_rsp_next,
    input  wire             nb_rsp_error,
    output wire             nb_busy,

    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [`MTM_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen
);

  localparam [ROOM_W-1:0] ROOM_FULL = 1 << (ROOM_W - 1);
  localparam PIECE_LSB = 4;

  reg walk_active_reg;
  reg walk_abort_reg;
  reg [BUF_W-1:0] cur_buf_reg;
  reg cur_valid_reg;
  reg [BUF_W-1:0] next_buf_reg;
  reg next_valid_reg;
  reg link_asked_reg;
  reg [BEATS_W-1:0] beats_left_m1_reg;
  reg nb_req_valid_reg;
  reg [BUF_W-1:0] nb_req_buffer_reg;
  reg nb_wait_reg;
  reg ar_valid_reg;
  reg [7:0] ar_len_reg;
  reg [BUF_W-1:0] ar_buffer_reg;
  reg [ROOM_W-1:0] room_free_reg;

  // Size the next burst from the beats left less one
  wire last = (beats_left_m1_reg[BEATS_W-1:PIECE_LSB] == {(BEATS_W - PIECE_LSB) {1'b0}});
  wire [3:0] beats_m1 = last ? beats_left_m1_reg[3:0] : 4'd15;
  wire [4:0] burst_room = {1'b0, beats_m1} + 1'b1;
  wire room_ok = (room_free_reg >= {{(ROOM_W - 5) {1'b0}}, burst_room});

  wire ar_free = !ar_valid_reg || m_axi_arready;
  assign nb_busy = nb_req_valid_reg || nb_wait_reg;
  wire nb_rsp_take = nb_rsp_valid && nb_wait_reg;

  wire ar_load = walk_active_reg && !walk_abort_reg && cur_valid_reg && ar_free && track_free &&
      room_ok && !dp_stop;
  wire abort_now = walk_active_reg && walk_abort_reg && track_free;
  wire link_ask = walk_active_reg && !walk_abort_reg && cur_valid_reg && !link_asked_reg &&
      !last && !nb_busy && !dp_stop;

  assign walk_active    = walk_active_reg;
  assign burst_load     = ar_load;
  assign burst_beats_m1 = beats_m1;
  assign burst_last     = last;
  assign abort_push     = abort_now;
  assign tail_set       = ar_load && last;
  assign tail_buffer    = cur_buf_reg;
  assign link_error     = nb_rsp_take && nb_rsp_error && walk_active_reg;

  // Walk the chain of the current copy
  always @(posedge clk) begin
    if (clear) begin
      walk_active_reg <= 1'b0;
      walk_abort_reg  <= 1'b0;
      cur_valid_reg   <= 1'b0;
      next_valid_reg  <= 1'b0;
      link_asked_reg  <= 1'b0;
    end else begin
      if (take_walk) begin
        walk_active_reg <= 1'b1;
        walk_abort_reg  <= 1'b0;
        cur_valid_reg   <= 1'b1;
        next_valid_reg  <= 1'b0;
        link_asked_reg  <= 1'b0;
      end else if (abort_now) begin
        walk_active_reg <= 1'b0;
        walk_abort_reg  <= 1'b0;
        cur_valid_reg   <= 1'b0;
        next_valid_reg  <= 1'b0;
      end else begin
        if (ar_load) begin
          if (last) begin
            walk_active_reg <= 1'b0;
            cur_valid_reg   <= 1'b0;
          end else if (next_valid_reg) begin
            next_valid_reg <= 1'b0;
            link_asked_reg <= 1'b0;
          end else if (nb_rsp_take && !nb_rsp_error) begin
            link_asked_reg <= 1'b0;
          end else begin
            cur_valid_reg  <= 1'b0;
            link_asked_reg <= 1'b0;
          end
        end else if (nb_rsp_take && !nb_rsp_error) begin
          if (cur_valid_reg) begin
            next_valid_reg <= 1'b1;
          end else begin
            cur_valid_reg  <= 1'b1;
            link_asked_reg <= 1'b0;
          end
        end
        if (link_ask) begin
          link_asked_reg <= 1'b1;
        end
        if (link_error) begin
          walk_abort_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take_walk) begin
      cur_buf_reg       <= take_head;
      beats_left_m1_reg <= take_beats_m1;
    end else begin
      if (ar_load) begin
        beats_left_m1_reg[BEATS_W-1:PIECE_LSB] <= beats_left_m1_reg[BEATS_W-1:PIECE_LSB] - 1'b1;
        if (next_valid_reg) begin
          cur_buf_reg <= next_buf_reg;
        end else if (nb_rsp_take) begin
          cur_buf_reg <= nb_rsp_next;
        end
      end else if (nb_rsp_take && !cur_valid_reg) begin
        cur_buf_reg <= nb_rsp_next;
      end
      if (nb_rsp_take && cur_valid_reg && !ar_load) begin
        next_buf_reg <= nb_rsp_next;
      end
    end
  end

  // Next-buffer reads, one in flight
  always @(posedge clk) begin
    if (clear) begin
      nb_req_valid_reg <= 1'b0;
      nb_wait_reg      <= 1'b0;
    end else begin
      if (link_ask) begin
        nb_req_valid_reg <= 1'b1;
      end else if (nb_req_ready) begin
        nb_req_valid_reg <= 1'b0;
      end
      if (nb_req_valid_reg && nb_req_ready) begin
        nb_wait_reg <= 1'b1;
      end else if (nb_rsp_valid) begin
        nb_wait_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (link_ask) begin
      nb_req_buffer_reg <= cur_buf_reg;
    end
  end

  assign nb_req_valid  = nb_req_valid_reg;
  assign nb_req_buffer = nb_req_buffer_reg;

  // Read address channel
  always @(posedge clk) begin
    if (clear) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_load) begin
      ar_valid_reg <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_len_reg    <= {4'd0, beats_m1};
      ar_buffer_reg <= cur_buf_reg;
    end
  end

  wire [22:0] ar_offset = {{(15 - BUF_W) {1'b0}}, ar_buffer_reg, 8'h00};

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_araddr  = {cfg_buffer_base, ar_offset};
  assign m_axi_arlen   = ar_len_reg;

  // Staging room in beats. A burst reserves its beats when its AR is loaded. Beats
  // that the output has passed and R beats that were discarded come back a cycle
  // late, from registers, which only holds a burst back for that cycle.
  always @(posedge clk) begin
    if (clear) begin
      room_free_reg <= ROOM_FULL;
    end else begin
      room_free_reg <= room_free_reg + room_release +
          {{(ROOM_W - 1) {1'b0}}, discard_release} -
          (ar_load ? {{(ROOM_W - 5) {1'b0}}, burst_room} : {ROOM_W{1'b0}});
    end
  end

endmodule
