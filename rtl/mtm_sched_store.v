// Scheduler queue RAM

`include "mtm_defs.vh"

module mtm_sched_store #(
    parameter QUEUE_W   = `MTM_QUEUE_W,
    parameter BEAM_W    = `MTM_BEAM_W,
    parameter CLASS_W   = QUEUE_W - BEAM_W,
    parameter LEN_W     = `MTM_LEN_W,
    parameter QUANTUM_W = 16,
    parameter DEFICIT_W = QUANTUM_W + 1
) (
    input  wire clk,
    input  wire rst_n,
    input  wire dp_rst,
    output wire init_done,

    input wire                    access_en,
    input wire                    access_we,
    input wire [     QUEUE_W-1:0] access_queue,
    input wire                    access_quantum_we,
    input wire                    access_deficit_we,
    input wire                    access_head_we,
    input wire                    access_next_we,
    input wire [       LEN_W-1:0] access_length,
    input wire [   QUANTUM_W-1:0] access_quantum,
    input wire                    access_load,
    input wire                    access_host,
    input wire                    access_sweep,
    input wire                    access_weight_we,
    input wire                    access_beam_table,
    input wire [     CLASS_W-1:0] access_class,
    input wire [`MTM_FIELD_W-1:0] access_field,

    input  wire               commit_pulse,
    output reg                bank_reg,
    output reg                sweep_active_reg,
    output wire               sweep_request,
    output wire [QUEUE_W-1:0] sweep_queue,
    input  wire               sweep_fire,
    input  wire               ram_spare,
    input  wire               sweep_spare,

    input  wire                 save_request,
    input  wire [  QUEUE_W-1:0] save_queue,
    input  wire                 save_drr,
    input  wire [DEFICIT_W-1:0] save_spendable,
    input  wire [QUANTUM_W-1:0] save_unspent,
    input  wire [    LEN_W-1:0] save_head,
    input  wire [    LEN_W-1:0] save_next,
    input  wire                 extra_request,
    input  wire [  QUEUE_W-1:0] extra_queue,
    input  wire [  CLASS_W-1:0] extra_link,
    output wire                 port_busy,

    input wire [       2*(1<<QUEUE_W)-1:0] count_reg,
    input wire [       2*(1<<QUEUE_W)-1:0] pending_reg,
    input wire [         (1<<QUEUE_W)-1:0] on_list_reg,
    input wire [         (1<<QUEUE_W)-1:0] blocked_reg,
    input wire [          (1<<BEAM_W)-1:0] cur_valid_reg,
    input wire [  (1<<BEAM_W)*CLASS_W-1:0] cur_class_reg,
    input wire [(1<<BEAM_W)*DEFICIT_W-1:0] spendable_reg,
    input wire [(1<<BEAM_W)*QUANTUM_W-1:0] quantum_reg,
    input wire [          (1<<BEAM_W)-1:0] turn_reg,

    output wire [(1<<BEAM_W)-1:0] busy,
    output wire [(1<<BEAM_W)-1:0] reading,
    output wire                   load_fire,
    output wire [     BEAM_W-1:0] load_beam,
    output wire [    CLASS_W-1:0] load_class,
    output wire [      LEN_W-1:0] load_head,
    output wire [      LEN_W-1:0] load_next,
    output wire [    CLASS_W-1:0] load_link,
    output wire                   load_drr,
    output wire [  DEFICIT_W-1:0] load_spendable,
    output wire [  QUANTUM_W-1:0] load_quantum,
    output wire                   load_dirty,
    output wire                   early_fire,
    output wire [     BEAM_W-1:0] early_beam,
    output wire [    CLASS_W-1:0] early_class,
    output wire [      LEN_W-1:0] early_head,

    output wire                 quantum_we,
    output wire [   BEAM_W-1:0] quantum_beam,
    output wire [QUANTUM_W-1:0] quantum_new,
    output wire                 weight_we,
    output wire [   BEAM_W-1:0] weight_beam,
    output wire [QUANTUM_W-1:0] weight,

    input  wire                 rsp_request,
    input  wire [`MTM_RC_W-1:0] rsp_request_code,
    input  wire                 deficit_read,
    input  wire [   BEAM_W-1:0] deficit_beam,
    input  wire [(1<<BEAM_W)*DEFICIT_W-1:0] beam_deficit_reg,
    input  wire                 rsp_busy,
    output reg                  host_rsp_valid,
    output reg  [`MTM_RC_W-1:0] host_rsp_code,
    output reg  [         63:0] host_rsp_data
);

  localparam NUM_QUEUES = 1 << QUEUE_W;
  localparam NUM_BEAMS = 1 << BEAM_W;

  localparam [QUANTUM_W-1:0] QUANTUM_RESET = 16'd1500;
  localparam [CLASS_W:0] FIRST_DRR_CLASS = 2;
  localparam [CLASS_W-1:0] CLASS_ZERO = 0;
  localparam [CLASS_W-1:0] CLASS_ONE = 1;

  // Scheduler queue word, with the quantum in two banks. The deficit field of a class 0
  // or class 1 word holds bank 0 or bank 1 of the beam weight.
  localparam SQ_QUANTUM_LSB = 0;
  localparam SQ_SHADOW_LSB = SQ_QUANTUM_LSB + QUANTUM_W;
  localparam SQ_DEFICIT_LSB = SQ_SHADOW_LSB + QUANTUM_W;
  localparam SQ_HEAD_LSB = SQ_DEFICIT_LSB + DEFICIT_W;
  localparam SQ_NEXT_LSB = SQ_HEAD_LSB + LEN_W;
  localparam SQ_LINK_LSB = SQ_NEXT_LSB + LEN_W;
  localparam SQ_W = SQ_LINK_LSB + CLASS_W;

  localparam [SQ_W-1:0] MASK_QUANTUM0 = {{(SQ_W - QUANTUM_W) {1'b0}}, {QUANTUM_W{1'b1}}};
  localparam [SQ_W-1:0] MASK_QUANTUM1 = MASK_QUANTUM0 << SQ_SHADOW_LSB;
  localparam [SQ_W-1:0] MASK_QUANTUM = MASK_QUANTUM0 | MASK_QUANTUM1;
  localparam [SQ_W-1:0] MASK_DEFICIT = {{(SQ_W - DEFICIT_W) {1'b0}}, {DEFICIT_W{1'b1}}} << SQ_DEFICIT_LSB;
  localparam [SQ_W-1:0] MASK_HEAD = {{(SQ_W - LEN_W) {1'b0}}, {LEN_W{1'b1}}} << SQ_HEAD_LSB;
  localparam [SQ_W-1:0] MASK_NEXT = {{(SQ_W - LEN_W) {1'b0}}, {LEN_W{1'b1}}} << SQ_NEXT_LSB;
  localparam [SQ_W-1:0] MASK_LINK = {{(SQ_W - CLASS_W) {1'b0}}, {CLASS_W{1'b1}}} << SQ_LINK_LSB;
  localparam [SQ_W-1:0] MASK_ALL = {SQ_W{1'b1}};

  // Initialization
  reg                     init_active_reg;
  reg                     init_full_reg;
  reg  [     QUEUE_W-1:0] init_index_reg;
  reg                     init_done_reg;

  // Write-back of the queue that a load replaces, one cycle after the load's read
  reg                     save_valid_reg;
  reg  [     QUEUE_W-1:0] save_queue_reg;
  reg                     save_drr_reg;
  reg  [   DEFICIT_W-1:0] save_spendable_reg;
  reg  [   QUANTUM_W-1:0] save_unspent_reg;
  reg  [       LEN_W-1:0] save_head_reg;
  reg  [       LEN_W-1:0] save_next_reg;

  // Link write of a join or a turn end, after the write-back when both are queued
  reg                     extra_valid_reg;
  reg  [     QUEUE_W-1:0] extra_queue_reg;
  reg  [     CLASS_W-1:0] extra_link_reg;

  // Copy of the active bank into the shadow bank after a commit
  reg     [  QUEUE_W-1:0] sweep_index_reg;
  reg                     sweep_wait_reg;
  reg                     sweep_issued_reg;
  reg     [QUANTUM_W-1:0] sweep_weight_reg;
  reg                     copy_valid_reg;
  reg     [  QUEUE_W-1:0] copy_queue_reg;
  reg     [QUANTUM_W-1:0] copy_quantum_reg;
  reg                     copy_weight_reg;
  reg     [          3:0] sweep_stall_reg;
  wire                    sweep_urgent = &sweep_stall_reg;
  reg     [NUM_BEAMS-1:0] written_reg;

  // Read pipeline
  reg                     b_valid_reg;
  reg                     b_host_reg;
  reg                     b_sweep_reg;
  reg                     b_unwritten_reg;
  reg                     b_beam_table_reg;
  reg  [      BEAM_W-1:0] b_beam_reg;
  reg  [     CLASS_W-1:0] b_class_reg;
  reg  [`MTM_FIELD_W-1:0] b_field_reg;
  reg                     c_valid_reg;
  reg                     c_host_reg;
  reg                     c_sweep_reg;
  reg                     c_unwritten_reg;
  reg                     c_beam_table_reg;
  reg  [      BEAM_W-1:0] c_beam_reg;
  reg  [     CLASS_W-1:0] c_class_reg;
  reg  [`MTM_FIELD_W-1:0] c_field_reg;
  reg  [        SQ_W-1:0] word_reg;
  reg  [   QUANTUM_W-1:0] c_held_quantum_reg;
  wire [        SQ_W-1:0] ram_rdata;

  assign init_done = init_done_reg;
  assign port_busy = save_valid_reg || extra_valid_reg || (copy_valid_reg && sweep_urgent);

  // Initialize the RAM
  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_full_reg   <= 1'b1;
      init_index_reg  <= {QUEUE_W{1'b0}};
      init_done_reg   <= 1'b0;
    end else if (dp_rst) begin
      init_active_reg <= 1'b1;
      init_full_reg   <= init_full_reg && init_active_reg;
      init_index_reg  <= {QUEUE_W{1'b0}};
      init_done_reg   <= 1'b0;
    end else if (init_active_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (&init_index_reg) begin
        init_active_reg <= 1'b0;
        init_done_reg   <= 1'b1;
      end
    end
  end

  // Queue the write-back and the link write. Their fields are taken whenever nothing is
  // queued, which keeps the request decode off the data registers.
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      save_valid_reg  <= 1'b0;
      extra_valid_reg <= 1'b0;
    end else begin
      save_valid_reg  <= save_request;
      extra_valid_reg <= extra_request || (extra_valid_reg && save_valid_reg);
    end
    if (!save_valid_reg) begin
      save_queue_reg     <= save_queue;
      save_drr_reg       <= save_drr;
      save_spendable_reg <= save_spendable;
      save_unspent_reg   <= save_unspent;
      save_head_reg      <= save_head;
      save_next_reg      <= save_next;
    end
    if (!extra_valid_reg) begin
      extra_queue_reg <= extra_queue;
      extra_link_reg  <= extra_link;
    end
  end

  // Scheduler queue RAM
  wire ram_en;
  wire ram_we;
  wire [QUEUE_W-1:0] ram_addr;
  wire [SQ_W-1:0] ram_wdata;
  wire [SQ_W-1:0] ram_wmask;

  wire init_weight_word = {1'b0, init_index_reg[CLASS_W-1:0]} < FIRST_DRR_CLASS;
  wire [SQ_W-1:0] init_word = ({{(SQ_W - QUANTUM_W) {1'b0}}, QUANTUM_RESET} << SQ_QUANTUM_LSB) |
                              ({{(SQ_W - QUANTUM_W) {1'b0}}, QUANTUM_RESET} << SQ_SHADOW_LSB) |
                              (init_weight_word ?
                               ({{(SQ_W - QUANTUM_W) {1'b0}}, QUANTUM_RESET} << SQ_DEFICIT_LSB) :
                               {SQ_W{1'b0}});
  wire [SQ_W-1:0] init_keep = MASK_QUANTUM | (init_weight_word ? MASK_DEFICIT : {SQ_W{1'b0}});
  wire [SQ_W-1:0] extra_word = {{(SQ_W - CLASS_W) {1'b0}}, extra_link_reg} << SQ_LINK_LSB;
  wire [DEFICIT_W-1:0] save_deficit = save_spendable_reg -
                                      {{(DEFICIT_W - QUANTUM_W) {1'b0}}, save_unspent_reg};
  wire [   SQ_W-1:0] save_word = ({{(SQ_W - DEFICIT_W) {1'b0}}, save_deficit} << SQ_DEFICIT_LSB) |
                                 ({{(SQ_W - LEN_W) {1'b0}}, save_head_reg} << SQ_HEAD_LSB) |
                                 ({{(SQ_W - LEN_W) {1'b0}}, save_next_reg} << SQ_NEXT_LSB);
  wire [   SQ_W-1:0] save_mask = save_drr_reg ? (MASK_DEFICIT | MASK_HEAD | MASK_NEXT) :
                                               (MASK_HEAD | MASK_NEXT);
  wire [   SQ_W-1:0] access_word = ({{(SQ_W - QUANTUM_W) {1'b0}}, access_quantum} << SQ_QUANTUM_LSB) |
                                   ({{(SQ_W - QUANTUM_W) {1'b0}}, access_quantum} << SQ_SHADOW_LSB) |
                                   (access_weight_we ?
                                    ({{(SQ_W - QUANTUM_W) {1'b0}}, access_quantum} << SQ_DEFICIT_LSB) :
                                    {SQ_W{1'b0}}) |
                                   ({{(SQ_W - LEN_W) {1'b0}}, access_length} << SQ_HEAD_LSB) |
                                   ({{(SQ_W - LEN_W) {1'b0}}, access_length} << SQ_NEXT_LSB);
  wire [   SQ_W-1:0] shadow_quantum_mask = bank_reg ? MASK_QUANTUM0 : MASK_QUANTUM1;
  wire [   SQ_W-1:0] access_mask = (access_quantum_we ? shadow_quantum_mask : {SQ_W{1'b0}}) |
                                   (access_weight_we ? MASK_DEFICIT : {SQ_W{1'b0}}) |
                                   (access_deficit_we ? MASK_DEFICIT : {SQ_W{1'b0}}) |
                                   (access_head_we ? MASK_HEAD : {SQ_W{1'b0}}) |
                                   (access_next_we ? MASK_NEXT : {SQ_W{1'b0}});
  wire [SQ_W-1:0] copy_word = ({{(SQ_W - QUANTUM_W) {1'b0}}, copy_quantum_reg} << SQ_QUANTUM_LSB) |
                              ({{(SQ_W - QUANTUM_W) {1'b0}}, copy_quantum_reg} << SQ_SHADOW_LSB) |
                              ({{(SQ_W - QUANTUM_W) {1'b0}}, sweep_weight_reg} << SQ_DEFICIT_LSB);
  wire [SQ_W-1:0] copy_mask = shadow_quantum_mask | (copy_weight_reg ? MASK_DEFICIT : {SQ_W{1'b0}});
  wire queued_write = init_active_reg || save_valid_reg || extra_valid_reg;

  // Take the sweep's reads and copy writes in cycles that the engine leaves to the RAM,
  // so that a commit costs no decision. A sweep that has waited too long takes the
  // engine and the port instead.
  wire sweep_due = sweep_active_reg && !sweep_wait_reg && !sweep_issued_reg && !copy_valid_reg;
  wire sweep_read = sweep_due && !sweep_urgent && sweep_spare && !queued_write;
  wire copy_write = copy_valid_reg && !queued_write && (sweep_urgent || ram_spare);
  wire port_write = queued_write || copy_write;

  assign ram_en = port_write || access_en || sweep_read;
  assign ram_we = port_write || access_we;
  assign ram_addr = init_active_reg ? init_index_reg :
                    save_valid_reg ? save_queue_reg :
                    extra_valid_reg ? extra_queue_reg :
                    copy_write ? copy_queue_reg : sweep_read ? sweep_queue : access_queue;
  assign ram_wdata = init_active_reg ? init_word : save_valid_reg ? save_word :
                     extra_valid_reg ? extra_word : copy_write ? copy_word : access_word;
  assign ram_wmask = init_active_reg ? (init_full_reg ? MASK_ALL : ~init_keep) :
                     save_valid_reg ? save_mask : extra_valid_reg ? MASK_LINK :
                     copy_write ? copy_mask : access_mask;

  mtm_ram_sp #(
      .DEPTH         (NUM_QUEUES),
      .WIDTH         (SQ_W),
      .PARTIAL_WRITES(1)
  ) u_queue_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .wmask(ram_wmask),
      .rdata(ram_rdata)
  );

  // Carry reads through stages B and C
  wire access_read = access_load || access_host || access_sweep || sweep_read;
  wire [BEAM_W-1:0] read_beam = sweep_read ? sweep_queue[QUEUE_W-1:CLASS_W] :
                                              access_queue[QUEUE_W-1:CLASS_W];
  wire [CLASS_W-1:0] read_class = sweep_read ? sweep_queue[CLASS_W-1:0] : access_class;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= access_read;
      c_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (access_read) begin
      b_host_reg  <= access_host;
      b_sweep_reg <= access_sweep || sweep_read;
      b_unwritten_reg <= (access_sweep || sweep_read) &&
                         !written_reg[sweep_index_reg[QUEUE_W-1:CLASS_W]];
      b_beam_table_reg <= access_beam_table;
      b_beam_reg  <= read_beam;
      b_class_reg <= read_class;
      b_field_reg <= access_field;
    end
    if (b_valid_reg) begin
      c_host_reg  <= b_host_reg;
      c_sweep_reg <= b_sweep_reg;
      c_unwritten_reg <= b_sweep_reg && b_unwritten_reg;
      c_beam_table_reg <= b_beam_table_reg;
      c_beam_reg  <= b_beam_reg;
      c_class_reg <= b_class_reg;
      c_field_reg <= b_field_reg;
      word_reg    <= ram_rdata;
      c_held_quantum_reg <= quantum_reg[b_beam_reg*QUANTUM_W+:QUANTUM_W];
    end
  end

  // Mark beams with a read in flight. A copy read of a beam whose weight and quanta
  // were not written since the copy before finds both banks equal and changes nothing,
  // so it is left out.
  genvar beam;
  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_busy
      wire [BEAM_W-1:0] beam_id = beam;
      assign busy[beam] = (b_valid_reg && b_beam_reg == beam_id && !b_unwritten_reg) ||
                          (c_valid_reg && c_beam_reg == beam_id && !c_unwritten_reg);

      // Mark a beam whose state a read in flight can still change. A host or copy read
      // counts as done in its last cycle, because the registered eligibility is read from
      // the next cycle on.
      assign reading[beam] = (b_valid_reg && b_beam_reg == beam_id && !b_unwritten_reg) ||
                             (c_valid_reg && c_beam_reg == beam_id && !c_host_reg && !c_sweep_reg);
    end
  endgenerate

  // Apply a load in stage C. A link written after the read was issued is taken from the
  // queued link write.
  wire [QUANTUM_W-1:0] word_quantum0 = word_reg[SQ_QUANTUM_LSB+:QUANTUM_W];
  wire [QUANTUM_W-1:0] word_quantum1 = word_reg[SQ_SHADOW_LSB+:QUANTUM_W];
  wire [QUANTUM_W-1:0] word_quantum = bank_reg ? word_quantum1 : word_quantum0;
  wire [QUANTUM_W-1:0] word_shadow = bank_reg ? word_quantum0 : word_quantum1;
  wire [DEFICIT_W-1:0] word_deficit = word_reg[SQ_DEFICIT_LSB+:DEFICIT_W];
  wire [LEN_W-1:0] word_head = word_reg[SQ_HEAD_LSB+:LEN_W];
  wire [LEN_W-1:0] word_next = word_reg[SQ_NEXT_LSB+:LEN_W];
  wire [CLASS_W-1:0] word_link = word_reg[SQ_LINK_LSB+:CLASS_W];
  wire [QUEUE_W-1:0] c_queue = {c_beam_reg, c_class_reg};
  wire c_drr = {1'b0, c_class_reg} >= FIRST_DRR_CLASS;
  wire c_turn = turn_reg[c_beam_reg];
  wire [1:0] c_count = count_reg[c_queue*2+:2];
  wire c_leave = blocked_reg[c_queue] || (c_count == 2'd0 && pending_reg[c_queue*2+:2] != 2'd2);
  wire [DEFICIT_W-1:0] c_quantum = {{(DEFICIT_W - QUANTUM_W) {1'b0}}, word_quantum};
  wire [DEFICIT_W-1:0] c_spendable = word_deficit + (c_turn ? {DEFICIT_W{1'b0}} : c_quantum);

  assign load_fire = c_valid_reg && !c_host_reg && !c_sweep_reg;
  assign load_beam = c_beam_reg;
  assign load_class = c_class_reg;
  assign load_head = word_head;
  assign load_next = word_next;
  assign load_link = (extra_valid_reg && extra_queue_reg == c_queue) ? extra_link_reg : word_link;
  assign load_drr = c_drr;
  assign load_spendable = c_spendable;
  assign load_quantum = word_quantum;
  assign load_dirty = c_drr && (c_leave || (c_count != 2'd0 &&
                      {{(DEFICIT_W - LEN_W) {1'b0}}, word_head} > c_spendable));

  // Copy the active bank into the shadow bank after a commit. The sweep visits the word
  // of a beam's active weight bank before the word of its shadow bank, which takes the
  // weight from the first visit. A read lost to a datapath reset is issued again. The
  // index wraps to 0 at the end of every sweep, so a commit starts it from there.
  wire [QUEUE_W-1:0] sweep_step = sweep_index_reg + 1'b1;
  wire sweep_back = c_valid_reg && c_sweep_reg && !dp_rst;
  wire [CLASS_W-1:0] active_class = bank_reg ? CLASS_ONE : CLASS_ZERO;
  wire [CLASS_W-1:0] shadow_class = bank_reg ? CLASS_ZERO : CLASS_ONE;
  wire c_weight_active = c_class_reg == active_class;
  wire c_weight_shadow = c_class_reg == shadow_class;
  wire c_current = cur_valid_reg[c_beam_reg] &&
                   cur_class_reg[c_beam_reg*CLASS_W+:CLASS_W] == c_class_reg;

  assign sweep_request = sweep_due && sweep_urgent;
  wire sweep_ending = sweep_active_reg && sweep_issued_reg && !copy_valid_reg;
  wire [CLASS_W-1:0] bank_class = bank_reg ? CLASS_ONE : CLASS_ZERO;

  assign sweep_queue = {sweep_index_reg[QUEUE_W-1:CLASS_W], sweep_index_reg[CLASS_W-1:0] ^ bank_class};

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_reg         <= 1'b0;
      sweep_active_reg <= 1'b0;
      sweep_index_reg  <= {QUEUE_W{1'b0}};
      sweep_wait_reg   <= 1'b0;
      sweep_issued_reg <= 1'b0;
      copy_valid_reg   <= 1'b0;
    end else begin
      if (commit_pulse && !sweep_active_reg) begin
        bank_reg         <= ~bank_reg;
        sweep_active_reg <= 1'b1;
        sweep_issued_reg <= 1'b0;
      end else if (sweep_ending) begin
        sweep_active_reg <= 1'b0;
      end
      if (dp_rst) begin
        sweep_wait_reg <= 1'b0;
      end else if (sweep_fire || sweep_read) begin
        sweep_wait_reg <= 1'b1;
      end else if (sweep_back) begin
        sweep_wait_reg  <= 1'b0;
        sweep_index_reg <= sweep_step;
        if (&sweep_index_reg) begin
          sweep_issued_reg <= 1'b1;
        end
      end
      if (sweep_back) begin
        copy_valid_reg <= 1'b1;
      end else if (copy_write) begin
        copy_valid_reg <= 1'b0;
      end
    end
    if (sweep_back) begin
      copy_queue_reg <= c_queue;
      copy_quantum_reg <= word_quantum;
      copy_weight_reg  <= c_weight_shadow;
    end
    if (sweep_back && c_weight_active) begin
      sweep_weight_reg <= word_deficit[QUANTUM_W-1:0];
    end
  end

  // Note the beams whose weight or a quantum the host wrote since the copy before. Writes
  // return BUSY from the cycle after the commit to the end of the copy, so the bits that
  // a commit finds serve its copy and are cleared as it ends.
  wire param_write = access_we && (access_quantum_we || access_weight_we);
  wire [BEAM_W-1:0] access_beam = access_queue[QUEUE_W-1:CLASS_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {NUM_BEAMS{1'b0}};
    end else begin
      if (sweep_ending) begin
        written_reg <= {NUM_BEAMS{1'b0}};
      end
      if (param_write) begin
        written_reg[access_beam] <= 1'b1;
      end
    end
  end

  // Count the cycles that a due read or a queued copy write has waited
  wire sweep_stalled = (sweep_due && !sweep_read && !sweep_fire) || (copy_valid_reg && !copy_write);

  always @(posedge clk) begin
    if (!rst_n || !sweep_stalled) begin
      sweep_stall_reg <= 4'd0;
    end else if (!sweep_urgent) begin
      sweep_stall_reg <= sweep_stall_reg + 1'b1;
    end
  end

  // Refresh the weight and the current quantum that the beams keep in registers, for a
  // beam written since the copy before. A quantum equal to the one in force is not sent,
  // because each one sent starts a retune that holds the grants. The value in force is
  // taken in stage B, where the busy beam keeps every other write off it.
  assign weight_we = sweep_back && !c_unwritten_reg && c_weight_active;
  assign weight_beam = c_beam_reg;
  assign weight = word_deficit[QUANTUM_W-1:0];
  assign quantum_we = sweep_back && !c_unwritten_reg && c_drr && c_current &&
                      word_quantum != c_held_quantum_reg;
  assign quantum_beam = c_beam_reg;
  assign quantum_new = word_quantum;

  // Tell the beams in stage B which queue a load will apply and its head, from the RAM's
  // output, so that the beam can be granted in the cycle that the load applies
  assign early_fire = b_valid_reg && !b_host_reg && !b_sweep_reg;
  assign early_beam = b_beam_reg;
  assign early_class = b_class_reg;
  assign early_head = ram_rdata[SQ_HEAD_LSB+:LEN_W];

  // Pick the host read result. The current queue holds its deficit with the quantum of a
  // turn that has not popped yet, which the host does not see.
  wire host_is_cur = cur_valid_reg[c_beam_reg] &&
                     cur_class_reg[c_beam_reg*CLASS_W+:CLASS_W] == c_class_reg;
  wire [DEFICIT_W-1:0] cur_deficit = spendable_reg[c_beam_reg*DEFICIT_W+:DEFICIT_W] -
      (c_turn ? {DEFICIT_W{1'b0}} :
                {{(DEFICIT_W - QUANTUM_W) {1'b0}}, quantum_reg[c_beam_reg*QUANTUM_W+:QUANTUM_W]});
  reg [63:0] c_host_data;

  always @(*) begin
    c_host_data = 64'd0;
    if (c_beam_table_reg) begin
      c_host_data[QUANTUM_W-1:0] = word_deficit[QUANTUM_W-1:0];
    end else if (c_field_reg == `MTM_FLD_SQ_QUANTUM) begin
      c_host_data[QUANTUM_W-1:0] = word_shadow;
    end else if (c_drr && host_is_cur) begin
      c_host_data[DEFICIT_W-1:0] = cur_deficit;
    end else if (c_drr && on_list_reg[c_queue]) begin
      c_host_data[DEFICIT_W-1:0] = word_deficit;
    end
  end

  // Answer a beam deficit read in the next cycle, from the registered beam
  reg              deficit_read_reg;
  reg [BEAM_W-1:0] deficit_beam_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      deficit_read_reg <= 1'b0;
    end else begin
      deficit_read_reg <= deficit_read;
    end
    deficit_beam_reg <= deficit_beam;
  end

  // Answer the host
  wire host_read_lost = dp_rst && ((b_valid_reg && b_host_reg) || (c_valid_reg && c_host_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      host_rsp_valid <= 1'b0;
      host_rsp_code  <= `MTM_RC_OK;
      host_rsp_data  <= 64'd0;
    end else begin
      host_rsp_valid <= 1'b0;
      if (rsp_busy || host_read_lost) begin
        host_rsp_valid <= 1'b1;
        host_rsp_code  <= `MTM_RC_BUSY;
        host_rsp_data  <= 64'd0;
      end else if (c_valid_reg && c_host_reg) begin
        host_rsp_valid <= 1'b1;
        host_rsp_code  <= `MTM_RC_OK;
        host_rsp_data  <= c_host_data;
      end else if (deficit_read_reg) begin
        host_rsp_valid <= 1'b1;
        host_rsp_code  <= `MTM_RC_OK;
        host_rsp_data  <= {{(64 - DEFICIT_W) {1'b0}},
                           beam_deficit_reg[deficit_beam_reg*DEFICIT_W+:DEFICIT_W]};
      end else if (rsp_request) begin
        host_rsp_valid <= 1'b1;
        host_rsp_code  <= rsp_request_code;
        host_rsp_data  <= 64'd0;
      end
    end
  end

endmodule
