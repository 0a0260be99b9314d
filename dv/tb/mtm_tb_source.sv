// Packet stream source

module mtm_tb_source (
    input  logic         clk,
    input  logic         rst_n,
    output logic         tvalid,
    input  logic         tready,
    output logic [127:0] tdata,
    output logic [ 15:0] tkeep,
    output logic         tlast,
    output logic [ 47:0] tuser
);
  import mtm_tb_pkg::*;

  localparam int unsigned LINKTYPE_RAW = 101;

  // Packet store
  byte unsigned pool[$];
  int unsigned  packet_offset[$];
  int unsigned  packet_length[$];
  logic [47:0]  packet_tuser[$];
  int unsigned  packet_idle[$];
  int           packet_keep_error[$];
  int           packet_keep_beat[$];
  logic [15:0]  packet_keep_value[$];
  longint       arrival[$];

  int unsigned  seed;
  bit           started;
  int unsigned  packet;
  int unsigned  beat;
  int unsigned  idle_left;
  bit           driving;
  bit           fresh;
  longint unsigned beats_sent;
  longint unsigned packets_sent;
  int unsigned  restarts;

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tkeep  = '0;
    tlast  = 1'b0;
    tuser  = '0;
  end

  function automatic int unsigned count();
    return packet_length.size();
  endfunction

  function automatic bit done();
    return packet >= packet_length.size();
  endfunction

  function automatic bit busy();
    return started && !done();
  endfunction

  function automatic int unsigned beats_of(input int unsigned index);
    return (packet_length[index] == 0) ? 1 : (packet_length[index] + 15) / 16;
  endfunction

  // Read a little-endian 32-bit word
  function automatic int unsigned read_le32(input int fd);
    int unsigned value = 0;
    for (int i = 0; i < 4; i++) begin
      int c = $fgetc(fd);
      if (c < 0) return 32'hFFFF_FFFF;
      value |= 32'(c & 255) << (8 * i);
    end
    return value;
  endfunction

  // Load packets.pcap and meta.txt of one scenario
  task automatic load(input string dir);
    int fd;
    int unsigned magic;
    int unsigned linktype;
    int unsigned incl_len;
    string line;
    int line_number;

    fd = $fopen({dir, "/packets.pcap"}, "rb");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/packets.pcap"});
      return;
    end
    magic = read_le32(fd);
    if (magic != 32'hA1B2C3D4 && magic != 32'hA1B23C4D) begin
      fail($sformatf("packets.pcap: magic 0x%08h is not a little-endian pcap", magic));
      $fclose(fd);
      return;
    end
    for (int i = 0; i < 4; i++) void'(read_le32(fd));
    linktype = read_le32(fd);
    if (linktype != LINKTYPE_RAW) fail($sformatf("packets.pcap: link type %0d, expected 101", linktype));

    // Read records until the end of the file
    forever begin
      int unsigned ts_sec = read_le32(fd);
      if (ts_sec == 32'hFFFF_FFFF && $feof(fd)) break;
      void'(read_le32(fd));
      incl_len = read_le32(fd);
      void'(read_le32(fd));
      if (incl_len > 65535) begin
        fail($sformatf("packets.pcap: record %0d has length %0d", packet_length.size(), incl_len));
        break;
      end
      packet_offset.push_back(pool.size());
      packet_length.push_back(incl_len);
      for (int unsigned i = 0; i < incl_len; i++) begin
        int c = $fgetc(fd);
        if (c < 0) begin
          fail("packets.pcap: truncated record");
          break;
        end
        pool.push_back(byte'(c));
      end
    end
    $fclose(fd);

    // Read one metadata line per packet
    fd = $fopen({dir, "/meta.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/meta.txt"});
      return;
    end
    line_number = 0;
    while ($fgets(line, fd) > 0) begin
      string words[$];
      int keep_error;
      int keep_beat;
      logic [15:0] keep_value;

      line_number++;
      split(line, words);
      if (words.size() == 0) continue;
      keep_error = -1;
      keep_beat = -1;
      keep_value = '0;
      if (words.size() < 2 || words.size() > 3) begin
        fail($sformatf("meta.txt line %0d: cannot parse '%s'", line_number, line));
        continue;
      end
      if (words.size() == 3 && $sscanf(words[2], "keep_error_beat=%d", keep_error) != 1 &&
          $sscanf(words[2], "keep_beat=%d:%h", keep_beat, keep_value) != 2)
        fail($sformatf("meta.txt line %0d: unknown option '%s'", line_number, words[2]));
      packet_tuser.push_back(48'(hex(words[0])));
      packet_idle.push_back(32'(number(words[1])));
      packet_keep_error.push_back(keep_error);
      packet_keep_beat.push_back(keep_beat);
      packet_keep_value.push_back(keep_value);
    end
    $fclose(fd);

    if (packet_tuser.size() != packet_length.size())
      fail($sformatf("meta.txt has %0d lines for %0d packets", packet_tuser.size(),
                     packet_length.size()));
    while (packet_tuser.size() > packet_length.size()) void'(packet_tuser.pop_back());
    while (packet_length.size() > packet_tuser.size()) begin
      void'(packet_length.pop_back());
      void'(packet_offset.pop_back());
    end
    arrival.delete();
    for (int unsigned i = 0; i < packet_length.size(); i++) arrival.push_back(-1);
    note($sformatf("source: %0d packets, %0d bytes", packet_length.size(), pool.size()));
  endtask

  task automatic begin_sending();
    if (!done()) idle_left = packet_idle[packet];
    started = 1'b1;
  endtask

  // Build one beat of the current packet
  task automatic drive_beat();
    int unsigned beats = beats_of(packet);
    int unsigned first = 16 * beat;
    int unsigned bytes_left = packet_length[packet] - first;
    logic [127:0] data;
    logic [15:0] keep;

    // Fill unused lanes with junk so that a design relying on them shows up
    for (int i = 0; i < 4; i++) data[32*i+:32] = $urandom();
    for (int unsigned i = 0; i < 16; i++) begin
      if (i < bytes_left) data[8*i+:8] = pool[packet_offset[packet]+first+i];
    end
    if (beat + 1 < beats) keep = 16'hFFFF;
    else if (bytes_left >= 16) keep = 16'hFFFF;
    else keep = (16'h1 << bytes_left) - 16'h1;

    // Break TKEEP on the beat that the metadata asks for
    if (packet_keep_error[packet] == int'(beat)) begin
      if (lanes(keep) >= 3) keep[1] = 1'b0;
      else keep = 16'h0005;
    end
    if (packet_keep_beat[packet] == int'(beat)) keep = packet_keep_value[packet];

    tvalid <= 1'b1;
    tdata  <= data;
    tkeep  <= keep;
    tlast  <= (beat + 1 == beats);
    tuser  <= packet_tuser[packet];
  endtask

  // Send packets one after the other
  // One clock edge of the source
  task automatic step();
    // Restart the packet in progress after a hardware reset
    if (!rst_n) begin
      if (driving) restarts++;
      driving = 1'b0;
      beat = 0;
      idle_left = 0;
      tvalid <= 1'b0;
      return;
    end

    // Account for the beat taken at this edge
    fresh = 1'b0;
    if (driving && tready) begin
      fresh = 1'b1;
      if (beat == 0) arrival[packet] = now_cycle();
      beats_sent++;
      if (beat + 1 == beats_of(packet)) begin
        packets_sent++;
        packet++;
        driving = 1'b0;
        if (!done()) idle_left = packet_idle[packet];
        if (packets_sent % 500 == 0) note($sformatf("source: %0d packets sent", packets_sent));
      end else begin
        beat++;
      end
    end

    // Start the next packet after its idle cycles
    if (!driving && started && !done()) begin
      if (idle_left > 0) idle_left--;
      else begin
        driving = 1'b1;
        beat = 0;
        fresh = 1'b1;
      end
    end

    // Change the outputs only for a new beat, and hold them while TREADY is low
    if (driving && fresh) drive_beat();
    else if (!driving) tvalid <= 1'b0;
  endtask

  initial begin
    @(posedge clk);
    void'($urandom(seed));
    forever begin
      @(posedge clk);
      step();
    end
  end

  // Record the first-beat cycle of each packet
  task automatic write_arrivals(input string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      fail({"cannot write ", path});
      return;
    end
    foreach (arrival[i]) begin
      if (arrival[i] >= 0) $fwrite(fd, "%0d\n", arrival[i]);
    end
    $fclose(fd);
  endtask

endmodule
