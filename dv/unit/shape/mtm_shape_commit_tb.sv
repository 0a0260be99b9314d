// Shaper commit test

`timescale 1ns / 1ps

module mtm_shape_commit_tb #(
    parameter int QUEUE_W = 8,
    parameter int BEAM_W  = 5
);

  localparam int NB = 1 << BEAM_W;
  localparam int LEN_W = 14;
  localparam int MAX_VALUE = 24'hFFFFFF;
  localparam int DEPTH = 65536;
  localparam int COMMITS = 24;
  localparam int WATCH = 256;

  localparam int TBL_BEAM = 6;
  localparam int OP_WRITE = 1;
  localparam int RC_OK = 0;
  localparam int RC_BUSY = 1;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic                  rst_n;
  logic                  dp_rst;
  wire                   init_done;
  logic                  dc_valid;
  logic [   QUEUE_W-1:0] dc_queue;
  logic [     LEN_W-1:0] dc_length;
  wire  [(1<<QUEUE_W)-1:0] sh_queue_ok;
  wire  [        NB-1:0] sh_cir_ok;
  wire  [        NB-1:0] sh_pir_ok;
  wire                   sh_link_ok;
  logic                  sc_valid;
  logic [    BEAM_W-1:0] sc_beam;
  logic [     LEN_W-1:0] sc_length;
  logic [     LEN_W-1:0] sc_sent;
  wire  [           1:0] ch_free_count;
  logic                  commit_pulse;
  wire                   shadow_busy;
  logic                  host_req_valid;
  wire                   host_req_ready;
  logic [           3:0] host_req_table;
  logic [           3:0] host_req_op;
  logic [           7:0] host_req_field;
  logic [          15:0] host_req_index;
  logic [          63:0] host_req_data;
  wire                   host_rsp_valid;
  wire  [           3:0] host_rsp_code;
  wire  [          63:0] host_rsp_data;

  mtm_shape #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_rst        (dp_rst),
      .init_done     (init_done),
      .dc_valid      (dc_valid),
      .dc_queue      (dc_queue),
      .dc_length     (dc_length),
      .sh_queue_ok   (sh_queue_ok),
      .sh_cir_ok     (sh_cir_ok),
      .sh_pir_ok     (sh_pir_ok),
      .sh_link_ok    (sh_link_ok),
      .sc_valid      (sc_valid),
      .sc_beam       (sc_beam),
      .sc_length     (sc_length),
      .sc_sent       (sc_sent),
      .ch_free_count (ch_free_count),
      .commit_pulse  (commit_pulse),
      .shadow_busy   (shadow_busy),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req_table(host_req_table),
      .host_req_op   (host_req_op),
      .host_req_field(host_req_field),
      .host_req_index(host_req_index),
      .host_req_data (host_req_data),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_code (host_rsp_code),
      .host_rsp_data (host_rsp_data)
  );

  longint cycle;
  int errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic fail(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors >= 10) begin
      $display("TEST FAILED");
      $finish(1);
    end
  endtask

  // Write one beam field, again after every BUSY answer
  task automatic beam_write(input int field, input int beam, input longint value);
    int code;
    do begin
      while (shadow_busy) @(negedge clk);
      @(negedge clk);
      host_req_valid <= 1'b1;
      host_req_table <= TBL_BEAM[3:0];
      host_req_op    <= OP_WRITE[3:0];
      host_req_field <= field[7:0];
      host_req_index <= beam[15:0];
      host_req_data  <= value;
      do @(posedge clk); while (!host_req_ready);
      @(negedge clk);
      host_req_valid <= 1'b0;
      while (!host_rsp_valid) @(posedge clk);
      code = host_rsp_code;
      if (code != RC_OK && code != RC_BUSY) begin
        fail($sformatf("write of beam %0d field %0d returned %0d", beam, field, code));
      end
    end while (code == RC_BUSY);
  endtask

  // Commit in the first cycle with the banks synchronized
  task automatic commit();
    @(negedge clk);
    while (shadow_busy) @(negedge clk);
    commit_pulse <= 1'b1;
    @(negedge clk);
    commit_pulse <= 1'b0;
  endtask

  initial begin
    int dropped;

    // Reset with every input idle
    rst_n          = 1'b0;
    dp_rst         = 1'b0;
    dc_valid       = 1'b0;
    dc_queue       = '0;
    dc_length      = '0;
    sc_valid       = 1'b0;
    sc_beam        = '0;
    sc_length      = '0;
    sc_sent        = '0;
    commit_pulse   = 1'b0;
    host_req_valid = 1'b0;
    host_req_table = '0;
    host_req_op    = '0;
    host_req_field = '0;
    host_req_index = '0;
    host_req_data  = '0;
    cycle          = 0;
    errors         = 0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
    $display("init done at cycle %0d", cycle);

    // Give every beam full-scale rates and deep buckets
    for (int beam = 0; beam < NB; beam++) begin
      beam_write(0, beam, MAX_VALUE);
      beam_write(1, beam, MAX_VALUE);
      beam_write(2, beam, DEPTH);
      beam_write(3, beam, DEPTH);
    end
    commit();
    $display("beams committed at cycle %0d", cycle);

    // Wait for the buckets to fill
    repeat (2 * DEPTH / 16 + 1000) @(negedge clk);
    for (int beam = 0; beam < NB; beam++) begin
      if (!sh_cir_ok[beam] || !sh_pir_ok[beam]) begin
        fail($sformatf("beam %0d bits %b%b with a full bucket", beam, sh_cir_ok[beam],
                       sh_pir_ok[beam]));
      end
    end

    // Change beam 0 only, commit, and watch the bits of every other beam
    for (int round = 0; round < COMMITS; round++) begin
      beam_write(0, 0, (round % 2 == 0) ? MAX_VALUE - 1 : MAX_VALUE);
      fork
        commit();
        begin
          dropped = 0;
          repeat (WATCH) begin
            @(negedge clk);
            for (int beam = 1; beam < NB; beam++) begin
              if (!sh_cir_ok[beam] || !sh_pir_ok[beam]) dropped++;
            end
          end
        end
      join
      $display("commit %0d at cycle %0d: %0d beam-cycles without a bit on unchanged beams",
               round, cycle, dropped);
      if (dropped != 0) begin
        fail($sformatf("commit %0d cleared the bits of beams whose parameters it kept", round));
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Stop a hung run
  initial begin
    #50ms;
    $display("TEST FAILED");
    $display("ERROR: watchdog expired at cycle %0d", cycle);
    $finish(1);
  end

endmodule
