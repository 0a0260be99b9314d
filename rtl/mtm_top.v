// Malaga-TM top level

`include "mtm_defs.vh"

module mtm_top #(
    parameter QUEUE_W   = `MTM_QUEUE_W,
    parameter BEAM_W    = `MTM_BEAM_W,
    parameter BUF_W     = `MTM_BUF_W,
    parameter REC_W     = `MTM_REC_W,
    parameter ENT_W     = `MTM_ENT_W,
    parameter POLICER_W = `MTM_POLICER_W,
    parameter GROUP_W   = `MTM_GROUP_W
) (
    input wire clk,
    input wire rst_n,

    // Packet input
    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,
    input  wire [   `MTM_DATA_W-1:0]   s_axis_tdata,
    input  wire [   `MTM_KEEP_W-1:0]   s_axis_tkeep,
    input  wire                        s_axis_tlast,
    input  wire [`MTM_TUSER_IN_W-1:0]  s_axis_tuser,

    // Packet output
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [    `MTM_DATA_W-1:0]  m_axis_tdata,
    output wire [    `MTM_KEEP_W-1:0]  m_axis_tkeep,
    output wire                        m_axis_tlast,
    output wire [   `MTM_TDEST_W-1:0]  m_axis_tdest,
    output wire [`MTM_TUSER_OUT_W-1:0] m_axis_tuser,

    // Beam flow control
    input wire [(1<<BEAM_W)-1:0] xoff,

    // Packet buffer memory
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `MTM_AXI_ID_W-1:0] m_axi_awid,
    output wire [`MTM_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [    `MTM_DATA_W-1:0] m_axi_wdata,
    output wire [    `MTM_KEEP_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [  `MTM_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `MTM_AXI_ID_W-1:0] m_axi_arid,
    output wire [`MTM_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `MTM_AXI_ID_W-1:0] m_axi_rid,
    input  wire [    `MTM_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,

    // Host registers
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`MTM_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`MTM_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,

    output wire irq
);

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam TIME_W = `MTM_TIME_W;
  localparam DATA_W = `MTM_DATA_W;
  localparam KEEP_W = `MTM_KEEP_W;
  localparam CNT_W = `MTM_BUF_COUNT_W;

  // Configuration and datapath control
  wire [         8:0] cfg_buffer_base;
  wire [  TIME_W-1:0] cfg_age_limit;
  wire [  TIME_W-1:0] time_now;
  wire [         3:0] cfg_alpha;
  wire                dp_stop;
  wire                dp_rst;
  wire                accept_enable;
  wire                all_init_done;
  wire                enq_bready;
  wire                deq_rready;
  wire                intake_init_done;
  wire                admit_init_done;
  wire                alloc_init_done;
  wire                enq_init_done;
  wire                qman_init_done;
  wire                sched_init_done;
  wire                shape_init_done;
  wire                enq_idle;
  wire                deq_idle;
  wire                alloc_fatal;
  wire                enq_fatal;
  wire                qman_fatal;
  wire [BUF_W:0]      free_buffers;

  // Host table access
  wire [`MTM_TABLE_W-1:0] host_req_table;
  wire [   `MTM_OP_W-1:0] host_req_op;
  wire [`MTM_FIELD_W-1:0] host_req_field;
  wire [            15:0] host_req_index;
  wire [            63:0] host_req_data;
  wire                    admit_host_req_valid;
  wire                    admit_host_req_ready;
  wire                    admit_host_rsp_valid;
  wire [   `MTM_RC_W-1:0] admit_host_rsp_code;
  wire [            63:0] admit_host_rsp_data;
  wire                    sched_host_req_valid;
  wire                    sched_host_req_ready;
  wire                    sched_host_rsp_valid;
  wire [   `MTM_RC_W-1:0] sched_host_rsp_code;
  wire [            63:0] sched_host_rsp_data;
  wire                    qman_host_req_valid;
  wire                    qman_host_req_ready;
  wire                    qman_host_rsp_valid;
  wire [   `MTM_RC_W-1:0] qman_host_rsp_code;
  wire [            63:0] qman_host_rsp_data;
  wire                    shape_host_req_valid;
  wire                    shape_host_req_ready;
  wire                    shape_host_rsp_valid;
  wire [   `MTM_RC_W-1:0] shape_host_rsp_code;
  wire [            63:0] shape_host_rsp_data;
  wire                    intake_host_req_valid;
  wire                    intake_host_req_ready;
  wire                    intake_host_rsp_valid;
  wire [   `MTM_RC_W-1:0] intake_host_rsp_code;
  wire [            63:0] intake_host_rsp_data;
  wire                    stats_host_req_valid;
  wire                    stats_host_req_ready;
  wire                    stats_host_rsp_valid;
  wire [   `MTM_RC_W-1:0] stats_host_rsp_code;
  wire [            63:0] stats_host_rsp_data;

  // Control outputs to the units
  wire [            15:0] cfg_lfsr_seed;
  wire                    lfsr_load;
  wire                    commit_pulse;
  wire                    shape_shadow_busy;
  wire                    sched_shadow_busy;
  wire [`MTM_IRQ_W-1:0]   irq_event;

  // Integrity registers
  wire                       cfg_scrub_en;
  wire                       cfg_audit_en;
  wire [`MTM_ERR_RAM_W-1:0] inject_ram;
  wire                       inject_double;
  wire                       inject_arm;
  wire                       inject_done;
  wire [               31:0] errlog_head;
  wire [                4:0] errlog_count;
  wire                       errlog_overflow;
  wire                       errlog_pop;
  wire [               31:0] scrub_corrected;
  wire [               31:0] scrub_uncorrectable;
  wire [               31:0] audit_status;
  wire [               31:0] audit_held;

  // Integrity unit connections
  wire                      link_sc_req_valid;
  wire                      link_sc_req_ready;
  wire [         BUF_W-1:0] link_sc_req_index;
  wire                      link_sc_rsp_valid;
  wire                      link_sc_rsp_single;
  wire                      link_sc_rsp_double;
  wire                      record_sc_req_valid;
  wire                      record_sc_req_ready;
  wire [         REC_W-1:0] record_sc_req_index;
  wire                      record_sc_rsp_valid;
  wire                      record_sc_rsp_single;
  wire                      record_sc_rsp_double;
  wire                      entry_sc_req_valid;
  wire                      entry_sc_req_ready;
  wire [         ENT_W-1:0] entry_sc_req_index;
  wire                      entry_sc_rsp_valid;
  wire                      entry_sc_rsp_single;
  wire                      entry_sc_rsp_double;
  wire                      link_inject_done;
  wire                      record_inject_done;
  wire                      entry_inject_done;
  wire                      read_error_valid;
  wire [`MTM_ERR_RAM_W-1:0] read_error_ram;
  wire [              15:0] read_error_index;
  wire [       QUEUE_W-1:0] read_error_queue;
  wire                      dec_error_valid;
  wire [         REC_W-1:0] dec_error_record;
  wire [       QUEUE_W-1:0] dec_error_queue;
  wire                      entry_error_valid;
  wire [         ENT_W-1:0] entry_error_index;
  wire                      walk_error_valid;
  wire [         BUF_W-1:0] walk_error_buffer;
  wire                      qr_valid;
  wire                      qr_ready;
  wire [       QUEUE_W-1:0] qr_queue;
  wire [           BUF_W:0] held_buffers;
  wire                      datapath_quiet;
  wire                      integ_irq_ecc_single;
  wire                      integ_irq_ecc_double;
  wire                      integ_irq_errlog;
  wire                      integ_irq_errlog_overflow;
  wire                      integ_irq_audit;
  wire                      any_fatal;
  wire                      quarantine_event;

  // Global counter events
  wire              meta_error;

  // Statistics events of enq, qman and deq
  wire                   enq_ev_valid;
  wire [  `MTM_EV_W-1:0] enq_ev_kind;
  wire [`MTM_DROP_W-1:0] enq_ev_reason;
  wire [    QUEUE_W-1:0] enq_ev_queue;
  wire [            1:0] enq_ev_color;
  wire [      LEN_W-1:0] enq_ev_length;
  wire                   qman_ev_valid;
  wire [  `MTM_EV_W-1:0] qman_ev_kind;
  wire [`MTM_DROP_W-1:0] qman_ev_reason;
  wire [    QUEUE_W-1:0] qman_ev_queue;
  wire [            1:0] qman_ev_color;
  wire [      LEN_W-1:0] qman_ev_length;
  wire                   enq_ev_free;
  wire                   qman_ev_room;
  wire                   deq_ev_free;
  wire                   deq_ev_valid;
  wire [  `MTM_EV_W-1:0] deq_ev_kind;
  wire [`MTM_DROP_W-1:0] deq_ev_reason;
  wire [    QUEUE_W-1:0] deq_ev_queue;
  wire [            1:0] deq_ev_color;
  wire [      LEN_W-1:0] deq_ev_length;
  wire                   stats_snapshot_done;
  wire                   stats_init_done;

  // Header from intake to admit
  wire                     hdr_valid;
  wire                     hdr_ready;
  wire [      QUEUE_W-1:0] hdr_queue;
  wire [       BEAM_W-1:0] hdr_beam;
  wire                     hdr_mcast;
  wire [      GROUP_W-1:0] hdr_group;
  wire [`MTM_COLOR_W-1:0]  hdr_color;
  wire [        LEN_W-1:0] hdr_length;
  wire                     hdr_policed;
  wire [              3:0] hdr_ip_version;
  wire [              1:0] hdr_ecn;

  // Statistics events from intake
  wire                     intake_ev_valid;
  wire [    `MTM_EV_W-1:0] intake_ev_kind;
  wire [  `MTM_DROP_W-1:0] intake_ev_reason;
  wire [      QUEUE_W-1:0] intake_ev_queue;
  wire [ `MTM_COLOR_W-1:0] intake_ev_color;
  wire [       LEN_W-1:0] intake_ev_length;

  // Beats from intake to admit
  wire              ib_valid;
  wire              ib_ready;
  wire [DATA_W-1:0] ib_data;
  wire [KEEP_W-1:0] ib_keep;
  wire              ib_last;
  wire              ib_len_error;

  // Admitted packets from admit to enq
  wire                    pk_valid;
  wire                    pk_ready;
  wire [      DATA_W-1:0] pk_data;
  wire [      KEEP_W-1:0] pk_keep;
  wire                    pk_last;
  wire                    pk_len_error;
  wire                    pk_first;
  wire [     CLASS_W-1:0] pk_class;
  wire [   NUM_BEAMS-1:0] pk_copy_mask;
  wire [`MTM_REFCNT_W-1:0] pk_copies;
  wire [     QUEUE_W-1:0] pk_owner;
  wire [       LEN_W-1:0] pk_length;
  wire [`MTM_COLOR_W-1:0] pk_color;
  wire                    pk_marked;

  // Drop events of admit, one per dropped copy, for the statistics
  wire                    admit_ev_valid;
  wire [   `MTM_EV_W-1:0] admit_ev_kind;
  wire [ `MTM_DROP_W-1:0] admit_ev_reason;
  wire [     QUEUE_W-1:0] admit_ev_queue;
  wire [`MTM_COLOR_W-1:0] admit_ev_color;
  wire [       LEN_W-1:0] admit_ev_length;

  // Releases from the record engine to admit
  wire               rl_valid;
  wire               rl_ready;
  wire [QUEUE_W-1:0] rl_queue;
  wire [  LEN_W-1:0] rl_length;
  wire               rl_copy;
  wire               rl_entry;
  wire               rl_free;
  wire [QUEUE_W-1:0] rl_owner;

  // Queue flags and entry returns from qman to admit
  wire               qf_valid;
  wire [QUEUE_W-1:0] qf_queue;
  wire               qf_flush;
  wire               qf_quarantine;
  wire               qf_raised;
  wire               qf_room;
  wire               entry_free;

  // Buffers, links and chain returns at alloc
  wire             ab_valid;
  wire             ab_ready;
  wire [BUF_W-1:0] ab_buffer;
  wire             lw_valid;
  wire             lw_ready;
  wire [BUF_W-1:0] lw_buffer;
  wire [BUF_W-1:0] lw_next;
  wire             cr_valid;
  wire             cr_ready;
  wire [BUF_W-1:0] cr_head;
  wire [CNT_W-1:0] cr_count;
  wire [BUF_W-1:0] cr_tail;
  wire             cr_tail_valid;
  wire             nb_req_valid;
  wire             nb_req_ready;
  wire [BUF_W-1:0] nb_req_buffer;
  wire             nb_rsp_valid;
  wire [BUF_W-1:0] nb_rsp_next;
  wire             nb_rsp_error;

  // Enqueue commands from enq to qman
  wire               eq_valid;
  wire               eq_ready;
  wire [QUEUE_W-1:0] eq_queue;
  wire [  REC_W-1:0] eq_record;
  wire [  LEN_W-1:0] eq_length;
  wire               eq_marked;

  // Record reads and decrements at the record engine
  wire                    rr_req_valid;
  wire                    rr_req_ready;
  wire [       REC_W-1:0] rr_req_record;
  wire                    rr_rsp_valid;
  wire [       BUF_W-1:0] rr_rsp_head;
  wire [       LEN_W-1:0] rr_rsp_length;
  wire [      TIME_W-1:0] rr_rsp_time;
  wire                    rr_rsp_aged;
  wire [`MTM_COLOR_W-1:0] rr_rsp_color;
  wire                    rr_rsp_error;
  wire                    dd_valid;
  wire                    dd_ready;
  wire [       REC_W-1:0] dd_record;
  wire [     QUEUE_W-1:0] dd_queue;
  wire [       LEN_W-1:0] dd_length;
  wire [       BUF_W-1:0] dd_tail;
  wire                    dd_tail_valid;
  wire                    dd_poison;
  wire                    qd_valid;
  wire                    qd_ready;
  wire [       REC_W-1:0] qd_record;
  wire [     QUEUE_W-1:0] qd_queue;
  wire [ `MTM_DROP_W-1:0] qd_reason;
  wire [       LEN_W-1:0] qd_length;

  // Pops, queue events and flush handshake between sched and qman
  wire                   pop_valid;
  wire                   pop_ready;
  wire [    QUEUE_W-1:0] pop_queue;
  wire                   qe_valid;
  wire                   qe_ready;
  wire [    QUEUE_W-1:0] qe_queue;
  wire [`MTM_QEV_W-1:0]  qe_kind;
  wire [      LEN_W-1:0] qe_length;
  wire                   qe_length_valid;
  wire                   fq_block_valid;
  wire                   fq_block_ready;
  wire [    QUEUE_W-1:0] fq_block_queue;
  wire                   fq_ack_valid;
  wire [    QUEUE_W-1:0] fq_ack_queue;
  wire                   fq_resume_valid;
  wire                   fq_resume_ready;
  wire [    QUEUE_W-1:0] fq_resume_queue;

  // Popped copies from qman to deq
  wire               pc_valid;
  wire               pc_ready;
  wire [QUEUE_W-1:0] pc_queue;
  wire [  REC_W-1:0] pc_record;
  wire [  LEN_W-1:0] pc_length;

  // Decisions, eligibility and parameter banks between sched, shape and ctrl
  wire                         dc_valid;
  wire [          QUEUE_W-1:0] dc_queue;
  wire [            LEN_W-1:0] dc_length;
  wire [(1<<QUEUE_W)-1:0]      sh_queue_ok;
  wire [        NUM_BEAMS-1:0] sh_cir_ok;
  wire [        NUM_BEAMS-1:0] sh_pir_ok;
  wire                         sh_link_ok;

  // Beam accounting from deq to sched
  wire              ob_valid;
  wire [BEAM_W-1:0] ob_beam;
  wire [       4:0] ob_bytes;
  wire              sc_valid;
  wire [BEAM_W-1:0] sc_beam;
  wire [ LEN_W-1:0] sc_length;
  wire [ LEN_W-1:0] sc_sent;

  // Charge slots returned by the shaper to deq
  wire [`MTM_CHARGE_FREE_W-1:0] ch_free_count;

  assign all_init_done = intake_init_done & admit_init_done & alloc_init_done &
                         enq_init_done & qman_init_done & sched_init_done &
                         shape_init_done;
  // Stop taking packets for good once a free list is broken
  assign any_fatal     = alloc_fatal | enq_fatal | qman_fatal;
  assign accept_enable = all_init_done & ~dp_stop & ~any_fatal;

  // Hold B and R off until every owner has initialized, because the owners finish at
  // different times and the memory may not see a ready before the block is up
  assign m_axi_bready  = enq_bready & all_init_done;
  assign m_axi_rready  = deq_rready & all_init_done;

  mtm_intake #(
      .QUEUE_W  (QUEUE_W),
      .BEAM_W   (BEAM_W),
      .POLICER_W(POLICER_W),
      .GROUP_W  (GROUP_W)
  ) u_intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_rst        (dp_rst),
      .accept_enable (accept_enable),
      .init_done     (intake_init_done),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .hdr_valid     (hdr_valid),
      .hdr_ready     (hdr_ready),
      .hdr_queue     (hdr_queue),
      .hdr_beam      (hdr_beam),
      .hdr_mcast     (hdr_mcast),
      .hdr_group     (hdr_group),
      .hdr_color     (hdr_color),
      .hdr_length    (hdr_length),
      .hdr_policed   (hdr_policed),
      .hdr_ip_version(hdr_ip_version),
      .hdr_ecn       (hdr_ecn),
      .ib_valid      (ib_valid),
      .ib_ready      (ib_ready),
      .ib_data       (ib_data),
      .ib_keep       (ib_keep),
      .ib_last       (ib_last),
      .ib_len_error  (ib_len_error),
      .meta_error    (meta_error),
      .host_req_valid(intake_host_req_valid),
      .host_req_ready(intake_host_req_ready),
      .host_req_table(host_req_table),
      .host_req_op   (host_req_op),
      .host_req_field(host_req_field),
      .host_req_index(host_req_index),
      .host_req_data (host_req_data),
      .host_rsp_valid(intake_host_rsp_valid),
      .host_rsp_code (intake_host_rsp_code),
      .host_rsp_data (intake_host_rsp_data),
      .ev_valid      (intake_ev_valid),
      .ev_kind       (intake_ev_kind),
      .ev_reason     (intake_ev_reason),
      .ev_queue      (intake_ev_queue),
      .ev_color      (intake_ev_color),
      .ev_length     (intake_ev_length)
  );

  mtm_admit #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .BUF_W  (BUF_W),
      .REC_W  (REC_W),
      .ENT_W  (ENT_W),
      .GROUP_W(GROUP_W)
  ) u_admit (
      .clk             (clk),
      .rst_n           (rst_n),
      .dp_rst          (dp_rst),
      .init_done       (admit_init_done),
      .cfg_alpha       (cfg_alpha),
      .cfg_lfsr_seed   (cfg_lfsr_seed),
      .lfsr_load       (lfsr_load),
      .hdr_valid       (hdr_valid),
      .hdr_ready       (hdr_ready),
      .hdr_queue       (hdr_queue),
      .hdr_beam        (hdr_beam),
      .hdr_mcast       (hdr_mcast),
      .hdr_group       (hdr_group),
      .hdr_color       (hdr_color),
      .hdr_length      (hdr_length),
      .hdr_policed     (hdr_policed),
      .hdr_ip_version  (hdr_ip_version),
      .hdr_ecn         (hdr_ecn),
      .ib_valid        (ib_valid),
      .ib_ready        (ib_ready),
      .ib_data         (ib_data),
      .ib_keep         (ib_keep),
      .ib_last         (ib_last),
      .ib_len_error    (ib_len_error),
      .pk_valid        (pk_valid),
      .pk_ready        (pk_ready),
      .pk_data         (pk_data),
      .pk_keep         (pk_keep),
      .pk_last         (pk_last),
      .pk_len_error    (pk_len_error),
      .pk_first        (pk_first),
      .pk_class        (pk_class),
      .pk_copy_mask    (pk_copy_mask),
      .pk_copies       (pk_copies),
      .pk_owner        (pk_owner),
      .pk_length       (pk_length),
      .pk_color        (pk_color),
      .pk_marked       (pk_marked),
      .rl_valid        (rl_valid),
      .rl_ready        (rl_ready),
      .rl_queue        (rl_queue),
      .rl_length       (rl_length),
      .rl_copy         (rl_copy),
      .rl_entry        (rl_entry),
      .rl_free         (rl_free),
      .rl_owner        (rl_owner),
      .qf_valid        (qf_valid),
      .qf_queue        (qf_queue),
      .qf_flush        (qf_flush),
      .qf_quarantine   (qf_quarantine),
      .qf_room         (qf_room),
      .entry_free      (entry_free),
      .host_req_valid  (admit_host_req_valid),
      .host_req_ready  (admit_host_req_ready),
      .host_req_table  (host_req_table),
      .host_req_op     (host_req_op),
      .host_req_field  (host_req_field),
      .host_req_index  (host_req_index),
      .host_req_data   (host_req_data),
      .host_rsp_valid  (admit_host_rsp_valid),
      .host_rsp_code   (admit_host_rsp_code),
      .host_rsp_data   (admit_host_rsp_data),
      .drop_valid      (),
      .drop_reason     (),
      .ev_valid        (admit_ev_valid),
      .ev_kind         (admit_ev_kind),
      .ev_reason       (admit_ev_reason),
      .ev_queue        (admit_ev_queue),
      .ev_color        (admit_ev_color),
      .ev_length       (admit_ev_length)
  );

  mtm_alloc #(
      .BUF_W(BUF_W)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst       (dp_rst),
      .init_done    (alloc_init_done),
      .fatal        (alloc_fatal),
      .free_count   (free_buffers),
      .ab_valid     (ab_valid),
      .ab_ready     (ab_ready),
      .ab_buffer    (ab_buffer),
      .lw_valid     (lw_valid),
      .lw_ready     (lw_ready),
      .lw_buffer    (lw_buffer),
      .lw_next      (lw_next),
      .cr_valid     (cr_valid),
      .cr_ready     (cr_ready),
      .cr_head      (cr_head),
      .cr_count     (cr_count),
      .cr_tail      (cr_tail),
      .cr_tail_valid(cr_tail_valid),
      .nb_req_valid (nb_req_valid),
      .nb_req_ready (nb_req_ready),
      .nb_req_buffer(nb_req_buffer),
      .nb_rsp_valid (nb_rsp_valid),
      .nb_rsp_next  (nb_rsp_next),
      .nb_rsp_error (nb_rsp_error),
      .sc_req_valid (link_sc_req_valid),
      .sc_req_ready (link_sc_req_ready),
      .sc_req_index (link_sc_req_index),
      .sc_rsp_valid (link_sc_rsp_valid),
      .sc_rsp_single(link_sc_rsp_single),
      .sc_rsp_double(link_sc_rsp_double),
      .inject_arm   (inject_arm && inject_ram == `MTM_ERR_RAM_LINK),
      .inject_double(inject_double),
      .inject_done  (link_inject_done),
      .walk_error_valid (walk_error_valid),
      .walk_error_buffer(walk_error_buffer)
  );

  // Event slots that enq and deq hold in the statistics unit's FIFOs
  localparam integer EVENT_SLOTS = 16;

  mtm_enq #(
      .QUEUE_W    (QUEUE_W),
      .BEAM_W     (BEAM_W),
      .BUF_W      (BUF_W),
      .REC_W      (REC_W),
      .EVENT_SLOTS(EVENT_SLOTS)
  ) u_enq (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst         (dp_rst),
      .dp_stop        (dp_stop),
      .init_done      (enq_init_done),
      .idle           (enq_idle),
      .fatal          (enq_fatal),
      .cfg_buffer_base(cfg_buffer_base),
      .time_now       (time_now),
      .cfg_age_limit  (cfg_age_limit),
      .pk_valid       (pk_valid),
      .pk_ready       (pk_ready),
      .pk_data        (pk_data),
      .pk_keep        (pk_keep),
      .pk_last        (pk_last),
      .pk_len_error   (pk_len_error),
      .pk_first       (pk_first),
      .pk_class       (pk_class),
      .pk_copy_mask   (pk_copy_mask),
      .pk_copies      (pk_copies),
      .pk_owner       (pk_owner),
      .pk_length      (pk_length),
      .pk_color       (pk_color),
      .pk_marked      (pk_marked),
      .ab_valid       (ab_valid),
      .ab_ready       (ab_ready),
      .ab_buffer      (ab_buffer),
      .lw_valid       (lw_valid),
      .lw_ready       (lw_ready),
      .lw_buffer      (lw_buffer),
      .lw_next        (lw_next),
      .cr_valid       (cr_valid),
      .cr_ready       (cr_ready),
      .cr_head        (cr_head),
      .cr_count       (cr_count),
      .cr_tail        (cr_tail),
      .cr_tail_valid  (cr_tail_valid),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (enq_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .qman_ev_room   (qman_ev_room),
      .eq_valid       (eq_valid),
      .eq_ready       (eq_ready),
      .eq_queue       (eq_queue),
      .eq_record      (eq_record),
      .eq_length      (eq_length),
      .eq_marked      (eq_marked),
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
      .dd_length      (dd_length),
      .dd_tail        (dd_tail),
      .dd_tail_valid  (dd_tail_valid),
      .dd_poison      (dd_poison),
      .qd_valid       (qd_valid),
      .qd_ready       (qd_ready),
      .qd_record      (qd_record),
      .qd_queue       (qd_queue),
      .qd_reason      (qd_reason),
      .qd_length      (qd_length),
      .rl_valid       (rl_valid),
      .rl_ready       (rl_ready),
      .rl_queue       (rl_queue),
      .rl_length      (rl_length),
      .rl_copy        (rl_copy),
      .rl_entry       (rl_entry),
      .rl_free        (rl_free),
      .rl_owner       (rl_owner),
      .ev_valid       (enq_ev_valid),
      .ev_kind        (enq_ev_kind),
      .ev_reason      (enq_ev_reason),
      .ev_queue       (enq_ev_queue),
      .ev_color       (enq_ev_color),
      .ev_length      (enq_ev_length),
      .ev_free        (enq_ev_free),
      .sc_req_valid   (record_sc_req_valid),
      .sc_req_ready   (record_sc_req_ready),
      .sc_req_index   (record_sc_req_index),
      .sc_rsp_valid   (record_sc_rsp_valid),
      .sc_rsp_single  (record_sc_rsp_single),
      .sc_rsp_double  (record_sc_rsp_double),
      .inject_arm     (inject_arm && inject_ram == `MTM_ERR_RAM_RECORD),
      .inject_double  (inject_double),
      .inject_done    (record_inject_done),
      .dec_error_valid (dec_error_valid),
      .dec_error_record(dec_error_record),
      .dec_error_queue (dec_error_queue),
      .held_count     (held_buffers)
  );

  mtm_qman #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .REC_W  (REC_W),
      .ENT_W  (ENT_W)
  ) u_qman (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst         (dp_rst),
      .dp_stop        (dp_stop),
      .init_done      (qman_init_done),
      .fatal          (qman_fatal),
      .eq_valid       (eq_valid),
      .eq_ready       (eq_ready),
      .eq_queue       (eq_queue),
      .eq_record      (eq_record),
      .eq_length      (eq_length),
      .eq_marked      (eq_marked),
      .pop_valid      (pop_valid),
      .pop_ready      (pop_ready),
      .pop_queue      (pop_queue),
      .pc_valid       (pc_valid),
      .pc_ready       (pc_ready),
      .pc_queue       (pc_queue),
      .pc_record      (pc_record),
      .pc_length      (pc_length),
      .qe_valid       (qe_valid),
      .qe_ready       (qe_ready),
      .qe_queue       (qe_queue),
      .qe_kind        (qe_kind),
      .qe_length      (qe_length),
      .qe_length_valid(qe_length_valid),
      .fq_block_valid (fq_block_valid),
      .fq_block_ready (fq_block_ready),
      .fq_block_queue (fq_block_queue),
      .fq_ack_valid   (fq_ack_valid),
      .fq_ack_queue   (fq_ack_queue),
      .fq_resume_valid(fq_resume_valid),
      .fq_resume_ready(fq_resume_ready),
      .fq_resume_queue(fq_resume_queue),
      .qd_valid       (qd_valid),
      .qd_ready       (qd_ready),
      .qd_record      (qd_record),
      .qd_queue       (qd_queue),
      .qd_reason      (qd_reason),
      .qd_length      (qd_length),
      .qf_valid       (qf_valid),
      .qf_queue       (qf_queue),
      .qf_flush       (qf_flush),
      .qf_quarantine  (qf_quarantine),
      .qf_raised      (qf_raised),
      .qf_room        (qf_room),
      .entry_free     (entry_free),
      .host_req_valid (qman_host_req_valid),
      .host_req_ready (qman_host_req_ready),
      .host_req_table (host_req_table),
      .host_req_op    (host_req_op),
      .host_req_field (host_req_field),
      .host_req_index (host_req_index),
      .host_req_data  (host_req_data),
      .host_rsp_valid (qman_host_rsp_valid),
      .host_rsp_code  (qman_host_rsp_code),
      .host_rsp_data  (qman_host_rsp_data),
      .ev_valid       (qman_ev_valid),
      .ev_kind        (qman_ev_kind),
      .ev_reason      (qman_ev_reason),
      .ev_queue       (qman_ev_queue),
      .ev_color       (qman_ev_color),
      .ev_length      (qman_ev_length),
      .qr_valid       (qr_valid),
      .qr_ready       (qr_ready),
      .qr_queue       (qr_queue),
      .entry_error_valid(entry_error_valid),
      .entry_error_index(entry_error_index),
      .sc_req_valid   (entry_sc_req_valid),
      .sc_req_ready   (entry_sc_req_ready),
      .sc_req_index   (entry_sc_req_index),
      .sc_rsp_valid   (entry_sc_rsp_valid),
      .sc_rsp_single  (entry_sc_rsp_single),
      .sc_rsp_double  (entry_sc_rsp_double),
      .inject_arm     (inject_arm && inject_ram == `MTM_ERR_RAM_ENTRY),
      .inject_double  (inject_double),
      .inject_done    (entry_inject_done)
  );

  mtm_sched #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst         (dp_rst),
      .init_done      (sched_init_done),
      .xoff           (xoff),
      .sh_queue_ok    (sh_queue_ok),
      .sh_cir_ok      (sh_cir_ok),
      .sh_pir_ok      (sh_pir_ok),
      .sh_link_ok     (sh_link_ok),
      .dc_valid       (dc_valid),
      .dc_queue       (dc_queue),
      .dc_length      (dc_length),
      .qq_valid       (qf_valid && qf_quarantine),
      .qq_queue       (qf_queue),
      .commit_pulse   (commit_pulse),
      .shadow_busy    (sched_shadow_busy),
      .pop_valid      (pop_valid),
      .pop_ready      (pop_ready),
      .pop_queue      (pop_queue),
      .qe_valid       (qe_valid),
      .qe_ready       (qe_ready),
      .qe_queue       (qe_queue),
      .qe_kind        (qe_kind),
      .qe_length      (qe_length),
      .qe_length_valid(qe_length_valid),
      .fq_block_valid (fq_block_valid),
      .fq_block_ready (fq_block_ready),
      .fq_block_queue (fq_block_queue),
      .fq_ack_valid   (fq_ack_valid),
      .fq_ack_queue   (fq_ack_queue),
      .fq_resume_valid(fq_resume_valid),
      .fq_resume_ready(fq_resume_ready),
      .fq_resume_queue(fq_resume_queue),
      .ob_valid       (ob_valid),
      .ob_beam        (ob_beam),
      .ob_bytes       (ob_bytes),
      .sc_valid       (sc_valid),
      .sc_beam        (sc_beam),
      .sc_length      (sc_length),
      .sc_sent        (sc_sent),
      .host_req_valid (sched_host_req_valid),
      .host_req_ready (sched_host_req_ready),
      .host_req_table (host_req_table),
      .host_req_op    (host_req_op),
      .host_req_field (host_req_field),
      .host_req_index (host_req_index),
      .host_req_data  (host_req_data),
      .host_rsp_valid (sched_host_rsp_valid),
      .host_rsp_code  (sched_host_rsp_code),
      .host_rsp_data  (sched_host_rsp_data)
  );

  mtm_deq #(
      .QUEUE_W    (QUEUE_W),
      .BEAM_W     (BEAM_W),
      .BUF_W      (BUF_W),
      .REC_W      (REC_W),
      .EVENT_SLOTS(EVENT_SLOTS)
  ) u_deq (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst         (dp_rst),
      .dp_stop        (dp_stop),
      .idle           (deq_idle),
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
      .dd_length      (dd_length),
      .dd_tail        (dd_tail),
      .dd_tail_valid  (dd_tail_valid),
      .dd_poison      (dd_poison),
      .nb_req_valid   (nb_req_valid),
      .nb_req_ready   (nb_req_ready),
      .nb_req_buffer  (nb_req_buffer),
      .nb_rsp_valid   (nb_rsp_valid),
      .nb_rsp_next    (nb_rsp_next),
      .nb_rsp_error   (nb_rsp_error),
      .read_error_valid(read_error_valid),
      .read_error_ram  (read_error_ram),
      .read_error_index(read_error_index),
      .read_error_queue(read_error_queue),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (deq_rready),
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
      .ev_valid       (deq_ev_valid),
      .ev_kind        (deq_ev_kind),
      .ev_reason      (deq_ev_reason),
      .ev_queue       (deq_ev_queue),
      .ev_color       (deq_ev_color),
      .ev_length      (deq_ev_length),
      .ev_free        (deq_ev_free)
  );

  mtm_shape #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W)
  ) u_shape (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_rst        (dp_rst),
      .init_done     (shape_init_done),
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
      .shadow_busy   (shape_shadow_busy),
      .host_req_valid(shape_host_req_valid),
      .host_req_ready(shape_host_req_ready),
      .host_req_table(host_req_table),
      .host_req_op   (host_req_op),
      .host_req_field(host_req_field),
      .host_req_index(host_req_index),
      .host_req_data (host_req_data),
      .host_rsp_valid(shape_host_rsp_valid),
      .host_rsp_code (shape_host_rsp_code),
      .host_rsp_data (shape_host_rsp_data)
  );

  // Per-queue and per-beam statistics
  mtm_stats #(
      .QUEUE_W  (QUEUE_W),
      .BEAM_W   (BEAM_W),
      .ENQ_SLOTS(EVENT_SLOTS),
      .DEQ_SLOTS(EVENT_SLOTS)
  ) u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .intake_ev_valid  (intake_ev_valid),
      .intake_ev_kind   (intake_ev_kind),
      .intake_ev_reason (intake_ev_reason),
      .intake_ev_queue  (intake_ev_queue),
      .intake_ev_color  (intake_ev_color),
      .intake_ev_length (intake_ev_length),
      .admit_ev_valid  (admit_ev_valid),
      .admit_ev_kind   (admit_ev_kind),
      .admit_ev_reason (admit_ev_reason),
      .admit_ev_queue  (admit_ev_queue),
      .admit_ev_color  (admit_ev_color),
      .admit_ev_length (admit_ev_length),
      .enq_ev_valid    (enq_ev_valid),
      .enq_ev_kind     (enq_ev_kind),
      .enq_ev_reason   (enq_ev_reason),
      .enq_ev_queue    (enq_ev_queue),
      .enq_ev_color    (enq_ev_color),
      .enq_ev_length   (enq_ev_length),
      .enq_ev_free     (enq_ev_free),
      .qman_ev_valid   (qman_ev_valid),
      .qman_ev_kind    (qman_ev_kind),
      .qman_ev_reason  (qman_ev_reason),
      .qman_ev_queue   (qman_ev_queue),
      .qman_ev_color   (qman_ev_color),
      .qman_ev_length  (qman_ev_length),
      .qman_ev_room    (qman_ev_room),
      .deq_ev_valid    (deq_ev_valid),
      .deq_ev_kind     (deq_ev_kind),
      .deq_ev_reason   (deq_ev_reason),
      .deq_ev_queue    (deq_ev_queue),
      .deq_ev_color    (deq_ev_color),
      .deq_ev_length   (deq_ev_length),
      .deq_ev_free     (deq_ev_free),
      .host_req_valid  (stats_host_req_valid),
      .host_req_ready  (stats_host_req_ready),
      .host_req_table  (host_req_table),
      .host_req_op     (host_req_op),
      .host_req_field  (host_req_field),
      .host_req_index  (host_req_index),
      .host_req_data   (host_req_data),
      .host_rsp_valid  (stats_host_rsp_valid),
      .host_rsp_code   (stats_host_rsp_code),
      .host_rsp_data   (stats_host_rsp_data),
      .snapshot_done   (stats_snapshot_done),
      .init_done       (stats_init_done)
  );

  // Call the datapath quiet while no packet is being received, written, read or
  // returned, for the leak audit
  assign datapath_quiet = enq_idle & ~ib_valid & ~hdr_valid & ~m_axis_tvalid &
                          ~m_axi_arvalid & ~m_axi_rvalid;

  mtm_integ #(
      .QUEUE_W(QUEUE_W),
      .BUF_W  (BUF_W),
      .REC_W  (REC_W),
      .ENT_W  (ENT_W)
  ) u_integ (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dp_rst              (dp_rst),
      .init_done           (all_init_done),
      .cfg_scrub_en        (cfg_scrub_en),
      .cfg_audit_en        (cfg_audit_en),
      .link_sc_req_valid   (link_sc_req_valid),
      .link_sc_req_ready   (link_sc_req_ready),
      .link_sc_req_index   (link_sc_req_index),
      .link_sc_rsp_valid   (link_sc_rsp_valid),
      .link_sc_rsp_single  (link_sc_rsp_single),
      .link_sc_rsp_double  (link_sc_rsp_double),
      .record_sc_req_valid (record_sc_req_valid),
      .record_sc_req_ready (record_sc_req_ready),
      .record_sc_req_index (record_sc_req_index),
      .record_sc_rsp_valid (record_sc_rsp_valid),
      .record_sc_rsp_single(record_sc_rsp_single),
      .record_sc_rsp_double(record_sc_rsp_double),
      .entry_sc_req_valid  (entry_sc_req_valid),
      .entry_sc_req_ready  (entry_sc_req_ready),
      .entry_sc_req_index  (entry_sc_req_index),
      .entry_sc_rsp_valid  (entry_sc_rsp_valid),
      .entry_sc_rsp_single (entry_sc_rsp_single),
      .entry_sc_rsp_double (entry_sc_rsp_double),
      .read_error_valid    (read_error_valid),
      .read_error_ram      (read_error_ram),
      .read_error_index    (read_error_index),
      .read_error_queue    (read_error_queue),
      .dec_error_valid     (dec_error_valid),
      .dec_error_record    (dec_error_record),
      .dec_error_queue     (dec_error_queue),
      .entry_error_valid   (entry_error_valid),
      .entry_error_index   (entry_error_index),
      .walk_error_valid    (walk_error_valid),
      .walk_error_buffer   (walk_error_buffer),
      .fatal_vec           ({qman_fatal, enq_fatal, alloc_fatal}),
      .qr_valid            (qr_valid),
      .qr_ready            (qr_ready),
      .qr_queue            (qr_queue),
      .quiet               (datapath_quiet),
      .free_count          (free_buffers),
      .held_count          (held_buffers),
      .errlog_head         (errlog_head),
      .errlog_count        (errlog_count),
      .errlog_overflow     (errlog_overflow),
      .errlog_pop          (errlog_pop),
      .scrub_corrected     (scrub_corrected),
      .scrub_uncorrectable (scrub_uncorrectable),
      .audit_status        (audit_status),
      .audit_held          (audit_held),
      .irq_ecc_single      (integ_irq_ecc_single),
      .irq_ecc_double      (integ_irq_ecc_double),
      .irq_errlog          (integ_irq_errlog),
      .irq_errlog_overflow (integ_irq_errlog_overflow),
      .irq_audit           (integ_irq_audit)
  );

  assign inject_done = link_inject_done | record_inject_done | entry_inject_done;

  // Every quarantine, from the datapath or the entry RAM, sets the queue's flag in the
  // queue manager, whose flag event reports it
  assign quarantine_event = qf_raised;

  // Global counters from the event buses: ENQ events come only from qman, SENT only
  // from deq, and the drops of qman reach the enq bus with their color
  wire deq_sent = deq_ev_valid && (deq_ev_kind == `MTM_EV_SENT);
  wire deq_drop = deq_ev_valid && (deq_ev_kind == `MTM_EV_DROP);
  wire enq_drop = enq_ev_valid && (enq_ev_kind == `MTM_EV_DROP);
  wire intake_drop = intake_ev_valid && (intake_ev_kind == `MTM_EV_DROP);

  // Interrupt events from the units, one line per source
  assign irq_event[`MTM_IRQ_INIT_DONE]       = 1'b0;
  assign irq_event[`MTM_IRQ_META_ERROR]      = 1'b0;
  assign irq_event[`MTM_IRQ_FATAL]           = 1'b0;
  assign irq_event[`MTM_IRQ_ECC_SINGLE]      = integ_irq_ecc_single;
  assign irq_event[`MTM_IRQ_ECC_DOUBLE]      = integ_irq_ecc_double;
  assign irq_event[`MTM_IRQ_CMD_DONE]        = 1'b0;
  assign irq_event[`MTM_IRQ_ERRLOG]          = integ_irq_errlog;
  assign irq_event[`MTM_IRQ_ERRLOG_OVERFLOW] = integ_irq_errlog_overflow;
  assign irq_event[`MTM_IRQ_AUDIT]           = integ_irq_audit;
  assign irq_event[`MTM_IRQ_QUARANTINE]      = quarantine_event;
  assign irq_event[`MTM_IRQ_SNAPSHOT]        = stats_snapshot_done;
  assign irq_event[`MTM_IRQ_COMMIT]          = 1'b0;

  mtm_ctrl #(
      .BUF_W(BUF_W)
  ) u_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq),
      .cfg_buffer_base     (cfg_buffer_base),
      .cfg_age_limit       (cfg_age_limit),
      .cfg_alpha           (cfg_alpha),
      .time_now            (time_now),
      .dp_stop             (dp_stop),
      .dp_rst              (dp_rst),
      .init_done_vec       ({stats_init_done, sched_init_done & shape_init_done, qman_init_done, enq_init_done,
                             alloc_init_done, admit_init_done}),
      .idle_vec            ({deq_idle, enq_idle}),
      .fatal_vec           ({qman_fatal, enq_fatal, alloc_fatal}),
      .free_buffers        (free_buffers),
      .host_req_table      (host_req_table),
      .host_req_op         (host_req_op),
      .host_req_field      (host_req_field),
      .host_req_index      (host_req_index),
      .host_req_data       (host_req_data),
      .host_req_valid_vec  ({stats_host_req_valid, intake_host_req_valid, shape_host_req_valid,
                             qman_host_req_valid, sched_host_req_valid, admit_host_req_valid}),
      .host_req_ready_vec  ({stats_host_req_ready, intake_host_req_ready, shape_host_req_ready,
                             qman_host_req_ready, sched_host_req_ready, admit_host_req_ready}),
      .host_rsp_valid_vec  ({stats_host_rsp_valid, intake_host_rsp_valid, shape_host_rsp_valid,
                             qman_host_rsp_valid, sched_host_rsp_valid, admit_host_rsp_valid}),
      .host_rsp_code_vec   ({stats_host_rsp_code, intake_host_rsp_code, shape_host_rsp_code,
                             qman_host_rsp_code, sched_host_rsp_code, admit_host_rsp_code}),
      .host_rsp_data_vec   ({stats_host_rsp_data, intake_host_rsp_data, shape_host_rsp_data,
                             qman_host_rsp_data, sched_host_rsp_data, admit_host_rsp_data}),
      .cfg_lfsr_seed       (cfg_lfsr_seed),
      .lfsr_load           (lfsr_load),
      .commit_pulse        (commit_pulse),
      .shadow_busy         ({sched_shadow_busy, shape_shadow_busy}),
      .cfg_scrub_en        (cfg_scrub_en),
      .cfg_audit_en        (cfg_audit_en),
      .inject_ram          (inject_ram),
      .inject_double       (inject_double),
      .inject_arm          (inject_arm),
      .inject_done         (inject_done),
      .errlog_head         (errlog_head),
      .errlog_count        (errlog_count),
      .errlog_overflow     (errlog_overflow),
      .errlog_pop          (errlog_pop),
      .scrub_corrected     (scrub_corrected),
      .scrub_uncorrectable (scrub_uncorrectable),
      .audit_status        (audit_status),
      .audit_held          (audit_held),
      .irq_event           (irq_event),
      .meta_error          (meta_error),
      .enq_count_valid     (qman_ev_valid),
      .sent_valid          (deq_sent),
      .sent_length         (deq_ev_length),
      .drop_valid_vec      ({deq_drop, intake_drop, enq_drop, admit_ev_valid}),
      .drop_reason_vec     ({deq_ev_reason, `MTM_DROP_POLICED, enq_ev_reason, admit_ev_reason})
  );

endmodule
