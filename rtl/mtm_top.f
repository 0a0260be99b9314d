+incdir+rtl/include
-f rtl/mtm_common.f
rtl/mtm_intake_policer.v
rtl/mtm_intake.v
rtl/mtm_admit_accounts.v
rtl/mtm_admit_copies.v
rtl/mtm_admit.v
rtl/mtm_alloc.v
rtl/mtm_enq.v
rtl/mtm_enq_writer.v
rtl/mtm_enq_records.v
rtl/mtm_qman_engine.v
rtl/mtm_qman_entries.v
rtl/mtm_qman_flush.v
rtl/mtm_qman.v
rtl/mtm_sched_arb.v
rtl/mtm_sched_state.v
rtl/mtm_sched_beam.v
rtl/mtm_sched_engine.v
rtl/mtm_sched_store.v
rtl/mtm_sched.v
rtl/mtm_shape_add.v
rtl/mtm_shape_refill.v
rtl/mtm_shape_beams.v
rtl/mtm_shape_queues.v
rtl/mtm_shape.v
rtl/mtm_deq_reader.v
rtl/mtm_deq_output.v
rtl/mtm_deq.v
rtl/mtm_stats_pipe.v
rtl/mtm_stats.v
rtl/mtm_integ.v
rtl/mtm_ctrl_counters.v
rtl/mtm_ctrl.v
rtl/mtm_top.v
