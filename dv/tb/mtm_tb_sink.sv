// Modulator sinks

module mtm_tb_sink #(
    parameter int BEAMS = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             tvalid,
    output logic             tready,
    input  logic [    127:0] tdata,
    input  logic [     15:0] tkeep,
    input  logic             tlast,
    input  logic [      4:0] tdest,
    input  logic [     10:0] tuser,
    output logic [BEAMS-1:0] xoff
);
  import mtm_tb_pkg::*;

  localparam int unsigned HEADROOM = 9216;

  int unsigned     seed;
  int unsigned     ready_percent[BEAMS];
  logic [BEAMS-1:0] ready_bits;
  int              out_fd = 0;
  int              xoff_fd = 0;

  // TREADY pattern for every beam, high and low for counts drawn from these ranges
  bit              pattern_on;
  int unsigned     pattern_high_min;
  int unsigned     pattern_high_max;
  int unsigned     pattern_low_min;
  int unsigned     pattern_low_max;
  logic            pattern_high;
  int unsigned     pattern_left;

  // TREADY held low for a number of cycles when a first beat or a last beat is offered
  int unsigned     first_hold;
  int unsigned     last_hold;
  int unsigned     edge_waited;
  bit              edge_open;
  bit              edge_hold;
  longint unsigned pattern_pulses;
  longint unsigned first_holds;
  longint unsigned last_holds;

  // Packet being received
  bit              open;
  longint          first_cycle;
  logic [4:0]      first_dest;
  logic [10:0]     first_user;
  logic [127:0]    beat_data[$];
  logic [15:0]     beat_keep[$];

  // Counters
  longint unsigned beats;
  longint unsigned packets;
  longint unsigned bytes;
  longint unsigned error_packets;
  int unsigned     cut_packets;

  // Bytes of each beam since its XOFF bit rose
  logic [BEAMS-1:0] xoff_seen;
  int unsigned     xoff_bytes[BEAMS];
  int unsigned     xoff_bytes_max[BEAMS];
  bit              xoff_overrun[BEAMS];

  // Rises that wait for a beat of their beam (xoff_beats.txt of the scenario)
  logic [BEAMS-1:0] xoff_mask;
  longint          trigger_cycle[$];
  int unsigned     trigger_beam[$];
  int unsigned     triggers_fired;

  initial begin
    xoff       = '0;
    xoff_mask  = '0;
    ready_bits = '1;
    xoff_seen  = '0;
    pattern_high = 1'b1;
    foreach (ready_percent[b]) ready_percent[b] = 100;
  end

  // Hold an offered first or last beat until it has waited its cycles
  always_comb begin
    int unsigned need;
    need = 0;
    if (tvalid === 1'b1 && !edge_open) need = first_hold;
    if (tvalid === 1'b1 && tlast === 1'b1 && last_hold > need) need = last_hold;
    edge_hold = edge_waited < need;
  end

  // TREADY follows the beam of the beat on offer
  always_comb begin
    if ($isunknown(tdest)) tready = 1'b0;
    else tready = ready_bits[tdest] && pattern_high && !edge_hold;
  end

  task automatic open_files(input string dir);
    out_fd  = $fopen({dir, "/out.txt"}, "w");
    xoff_fd = $fopen({dir, "/xoff.txt"}, "w");
    if (out_fd == 0 || xoff_fd == 0) fail({"cannot write out.txt or xoff.txt in ", dir});
  endtask

  // Read the rises that the sink raises itself, each line "<cycle> <beam>"
  task automatic load_triggers(input string dir);
    int fd;
    string line;
    string words[$];
    fd = $fopen({dir, "/xoff_beats.txt"}, "r");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      split(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 2) begin
        fail({"xoff_beats.txt: expected <cycle> <beam>, read ", line});
        continue;
      end
      trigger_cycle.push_back(number(words[0]));
      trigger_beam.push_back(int'(number(words[1])));
      if (trigger_beam[$] >= BEAMS)
        fail($sformatf("xoff_beats.txt: no beam %0d", trigger_beam[$]));
    end
    $fclose(fd);
    note($sformatf("sink: %0d XOFF rises wait for a beat of their beam", trigger_cycle.size()));
  endtask

  // Fail on a rise that found no beat of its beam before the next xoff command or the end
  function automatic void drop_missed_trigger(input string ending);
    if (trigger_cycle.size() == 0 || now_cycle() < trigger_cycle[0]) return;
    fail($sformatf("xoff: no packet of beam %0d started from cycle %0d until %s",
                   trigger_beam[0], trigger_cycle[0], ending));
    void'(trigger_cycle.pop_front());
    void'(trigger_beam.pop_front());
  endfunction

  task automatic close_files();
    drop_missed_trigger("the end of the run");
    if (trigger_cycle.size() != 0)
      fail($sformatf("xoff: %0d rises of xoff_beats.txt never armed", trigger_cycle.size()));
    note($sformatf("sink: %0d XOFF rises raised on a beat", triggers_fired));
    if (out_fd != 0) $fclose(out_fd);
    if (xoff_fd != 0) $fclose(xoff_fd);
    out_fd  = 0;
    xoff_fd = 0;
  endtask

  task automatic set_ready(input int beam, input int unsigned percent);
    if (percent > 100) percent = 100;
    if (beam < 0) foreach (ready_percent[b]) ready_percent[b] = percent;
    else if (beam < BEAMS) ready_percent[beam] = percent;
    else fail($sformatf("tready: no beam %0d", beam));
  endtask

  // Commands "tready <beam | *> <percent>", "tready pattern <high min> <high max> <low min>
  // <low max>", "tready pattern off" and "tready edges <first> <last>"
  task automatic command(input string words[$]);
    if (words.size() >= 2 && words[1] == "pattern") begin
      if (words.size() == 3 && words[2] == "off") begin
        pattern_on = 1'b0;
        pattern_high <= 1'b1;
      end else if (words.size() == 6) begin
        pattern_high_min = 32'(number(words[2]));
        pattern_high_max = 32'(number(words[3]));
        pattern_low_min  = 32'(number(words[4]));
        pattern_low_max  = 32'(number(words[5]));
        if (pattern_high_min == 0 || pattern_low_min == 0 ||
            pattern_high_max < pattern_high_min || pattern_low_max < pattern_low_min)
          fail("tready pattern: every count at least 1, each maximum at least its minimum");
        else begin
          pattern_on   = 1'b1;
          pattern_left = 0;
        end
      end else fail("tready pattern: expected four counts or off");
      if (pattern_on)
        note($sformatf("sink: TREADY high %0d to %0d cycles, then low %0d to %0d, on every beam",
                       pattern_high_min, pattern_high_max, pattern_low_min, pattern_low_max));
      else note("sink: TREADY pattern off");
    end else if (words.size() == 4 && words[1] == "edges") begin
      first_hold = 32'(number(words[2]));
      last_hold  = 32'(number(words[3]));
      note($sformatf("sink: TREADY low for %0d cycles at a first beat and %0d at a last beat",
                     first_hold, last_hold));
    end else if (words.size() == 3) begin
      set_ready((words[1] == "*") ? -1 : int'(number(words[1])), 32'(number(words[2])));
    end else fail("tready: expected <beam | *> <percent>, pattern or edges");
  endtask

  // Change the XOFF vector from the next cycle on
  task automatic set_xoff(input logic [BEAMS-1:0] mask);
    drop_missed_trigger("the next xoff command");
    xoff_mask = mask;
    xoff <= mask;
    if (xoff_fd != 0) begin
      $fwrite(xoff_fd, "%0d %08h\n", now_cycle() + 1, mask);
      $fflush(xoff_fd);
    end
  endtask

  // Write one received packet
  task automatic write_packet(input longint last_cycle, input logic [10:0] user);
    int unsigned count = 0;
    foreach (beat_keep[i]) count += lanes(beat_keep[i]);
    bytes += 64'(count);
    if (out_fd == 0) return;
    $fwrite(out_fd, "%0d %0d %0d %03h %0d ", first_cycle, last_cycle, first_dest, user, count);
    foreach (beat_data[i]) begin
      if (beat_keep[i] == 16'hFFFF) begin
        logic [127:0] reversed = {<<8{beat_data[i]}};
        $fwrite(out_fd, "%032h", reversed);
      end else begin
        for (int lane = 0; lane < 16; lane++)
          if (beat_keep[i][lane]) $fwrite(out_fd, "%02h", beat_data[i][8*lane+:8]);
      end
    end
    $fwrite(out_fd, "\n");
  endtask

  // One clock edge of the sink
  task automatic step();
    // Drop a packet cut by a hardware reset
    if (!rst_n) begin
      if (open) begin
        cut_packets++;
        note($sformatf("sink: packet on beam %0d cut by reset after %0d beats", first_dest,
                       beat_data.size()));
      end
      open = 1'b0;
      beat_data.delete();
      beat_keep.delete();
      xoff_seen = '0;
      ready_bits <= '1;
      edge_waited <= 0;
      edge_open <= 1'b0;
      return;
    end

    // Open an XOFF episode on every rising bit
    for (int b = 0; b < BEAMS; b++) begin
      if (xoff[b] && !xoff_seen[b]) begin
        xoff_bytes[b]   = 0;
        xoff_overrun[b] = 1'b0;
      end
    end
    xoff_seen = xoff;

    // Check and store the beat taken at this edge
    if (tvalid && tready) begin
      logic [127:0] data;
      bit error_flag;
      bit first_beat;

      first_beat = !open;
      data = tdata;
      error_flag = tuser[0];
      if ($isunknown(tdata) && !error_flag) fail("m_axis_tdata unknown on a data beat");
      for (int i = 0; i < 128; i++) data[i] = (tdata[i] === 1'b1);
      beats++;

      if (!open) begin
        open        = 1'b1;
        first_cycle = now_cycle();
        first_dest  = tdest;
        first_user  = tuser;
        if (tdest != tuser[10:6])
          fail($sformatf("m_axis_tdest %0d is not the beam of queue %0d", tdest, tuser[10:3]));
        if (tuser[2:1] == 2'd3) fail("m_axis_tuser color 3");
      end else begin
        if (tdest != first_dest)
          fail($sformatf("m_axis_tdest changed from %0d to %0d inside a packet", first_dest, tdest));
        if (tuser[10:1] != first_user[10:1])
          fail($sformatf("m_axis_tuser changed from %03h to %03h inside a packet", first_user,
                         tuser));
      end

      // Raise the armed beam's XOFF on the first beat of a packet that has more to send
      if (first_beat && !tlast && trigger_cycle.size() != 0 && now_cycle() >= trigger_cycle[0] &&
          int'(tdest) == trigger_beam[0]) begin
        xoff_mask[tdest] = 1'b1;
        xoff <= xoff_mask;
        if (xoff_fd != 0) begin
          $fwrite(xoff_fd, "%0d %08h beat\n", now_cycle() + 1, xoff_mask);
          $fflush(xoff_fd);
        end
        triggers_fired++;
        void'(trigger_cycle.pop_front());
        void'(trigger_beam.pop_front());
      end

      if (!tlast && tkeep != 16'hFFFF)
        fail($sformatf("m_axis_tkeep %04h on a beat that is not the last", tkeep));
      if (tlast && !keep_ok(tkeep))
        fail($sformatf("m_axis_tkeep %04h on the last beat is not contiguous from lane 0", tkeep));
      if (error_flag && !tlast) fail("m_axis_tuser error set on a beat without TLAST");
      if (error_flag && tkeep != 16'hFFFF)
        fail($sformatf("m_axis_tkeep %04h on an error beat, expected all ones", tkeep));

      if (int'(tdest) < BEAMS && xoff[tdest]) begin
        xoff_bytes[tdest] += lanes(tkeep);
        if (xoff_bytes[tdest] > xoff_bytes_max[tdest]) xoff_bytes_max[tdest] = xoff_bytes[tdest];
        if (xoff_bytes[tdest] > HEADROOM && !xoff_overrun[tdest]) begin
          xoff_overrun[tdest] = 1'b1;
          fail($sformatf("beam %0d sent %0d bytes after its XOFF bit rose, limit %0d", tdest,
                         xoff_bytes[tdest], HEADROOM));
        end
      end

      beat_data.push_back(data);
      beat_keep.push_back(tkeep);
      if (tlast) begin
        packets++;
        if (error_flag) error_packets++;
        write_packet(now_cycle(), tuser);
        open = 1'b0;
        beat_data.delete();
        beat_keep.delete();
        if (packets % 500 == 0) note($sformatf("sink: %0d packets received", packets));
      end
    end

    // Count the cycles that the offered beat has been held at a packet edge
    if (tvalid && tready) begin
      edge_waited <= 0;
      edge_open <= !tlast;
    end else if (tvalid === 1'b1 && edge_hold) begin
      if (edge_waited == 0 && !edge_open && first_hold != 0) first_holds++;
      if (edge_waited == 0 && tlast && last_hold != 0) last_holds++;
      edge_waited <= edge_waited + 1;
    end

    // Step the pattern
    if (pattern_on) begin
      if (pattern_left <= 1) begin
        if (!pattern_high) pattern_pulses++;
        pattern_left = pattern_high ? $urandom_range(pattern_low_max, pattern_low_min) :
                                      $urandom_range(pattern_high_max, pattern_high_min);
        pattern_high <= !pattern_high;
      end else pattern_left--;
    end

    // Draw the ready pattern of the next cycle
    for (int b = 0; b < BEAMS; b++)
      ready_bits[b] <= (ready_percent[b] >= 100) ? 1'b1 :
                       ($urandom_range(0, 99) < ready_percent[b]);
  endtask

  initial begin
    string case_dir;
    @(posedge clk);
    void'($urandom(seed));
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "dv/tests/cases/smoke";
    load_triggers(case_dir);
    forever begin
      @(posedge clk);
      step();
    end
  end

  function automatic int unsigned xoff_max();
    int unsigned value = 0;
    foreach (xoff_bytes_max[b]) if (xoff_bytes_max[b] > value) value = xoff_bytes_max[b];
    return value;
  endfunction

endmodule
