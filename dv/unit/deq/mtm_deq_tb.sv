// Reader testbench

`timescale 1ns / 1ps

`include "mtm_defs.vh"

module mtm_deq_tb;

  localparam QUEUE_W = 8;
  localparam BEAM_W = 5;
  localparam BUF_W = 15;
  localparam REC_W = 14;
  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam LEN_W = 14;
  localparam TIME_W = 10;
  localparam MAX_COPIES = 20000;

  localparam KIND_NORMAL = 0;
  localparam KIND_AGE = 1;
  localparam KIND_RECORD_ERROR = 2;
  localparam KIND_READ_ERROR = 3;
  localparam KIND_LINK_ERROR = 4;

  localparam MODE_FUNCTION = 0;
  localparam MODE_RESET = 1;
  localparam MODE_RATE = 2;
  localparam MODE_BURST = 3;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg rst_n;
  reg dp_rst;
  reg dp_stop;
  wire idle;
  reg [8:0] cfg_buffer_base;
  reg [TIME_W-1:0] cfg_age_limit;
  reg [TIME_W-1:0] time_now;

  reg pc_valid;
  wire pc_ready;
  reg [QUEUE_W-1:0] pc_queue;
  reg [REC_W-1:0] pc_record;
  reg [LEN_W-1:0] pc_length;

  wire rr_req_valid;
  reg rr_req_ready;
  wire [REC_W-1:0] rr_req_record;
  reg rr_rsp_valid;
  reg [BUF_W-1:0] rr_rsp_head;
  reg [LEN_W-1:0] rr_rsp_length;
  reg [TIME_W-1:0] rr_rsp_time;
  reg rr_rsp_aged;
  reg [1:0] rr_rsp_color;
  reg rr_rsp_error;

  wire dd_valid;
  reg dd_ready;
  wire [REC_W-1:0] dd_record;
  wire [QUEUE_W-1:0] dd_queue;
  wire [BUF_W-1:0] dd_tail;
  wire dd_tail_valid;
  wire dd_poison;

  wire nb_req_valid;
  reg nb_req_ready;
  wire [BUF_W-1:0] nb_req_buffer;
  reg nb_rsp_valid;
  reg [BUF_W-1:0] nb_rsp_next;
  reg nb_rsp_error;

  wire m_axi_arvalid;
  reg m_axi_arready;
  wire [3:0] m_axi_arid;
  wire [31:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  reg m_axi_rvalid;
  wire m_axi_rready;
  reg [3:0] m_axi_rid;
  reg [127:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;

  wire m_axis_tvalid;
  reg m_axis_tready;
  wire [127:0] m_axis_tdata;
  wire [15:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire [4:0] m_axis_tdest;
  wire [10:0] m_axis_tuser;

  wire ob_valid;
  wire [BEAM_W-1:0] ob_beam;
  wire [4:0] ob_bytes;
  wire sc_valid;
  wire [BEAM_W-1:0] sc_beam;
  wire [LEN_W-1:0] sc_length;
  wire [LEN_W-1:0] sc_sent;
  wire ev_valid;
  wire [2:0] ev_kind;
  wire [2:0] ev_reason;
  wire [QUEUE_W-1:0] ev_queue;
  wire [1:0] ev_color;
  wire [LEN_W-1:0] ev_length;
  reg ev_free;
  reg [1:0] ch_free_count;
  wire sent_valid = ev_valid && (ev_kind == `MTM_EV_SENT);
  wire drop_valid = ev_valid && (ev_kind == `MTM_EV_DROP);
  wire [2:0] drop_reason = ev_reason;
  wire [LEN_W-1:0] sent_length = ev_length;

  mtm_deq #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .BUF_W  (BUF_W),
      .REC_W  (REC_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst         (dp_rst),
      .dp_stop        (dp_stop),
      .idle           (idle),
      .cfg_buffer_base(cfg_buffer_base),
      .cfg_age_limit  (cfg_age_limit),
      .time_now       (time_now),
      .pc_valid       (pc_valid),
      .pc_ready       (pc_ready),
      .pc_queue       (pc_queue),
      .pc_record      (pc_record),
      .pc_length      (pc_length),
      .rr_req_valid   (rr_req_valid),
      .rr_req_ready   (rr_req_ready),
      .rr_req_record  (rr_req_record),
      .rr_rsp_valid   (rr_rsp_valid),
      .rr_rsp_head    (rr_rsp_head),
      .rr_rsp_length  (rr_rsp_length),
      .rr_rsp_time    (rr_rsp_time),
      .rr_rsp_aged    (rr_rsp_aged),
      .rr_rsp_color   (rr_rsp_color),
      .rr_rsp_error   (rr_rsp_error),
      .dd_valid       (dd_valid),
      .dd_ready       (dd_ready),
      .dd_record      (dd_record),
      .dd_queue       (dd_queue),
      .dd_length      (),
      .dd_tail        (dd_tail),
      .dd_tail_valid  (dd_tail_valid),
      .dd_poison      (dd_poison),
      .nb_req_valid   (nb_req_valid),
      .nb_req_ready   (nb_req_ready),
      .nb_req_buffer  (nb_req_buffer),
      .nb_rsp_valid   (nb_rsp_valid),
      .nb_rsp_next    (nb_rsp_next),
      .nb_rsp_error   (nb_rsp_error),
      .read_error_valid(),
      .read_error_ram  (),
      .read_error_index(),
      .read_error_queue(),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tdest   (m_axis_tdest),
      .m_axis_tuser   (m_axis_tuser),
      .ob_valid       (ob_valid),
      .ob_beam        (ob_beam),
      .ob_bytes       (ob_bytes),
      .sc_valid       (sc_valid),
      .sc_beam        (sc_beam),
      .sc_length      (sc_length),
      .sc_sent        (sc_sent),
      .ch_free_count  (ch_free_count),
      .ev_valid       (ev_valid),
      .ev_kind        (ev_kind),
      .ev_reason      (ev_reason),
      .ev_queue       (ev_queue),
      .ev_color       (ev_color),
      .ev_length      (ev_length),
      .ev_free        (ev_free)
  );

  // Test settings
  integer mode;
  integer rate_size;
  integer errors = 0;
  integer cycle = 0;
  integer watchdog_limit;

  integer pc_percent;
  integer rr_ready_percent;
  integer nb_ready_percent;
  integer ar_ready_percent;
  integer dd_ready_percent;
  integer tready_percent;
  integer memory_latency_min;
  integer memory_latency_max;
  integer record_latency_max;
  integer link_latency_max;
  integer exact_stalls;

  // Copies, records and chains
  integer copy_queue[0:MAX_COPIES-1];
  integer copy_record[0:MAX_COPIES-1];
  integer copy_length[0:MAX_COPIES-1];
  integer copy_kind[0:MAX_COPIES-1];
  integer copy_color[0:MAX_COPIES-1];
  integer copy_aged_bit[0:MAX_COPIES-1];
  integer copy_error_at[0:MAX_COPIES-1];
  integer copy_chain_base[0:MAX_COPIES-1];
  integer copy_buffers[0:MAX_COPIES-1];
  integer copy_beats_out[0:MAX_COPIES-1];
  integer copy_bursts[0:MAX_COPIES-1];
  integer copy_next_link[0:MAX_COPIES-1];
  integer chain_buffer[$];
  integer buffer_copy[int];
  integer buffer_position[int];
  integer read_error_key[int];
  integer copy_count = 0;
  integer mark_normal_aged = 0;
  integer next_buffer_serial = 0;
  integer next_record_serial = 0;

  // Progress through the copies of the current batch
  integer batch_first = 0;
  integer batch_end = 0;
  integer pc_next = 0;
  integer rr_expected = 0;
  integer rsp_next = 0;
  integer close_next = 0;
  integer dd_next = 0;
  integer ar_copy = 0;
  integer link_copy = 0;
  integer relaxed = 0;

  function integer scramble_buffer(input integer serial);
    scramble_buffer = (serial * 7919 + 101) % 32768;
  endfunction

  function [127:0] beat_pattern(input integer buffer, input integer beat);
    reg [31:0] mix;
    begin
      mix = buffer * 32'h9E3779B1 ^ (beat * 32'h85EBCA6B);
      beat_pattern = {
        buffer[15:0], beat[7:0], 8'h5A, mix, ~mix, buffer[15:0], 16'hC0DE - beat[15:0]
      };
    end
  endfunction

  function integer total_beats(input integer length);
    total_beats = (length + 15) / 16;
  endfunction

  function integer beat_bytes(input integer length, input integer beat);
    beat_bytes = (beat == total_beats(length) - 1) ? length - 16 * beat : 16;
  endfunction

  // Build one copy with its own record and buffers
  task automatic make_copy(input integer length, input integer kind);
    integer copy;
    integer position;
    integer buffer;
    integer buffers;
    begin
      copy = copy_count;
      copy_count = copy_count + 1;
      buffers = (length + 255) / 256;
      copy_queue[copy] = $urandom % 256;
      copy_record[copy] = next_record_serial % 16384;
      next_record_serial = next_record_serial + 1;
      copy_length[copy] = length;
      copy_kind[copy] = kind;
      copy_color[copy] = $urandom % 3;
      copy_aged_bit[copy] = (kind == KIND_AGE || mark_normal_aged) ? $urandom % 2 : 0;
      copy_chain_base[copy] = chain_buffer.size();
      copy_buffers[copy] = buffers;
      copy_beats_out[copy] = 0;
      copy_bursts[copy] = 0;
      copy_next_link[copy] = 0;
      copy_error_at[copy] = -1;
      for (position = 0; position < buffers; position = position + 1) begin
        buffer = scramble_buffer(next_buffer_serial);
        next_buffer_serial = next_buffer_serial + 1;
        chain_buffer.push_back(buffer);
        buffer_copy[buffer] = copy;
        buffer_position[buffer] = position;
      end
      if (kind == KIND_READ_ERROR) begin
        copy_error_at[copy] = $urandom % total_beats(length);
        read_error_key[chain_buffer[copy_chain_base[copy]+copy_error_at[copy]/16]*16+
                       copy_error_at[copy]%16] = 1;
      end
      if (kind == KIND_LINK_ERROR) begin
        copy_error_at[copy] = $urandom % (buffers - 1);
      end
    end
  endtask

  function integer chain_at(input integer copy, input integer position);
    chain_at = chain_buffer[copy_chain_base[copy]+position];
  endfunction

  function integer pick_length;
    integer draw;
    begin
      draw = $urandom % 10;
      case (draw)
        0: pick_length = 1 + $urandom % 16;
        1: pick_length = 240 + $urandom % 33;
        2: pick_length = 9216 - $urandom % 300;
        3: pick_length = 500 + $urandom % 600;
        4, 5: pick_length = 64 + $urandom % 80;
        default: pick_length = 1 + $urandom % 9216;
      endcase
    end
  endfunction

  function integer pick_kind(input integer length);
    integer draw;
    begin
      draw = $urandom % 100;
      if (draw < 6) pick_kind = KIND_AGE;
      else if (draw < 8) pick_kind = KIND_RECORD_ERROR;
      else if (draw < 12) pick_kind = KIND_READ_ERROR;
      else if (draw < 15 && length > 256) pick_kind = KIND_LINK_ERROR;
      else pick_kind = KIND_NORMAL;
    end
  endfunction

  // Popped copies
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      pc_valid <= 1'b0;
    end else begin
      if (pc_valid && pc_ready) begin
        pc_valid <= 1'b0;
      end
      if ((!pc_valid || pc_ready) && (pc_next < batch_end) && (($urandom % 100) < pc_percent) &&
          !dp_stop) begin
        pc_valid  <= 1'b1;
        pc_queue  <= copy_queue[pc_next];
        pc_record <= copy_record[pc_next];
        pc_length <= copy_length[pc_next];
        pc_next = pc_next + 1;
      end
    end
  end

  // Record engine model
  integer rr_due[$];
  integer rr_copy[$];
  integer last_rr_due = 0;

  always @(posedge clk) begin
    integer copy;
    integer due;
    integer age;
    if (!rst_n || dp_rst) begin
      rr_rsp_valid <= 1'b0;
      rr_req_ready <= 1'b0;
      rr_due.delete();
      rr_copy.delete();
    end else begin
      if (rr_req_valid && rr_req_ready) begin
        copy = rr_expected;
        rr_expected = rr_expected + 1;
        if (rr_req_record != copy_record[copy][REC_W-1:0]) begin
          $error("record read %0d, expected %0d for copy %0d", rr_req_record, copy_record[copy],
                 copy);
          errors = errors + 1;
        end
        due = cycle + 1 + $urandom % record_latency_max;
        if (due <= last_rr_due) due = last_rr_due + 1;
        last_rr_due = due;
        rr_due.push_back(due);
        rr_copy.push_back(copy);
      end
      rr_rsp_valid <= 1'b0;
      if (rr_due.size() != 0 && rr_due[0] <= cycle) begin
        copy = rr_copy.pop_front();
        void'(rr_due.pop_front());
        age = 0;
        if (copy_kind[copy] == KIND_AGE && !copy_aged_bit[copy]) begin
          age = cfg_age_limit + (1023 - cfg_age_limit) / 2;
        end else if (copy_kind[copy] == KIND_NORMAL && copy_aged_bit[copy]) begin
          age = $urandom % 1024;
        end
        rr_rsp_valid  <= 1'b1;
        rr_rsp_head   <= (copy_kind[copy] == KIND_RECORD_ERROR) ? $urandom : chain_at(copy, 0);
        rr_rsp_length <= copy_length[copy];
        rr_rsp_aged   <= copy_aged_bit[copy];
        rr_rsp_color  <= copy_color[copy];
        rr_rsp_error  <= (copy_kind[copy] == KIND_RECORD_ERROR);
        rr_rsp_time   <= time_now - age;
      end
      rr_req_ready <= ($urandom % 100) < rr_ready_percent;
    end
  end

  // Link model
  integer nb_due[$];
  integer nb_buffer[$];
  integer last_nb_due = 0;

  always @(posedge clk) begin
    integer buffer;
    integer copy;
    integer position;
    integer due;
    reg bad;
    if (!rst_n || dp_rst) begin
      nb_rsp_valid <= 1'b0;
      nb_req_ready <= 1'b0;
      nb_due.delete();
      nb_buffer.delete();
    end else begin
      if (nb_req_valid && nb_req_ready) begin
        buffer = nb_req_buffer;
        if (!buffer_copy.exists(buffer)) begin
          $error("link read of unknown buffer %0d", buffer);
          errors = errors + 1;
        end else begin
          copy = buffer_copy[buffer];
          position = buffer_position[buffer];
          if (position >= copy_buffers[copy] - 1) begin
            $error("link read of the last buffer of copy %0d", copy);
            errors = errors + 1;
          end
          if (!relaxed && (copy < link_copy || (copy == link_copy && position != copy_next_link[copy]))) begin
            $error("link read of copy %0d position %0d out of order", copy, position);
            errors = errors + 1;
          end
          link_copy = copy;
          copy_next_link[copy] = position + 1;
        end
        due = cycle + 1 + $urandom % link_latency_max;
        if (due <= last_nb_due) due = last_nb_due + 1;
        last_nb_due = due;
        nb_due.push_back(due);
        nb_buffer.push_back(buffer);
      end
      nb_rsp_valid <= 1'b0;
      if (nb_due.size() != 0 && nb_due[0] <= cycle) begin
        void'(nb_due.pop_front());
        buffer = nb_buffer.pop_front();
        copy = buffer_copy[buffer];
        position = buffer_position[buffer];
        bad = (copy_kind[copy] == KIND_LINK_ERROR) && (copy_error_at[copy] == position);
        nb_rsp_valid <= 1'b1;
        nb_rsp_error <= bad;
        nb_rsp_next  <= bad ? $urandom : chain_at(copy, position + 1);
      end
      nb_req_ready <= ($urandom % 100) < nb_ready_percent;
    end
  end

  // Packet buffer memory model
  integer burst_buffer[$];
  integer burst_beats[$];
  integer burst_due[$];
  integer r_beat = 0;
  integer r_stall_done = 0;
  integer r_stalls = 0;
  integer r_beats = 0;
  integer stall_group_beat = 0;
  integer stall_group_pick = 0;
  integer outstanding_bursts = 0;
  integer max_outstanding = 0;
  integer ar_count = 0;
  integer stop_cycle = -1;

  task automatic check_ar;
    integer offset;
    integer buffer;
    integer copy;
    integer position;
    integer beats;
    begin
      offset = m_axi_araddr - {cfg_buffer_base, 23'd0};
      buffer = offset / 256;
      if (m_axi_araddr[31:23] != cfg_buffer_base || offset % 256 != 0 || !buffer_copy.exists(
              buffer
          )) begin
        $error("read of address %h", m_axi_araddr);
        errors = errors + 1;
      end else begin
        copy = buffer_copy[buffer];
        position = buffer_position[buffer];
        beats = total_beats(copy_length[copy]) - 16 * position;
        if (beats > 16) beats = 16;
        if (m_axi_arlen != beats - 1 || m_axi_arsize != 3'd4 || m_axi_arburst != 2'b01 ||
            m_axi_arid != 4'd0) begin
          $error("burst of copy %0d buffer %0d: len %0d size %0d burst %0d id %0d", copy, position,
                 m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid);
          errors = errors + 1;
        end
        if (!relaxed && (copy < ar_copy || position != copy_bursts[copy])) begin
          $error("burst of copy %0d buffer %0d out of order", copy, position);
          errors = errors + 1;
        end
        if (copy_kind[copy] == KIND_AGE || copy_kind[copy] == KIND_RECORD_ERROR) begin
          $error("burst for copy %0d, which has no data to send", copy);
          errors = errors + 1;
        end
        if (copy_kind[copy] == KIND_LINK_ERROR && position > copy_error_at[copy]) begin
          $error("burst past a bad link in copy %0d", copy);
          errors = errors + 1;
        end
        ar_copy = copy;
        copy_bursts[copy] = position + 1;
        copy_beats_out[copy] = copy_beats_out[copy] + beats;
      end
    end
  endtask

  reg r_present = 1'b0;

  always @(posedge clk) begin
    integer latency;
    integer buffer;
    integer copy;
    reg stall;
    if (!rst_n || dp_rst) begin
      if (!rst_n) begin
        r_present = 1'b0;
        m_axi_rvalid <= 1'b0;
        burst_buffer.delete();
        burst_beats.delete();
        burst_due.delete();
        r_beat = 0;
        r_stall_done = 0;
        outstanding_bursts = 0;
      end
      m_axi_arready <= 1'b0;
    end else begin
      // Address channel
      if (m_axi_arvalid && m_axi_arready) begin
        check_ar();
        latency = memory_latency_min + $urandom % (memory_latency_max - memory_latency_min + 1);
        burst_buffer.push_back((m_axi_araddr - {cfg_buffer_base, 23'd0}) / 256);
        burst_beats.push_back(m_axi_arlen + 1);
        burst_due.push_back(cycle + latency);
        ar_count = ar_count + 1;
        outstanding_bursts = outstanding_bursts + 1;
        if (outstanding_bursts > max_outstanding) max_outstanding = outstanding_bursts;
        if (outstanding_bursts > 32) begin
          $error("%0d read bursts outstanding", outstanding_bursts);
          errors = errors + 1;
        end
      end

      // Data channel
      if (m_axi_rvalid && m_axi_rready) begin
        buffer = burst_buffer[0];
        copy = buffer_copy[buffer];
        copy_beats_out[copy] = copy_beats_out[copy] - 1;
        r_beats = r_beats + 1;
        r_beat = r_beat + 1;
        r_stall_done = 0;
        if (r_beat == burst_beats[0]) begin
          void'(burst_buffer.pop_front());
          void'(burst_beats.pop_front());
          void'(burst_due.pop_front());
          r_beat = 0;
          outstanding_bursts = outstanding_bursts - 1;
        end
        r_present = 1'b0;
      end
      if (!r_present && burst_due.size() != 0 && burst_due[0] <= cycle) begin
        // Stall one beat in ten, either at random or once in every group of ten
        if (exact_stalls) begin
          if (stall_group_beat == 0 && !r_stall_done) stall_group_pick = $urandom % 10;
          stall = (stall_group_beat == stall_group_pick) && !r_stall_done;
        end else begin
          stall = !r_stall_done && (($urandom % 10) == 0);
        end
        if (stall) begin
          r_stall_done = 1;
          r_stalls = r_stalls + 1;
        end else begin
          buffer = burst_buffer[0];
          r_present = 1'b1;
          m_axi_rdata <= beat_pattern(buffer, r_beat);
          m_axi_rresp <= read_error_key.exists(buffer * 16 + r_beat) ? 2'b10 : 2'b00;
          m_axi_rlast <= (r_beat == burst_beats[0] - 1);
          m_axi_rid   <= 4'd0;
          r_stall_done = 1;
          stall_group_beat = (stall_group_beat + 1) % 10;
        end
      end
      m_axi_rvalid  <= r_present;
      m_axi_arready <= ($urandom % 100) < ar_ready_percent;
    end
  end

  // Output sink
  reg [127:0] rx_data[$];
  reg [15:0] rx_keep[$];
  reg [10:0] rx_user[$];
  reg [4:0] rx_dest[$];
  integer rx_packet_beats[$];
  integer rx_current = 0;
  integer rx_after_stop = 0;
  integer rx_in_packet = 0;
  integer rx_bytes = 0;
  integer rx_packets = 0;
  integer rx_first_cycle = -1;
  integer rx_last_cycle = 0;
  integer rx_measure_bytes = 0;
  integer rx_measure_packets = 0;
  integer rx_idle_cycles = 0;
  integer measure_from = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axis_tready <= 1'b0;
      rx_in_packet = 0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        rx_data.push_back(m_axis_tdata);
        rx_keep.push_back(m_axis_tkeep);
        rx_user.push_back(m_axis_tuser);
        rx_dest.push_back(m_axis_tdest);
        rx_current   = rx_current + 1;
        rx_in_packet = !m_axis_tlast;
        if (dp_stop) rx_after_stop = rx_after_stop + 1;
        if (m_axis_tlast) begin
          rx_packet_beats.push_back(rx_current);
          rx_current = 0;
          rx_packets = rx_packets + 1;
        end
        if (rx_packets >= measure_from) begin
          if (rx_first_cycle < 0) rx_first_cycle = cycle;
          rx_last_cycle = cycle;
          rx_measure_bytes = rx_measure_bytes + ((m_axis_tlast && !m_axis_tuser[0]) ?
              beat_bytes_of_keep(m_axis_tkeep) : 16);
          if (m_axis_tlast) rx_measure_packets = rx_measure_packets + 1;
        end
      end
      if (mode == MODE_RATE && rx_first_cycle >= 0 && !m_axis_tvalid && rx_measure_packets <
          batch_end - batch_first - measure_from) begin
        rx_idle_cycles = rx_idle_cycles + 1;
      end
      m_axis_tready <= ($urandom % 100) < tready_percent;
    end
  end

  function integer beat_bytes_of_keep(input [15:0] keep);
    integer lane;
    begin
      beat_bytes_of_keep = 0;
      for (lane = 0; lane < 16; lane = lane + 1) begin
        if (keep[lane]) beat_bytes_of_keep = beat_bytes_of_keep + 1;
      end
    end
  endfunction

  // Compare one received packet with the copy it came from
  task automatic check_packet(input integer copy, input integer sent);
    integer beats;
    integer beat;
    integer expected_beats;
    integer error_seen;
    integer bytes;
    reg [127:0] data;
    reg [15:0] keep;
    reg [10:0] user;
    reg [4:0] dest;
    begin
      if (rx_packet_beats.size() == 0) begin
        $error("copy %0d closed with %0d bytes sent, but no packet arrived", copy, sent);
        errors = errors + 1;
      end else begin
        beats = rx_packet_beats.pop_front();
        expected_beats = total_beats(copy_length[copy]);
        error_seen = 0;
        bytes = 0;
        for (beat = 0; beat < beats; beat = beat + 1) begin
          data = rx_data.pop_front();
          keep = rx_keep.pop_front();
          user = rx_user.pop_front();
          dest = rx_dest.pop_front();
          if (dest != copy_queue[copy] >> CLASS_W || user[10:3] != copy_queue[copy] ||
              user[2:1] != copy_color[copy]) begin
            $error("copy %0d beat %0d: dest %0d user %h", copy, beat, dest, user);
            errors = errors + 1;
          end
          if (user[0]) begin
            error_seen = 1;
            if (beat != beats - 1 || keep != 16'hFFFF) begin
              $error("copy %0d: error flag on beat %0d of %0d, keep %h", copy, beat, beats, keep);
              errors = errors + 1;
            end
          end else begin
            if (data != beat_pattern(chain_at(copy, beat / 16), beat % 16)) begin
              $error("copy %0d beat %0d: data %h", copy, beat, data);
              errors = errors + 1;
            end
            if (keep != ((beat == expected_beats - 1) ? (17'h1_0000 >> (16 - beat_bytes(
                    copy_length[copy], beat
                ))) - 1 : 16'hFFFF)) begin
              $error("copy %0d beat %0d: keep %h", copy, beat, keep);
              errors = errors + 1;
            end
          end
          bytes = bytes + beat_bytes(copy_length[copy], beat);
        end
        if (!error_seen && beats != expected_beats) begin
          $error("copy %0d: %0d beats, expected %0d", copy, beats, expected_beats);
          errors = errors + 1;
        end
        if (!relaxed && error_seen != (copy_kind[copy] == KIND_READ_ERROR ||
                                       copy_kind[copy] == KIND_LINK_ERROR)) begin
          $error("copy %0d of kind %0d: error flag %0d", copy, copy_kind[copy], error_seen);
          errors = errors + 1;
        end
        if (error_seen && copy_kind[copy] == KIND_READ_ERROR && beats - 1 > copy_error_at[copy]) begin
          $error("copy %0d: %0d beats before the error, read error at beat %0d", copy, beats - 1,
                 copy_error_at[copy]);
          errors = errors + 1;
        end
        if (error_seen && copy_kind[copy] == KIND_LINK_ERROR &&
            beats - 1 > 16 * (copy_error_at[copy] + 1)) begin
          $error("copy %0d: %0d beats before the error, bad link after buffer %0d", copy,
                 beats - 1, copy_error_at[copy]);
          errors = errors + 1;
        end
        if (!relaxed && bytes != sent) begin
          $error("copy %0d: %0d bytes on the stream, sc_sent %0d", copy, bytes, sent);
          errors = errors + 1;
        end
      end
    end
  endtask

  // Copy events
  integer ob_sum = 0;
  integer closes = 0;
  integer sent_count = 0;
  integer drop_count = 0;

  always @(posedge clk) begin
    integer copy;
    if (rst_n && !dp_rst) begin
      if (ob_valid) begin
        ob_sum = ob_sum + ob_bytes;
        if (!relaxed && close_next < batch_end && ob_beam != copy_queue[close_next] >> CLASS_W) begin
          $error("ob beam %0d, expected %0d", ob_beam, copy_queue[close_next] >> CLASS_W);
          errors = errors + 1;
        end
      end
      if (!sc_valid && (sent_valid || drop_valid)) begin
        $error("sent or drop pulse without a close");
        errors = errors + 1;
      end
      if (sc_valid && relaxed) begin
        ob_sum = 0;
        closes = closes + 1;
      end
      if (sc_valid && !relaxed) begin
        copy = close_next;
        close_next = close_next + 1;
        closes = closes + 1;
        if (sc_beam != copy_queue[copy] >> CLASS_W || sc_length != copy_length[copy] ||
            sc_sent != ob_sum) begin
          $error("close of copy %0d: beam %0d length %0d sent %0d, beats carried %0d bytes", copy,
                 sc_beam, sc_length, sc_sent, ob_sum);
          errors = errors + 1;
        end
        ob_sum = 0;
        case (copy_kind[copy])
          KIND_NORMAL: begin
            if (sc_sent != copy_length[copy] || !sent_valid || sent_length != copy_length[copy] ||
                drop_valid) begin
              $error("copy %0d should be sent whole: sent %0d pulse %b drop %b", copy, sc_sent,
                     sent_valid, drop_valid);
              errors = errors + 1;
            end
          end
          KIND_AGE: begin
            if (sc_sent != 0 || sent_valid || !drop_valid || drop_reason != `MTM_DROP_AGE) begin
              $error("copy %0d should be dropped for age", copy);
              errors = errors + 1;
            end
          end
          default: begin
            if (sent_valid || !drop_valid || drop_reason != `MTM_DROP_ERROR) begin
              $error("copy %0d of kind %0d should be dropped as error", copy, copy_kind[copy]);
              errors = errors + 1;
            end
            if (copy_kind[copy] == KIND_RECORD_ERROR && sc_sent != 0) begin
              $error("copy %0d with a bad record sent %0d bytes", copy, sc_sent);
              errors = errors + 1;
            end
          end
        endcase
        if (sent_valid) sent_count = sent_count + 1;
        if (drop_valid) drop_count = drop_count + 1;
        if (sc_sent != 0) check_packet(copy, sc_sent);
      end
    end
  end

  // Model the shaper's charge slots: each close with bytes holds a slot for a random
  // time, at most two slots come back in a cycle, and dp_rst empties them all
  localparam CHARGE_SLOTS = `MTM_CHARGE_SLOTS;
  localparam EVENT_SLOTS = 16;

  integer charge_percent;
  integer event_percent;
  integer charge_held = 0;
  integer charge_peak = 0;
  integer event_held = 0;
  integer event_peak = 0;
  integer event_waits = 0;

  always @(posedge clk) begin
    integer returned;
    if (!rst_n || dp_rst) begin
      charge_held = 0;
      ch_free_count <= 2'd0;
    end else begin
      returned = 0;
      if (charge_held > 0 && ($urandom % 100) < charge_percent) returned = 1;
      if (charge_held > 1 && ($urandom % 100) < charge_percent / 2) returned = 2;
      charge_held = charge_held - returned;
      ch_free_count <= returned;
      if (sc_valid && sc_sent != 0) begin
        charge_held = charge_held + 1;
        if (charge_held > CHARGE_SLOTS) begin
          $error("a close found all %0d charge slots taken", CHARGE_SLOTS);
          errors = errors + 1;
        end
      end
      if (charge_held > charge_peak) charge_peak = charge_held;
    end
  end

  // Model the statistics unit's event FIFO, which keeps its events through dp_rst and
  // takes at most one every other cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      event_held = 0;
      ev_free <= 1'b0;
    end else begin
      ev_free <= 1'b0;
      if (event_held > 0 && cycle % 2 == 0 && ($urandom % 100) < event_percent) begin
        event_held = event_held - 1;
        ev_free <= 1'b1;
      end
      if (ev_valid) begin
        event_held = event_held + 1;
        if (event_held > EVENT_SLOTS) begin
          $error("an event found the statistics FIFO full");
          errors = errors + 1;
        end
      end
      if (event_held > event_peak) event_peak = event_held;
      if (event_held == EVENT_SLOTS) event_waits = event_waits + 1;
    end
  end

  // Record decrements
  always @(posedge clk) begin
    integer copy;
    integer last_buffer;
    if (!rst_n || dp_rst) begin
      dd_ready <= 1'b0;
    end else begin
      if (dd_valid && dd_ready && !relaxed) begin
        copy = dd_next;
        dd_next = dd_next + 1;
        last_buffer = chain_at(copy, copy_buffers[copy] - 1);
        if (dd_record != copy_record[copy] || dd_queue != copy_queue[copy]) begin
          $error("decrement of record %0d queue %0d, expected copy %0d record %0d", dd_record,
                 dd_queue, copy, copy_record[copy]);
          errors = errors + 1;
        end
        if (dd_poison != (copy_kind[copy] == KIND_RECORD_ERROR ||
                          copy_kind[copy] == KIND_LINK_ERROR)) begin
          $error("copy %0d of kind %0d: poison %b", copy, copy_kind[copy], dd_poison);
          errors = errors + 1;
        end
        if (dd_tail_valid && dd_tail != last_buffer) begin
          $error("copy %0d: tail %0d, last buffer %0d", copy, dd_tail, last_buffer);
          errors = errors + 1;
        end
        if ((copy_kind[copy] == KIND_NORMAL || copy_kind[copy] == KIND_READ_ERROR) &&
            !dd_tail_valid) begin
          $error("copy %0d read whole but its tail is not given", copy);
          errors = errors + 1;
        end
        if ((copy_kind[copy] == KIND_RECORD_ERROR || copy_kind[copy] == KIND_LINK_ERROR) &&
            dd_tail_valid) begin
          $error("copy %0d gives a tail without a whole chain", copy);
          errors = errors + 1;
        end
        if (copy_beats_out[copy] != 0) begin
          $error("copy %0d decremented with %0d read beats outstanding", copy,
                 copy_beats_out[copy]);
          errors = errors + 1;
        end
        if ((copy_kind[copy] == KIND_NORMAL || copy_kind[copy] == KIND_READ_ERROR) &&
            copy_bursts[copy] != copy_buffers[copy]) begin
          $error("copy %0d decremented after %0d of %0d bursts", copy, copy_bursts[copy],
                 copy_buffers[copy]);
          errors = errors + 1;
        end
      end
      dd_ready <= ($urandom % 100) < dd_ready_percent;
    end
  end

  // Time base and watchdog
  integer tick = 0;

  always @(posedge clk) begin
    cycle = cycle + 1;
    tick  = tick + 1;
    if (tick == 96) begin
      tick = 0;
      time_now <= time_now + 1'b1;
    end
    if (cycle > watchdog_limit) begin
      $error("watchdog: %0d cycles, %0d of %0d copies closed", cycle, close_next - batch_first,
             batch_end - batch_first);
      $fatal(1, "TEST FAILED");
    end
  end

  task automatic set_traffic(input integer busy);
    begin
      pc_percent = busy ? 100 : 20 + $urandom % 81;
      rr_ready_percent = busy ? 100 : 30 + $urandom % 71;
      nb_ready_percent = busy ? 100 : 30 + $urandom % 71;
      ar_ready_percent = busy ? 100 : 30 + $urandom % 71;
      dd_ready_percent = busy ? 100 : 20 + $urandom % 81;
      tready_percent = busy ? 100 : 30 + $urandom % 71;
      memory_latency_min = busy ? 96 : 2;
      memory_latency_max = busy ? 96 : 2 + $urandom % 150;
      record_latency_max = busy ? 4 : 1 + $urandom % 8;
      link_latency_max = busy ? 3 : 1 + $urandom % 5;
      charge_percent = busy ? 100 : 5 + $urandom % 96;
      event_percent = busy ? 100 : 5 + $urandom % 96;
    end
  endtask

  // Queue one batch and wait until every copy has closed and been decremented
  task automatic run_batch(input integer copies, input integer size, input integer errors_on);
    integer index;
    integer length;
    begin
      batch_first = copy_count;
      for (index = 0; index < copies; index = index + 1) begin
        length = (size > 0) ? size : pick_length();
        make_copy(length, errors_on ? pick_kind(length) : KIND_NORMAL);
      end
      rr_expected = batch_first;
      close_next = batch_first;
      dd_next = batch_first;
      ar_copy = batch_first;
      link_copy = batch_first;
      pc_next = batch_first;
      batch_end = copy_count;
      while (close_next < batch_end || dd_next < batch_end) begin
        @(posedge clk);
        if (mode < MODE_RATE && cycle % 2000 == 0) set_traffic(0);
      end
      repeat (20) @(posedge clk);
      if (rx_packet_beats.size() != 0 || rx_current != 0) begin
        $error("%0d packets arrived that no close accounted for", rx_packet_beats.size());
        errors = errors + 1;
      end
    end
  endtask

  // Stop in mid-traffic, wait for idle, then pulse dp_rst
  task automatic stop_and_reset(input integer delay);
    integer wait_cycles;
    begin
      repeat (delay) @(posedge clk);
      $display("mtm_deq_tb: dp_stop at cycle %0d with %0d copies closed", cycle,
               close_next - batch_first);
      relaxed = 1;
      dp_stop <= 1'b1;
      stop_cycle = cycle;
      rx_after_stop = 0;
      wait_cycles = 0;
      while (!idle) begin
        @(posedge clk);
        wait_cycles = wait_cycles + 1;
        if (wait_cycles > 20000) begin
          $error("idle never rose after dp_stop");
          $fatal(1, "TEST FAILED");
        end
      end
      if (outstanding_bursts != 0 || m_axi_rvalid) begin
        $error("idle with %0d read bursts outstanding", outstanding_bursts);
        errors = errors + 1;
      end
      if (rx_in_packet) begin
        $error("idle in the middle of a packet");
        errors = errors + 1;
      end
      if (rx_after_stop > 2) begin
        $error("%0d beats left after dp_stop", rx_after_stop);
        errors = errors + 1;
      end
      if (rx_after_stop > 0 && !rx_user[rx_user.size()-1][0] && rx_after_stop == 2) begin
        $error("a packet cut by dp_stop ended without the error flag");
        errors = errors + 1;
      end
      repeat (10) @(posedge clk);
      if (m_axis_tvalid || m_axi_arvalid) begin
        $error("output while stopped");
        errors = errors + 1;
      end
      $display("mtm_deq_tb: idle after %0d cycles, %0d beats after the stop", wait_cycles,
               rx_after_stop);
      @(negedge clk);
      if (u_dut.u_output.event_free_reg + ev_free + event_held != EVENT_SLOTS) begin
        $error("%0d event slots free and %0d events held at idle, of %0d",
               u_dut.u_output.event_free_reg + ev_free, event_held, EVENT_SLOTS);
        errors = errors + 1;
      end
      dp_rst <= 1'b1;
      @(posedge clk);
      dp_rst  <= 1'b0;
      dp_stop <= 1'b0;
      stop_cycle = -1;
      rx_data.delete();
      rx_keep.delete();
      rx_user.delete();
      rx_dest.delete();
      rx_packet_beats.delete();
      rx_current = 0;
      ob_sum = 0;
      batch_end = copy_count;
      pc_next = batch_end;
      close_next = batch_end;
      dd_next = batch_end;
      @(posedge clk);
      relaxed = 0;
    end
  endtask

  // Cut a batch short with a hard reset
  task automatic hard_reset_in_traffic(input integer delay);
    begin
      repeat (delay) @(posedge clk);
      $display("mtm_deq_tb: rst_n at cycle %0d with %0d copies closed", cycle,
               close_next - batch_first);
      relaxed = 1;
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rx_data.delete();
      rx_keep.delete();
      rx_user.delete();
      rx_dest.delete();
      rx_packet_beats.delete();
      rx_current = 0;
      ob_sum = 0;
      batch_end = copy_count;
      pc_next = batch_end;
      close_next = batch_end;
      dd_next = batch_end;
      rst_n <= 1'b1;
      @(posedge clk);
      relaxed = 0;
    end
  endtask

  integer index;
  integer run;
  integer sizes;
  real gbps;
  real mpps;
  real window;

  initial begin
    if (!$value$plusargs("mode=%d", mode)) mode = MODE_FUNCTION;
    if (!$value$plusargs("size=%d", rate_size)) rate_size = 64;
    watchdog_limit = 3000000;
    rst_n = 1'b0;
    dp_rst = 1'b0;
    dp_stop = 1'b0;
    cfg_buffer_base = 9'h15A;
    cfg_age_limit = 10'd100;
    time_now = 10'd1000;
    exact_stalls = 0;
    set_traffic(0);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (mode)
      MODE_FUNCTION: begin
        $display("mtm_deq_tb: random copies with errors, age drops and backpressure");
        for (run = 0; run < 6; run = run + 1) begin
          set_traffic(run == 5);
          mark_normal_aged = (run == 2);
          if (run == 2) begin
            $display("mtm_deq_tb: AGE_LIMIT 0, half the records marked aged and old");
            cfg_age_limit <= 10'd0;
          end
          if (run == 3) cfg_age_limit <= 10'd1000;
          run_batch(150, 0, run != 2);
          $display("mtm_deq_tb: batch %0d done at cycle %0d, %0d sent, %0d dropped, %0d bursts",
                   run, cycle, sent_count, drop_count, ar_count);
        end
      end
      MODE_RESET: begin
        $display("mtm_deq_tb: dp_stop and rst_n in mid-traffic");
        for (run = 0; run < 4; run = run + 1) begin
          set_traffic(run == 3);
          fork
            run_batch(200, 0, 1);
            stop_and_reset(3000 + $urandom % 4000);
          join
          $display("mtm_deq_tb: traffic after the soft reset");
          run_batch(60, 0, 1);
          fork
            run_batch(200, 0, 1);
            hard_reset_in_traffic(2000 + $urandom % 4000);
          join
          $display("mtm_deq_tb: traffic after the hard reset");
          run_batch(60, 0, 1);
        end
      end
      MODE_BURST: begin
        $display("mtm_deq_tb: copies of 1 to 16 bytes released at once after a long output stall");
        for (run = 0; run < 3; run = run + 1) begin
          set_traffic(1);
          cfg_age_limit <= 10'd0;
          tready_percent = 0;
          event_percent = (run == 0) ? 100 : 25 * run;
          charge_percent = (run == 2) ? 10 : 100;
          fork
            run_batch(400, 1 + $urandom % 16, 0);
            begin
              repeat (4000) @(posedge clk);
              $display("mtm_deq_tb: output released at cycle %0d", cycle);
              tready_percent = 100;
            end
          join
          $display("mtm_deq_tb: burst %0d done at cycle %0d, %0d sent", run, cycle, sent_count);
        end
      end
      default: begin
        $display("mtm_deq_tb: line rate at %0d bytes, memory latency 96 cycles, 10%% stalls",
                 rate_size);
        set_traffic(1);
        exact_stalls = 1;
        cfg_age_limit <= 10'd0;
        sizes = (rate_size >= 4096) ? 60 : 2000;
        measure_from = sizes / 5;
        run_batch(sizes, rate_size, 0);
        window = rx_last_cycle - rx_first_cycle + 1;
        gbps   = rx_measure_bytes * 8.0 * 96.0e6 / window / 1.0e9;
        mpps   = rx_measure_packets * 96.0 / window;
        $display("mtm_deq_tb: %0d packets, %0d bytes in %0d cycles: %0.3f Gb/s, %0.2f Mpps",
                 rx_measure_packets, rx_measure_bytes, rx_last_cycle - rx_first_cycle + 1, gbps,
                 mpps);
        $display(
            "mtm_deq_tb: %0d read beats, %0d memory stalls, %0d idle output cycles, %0d bursts at most in flight",
            r_beats, r_stalls, rx_idle_cycles, max_outstanding);
        if (rate_size <= 64) begin
          if (mpps < 16.0) begin
            $error("%0.2f Mpps is below 16 Mpps", mpps);
            errors = errors + 1;
          end
        end else if (gbps < 10.0) begin
          $error("%0.3f Gb/s is below 10 Gb/s", gbps);
          errors = errors + 1;
        end
      end
    endcase

    $display("mtm_deq_tb: charge slots held at most %0d of %0d, event slots %0d of %0d (full for %0d cycles)",
             charge_peak, CHARGE_SLOTS, event_peak, EVENT_SLOTS, event_waits);
    $display("mtm_deq_tb: %0d copies, %0d closes, %0d sent, %0d dropped, %0d bursts, %0d errors",
             copy_count, closes, sent_count, drop_count, ar_count, errors);
    if (errors != 0) begin
      $error("TEST FAILED with %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
