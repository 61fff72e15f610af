// =============================================================================
// sbq.f : source list of the whole block
// =============================================================================
sbq_pkg.sv
sbq_checker.sv
sbq_checker_verdict.sv
sbq_engine.sv
sbq_engine_corr.sv
sbq_engine_ctrl.sv
sbq_engine_load.sv
sbq_fifo.sv
sbq_frame.sv
sbq_fuse.sv
sbq_grow.sv
sbq_grow_eval.sv
sbq_grow_feed.sv
sbq_grow_weight.sv
sbq_grow_land.sv
sbq_grow_front.sv
sbq_handoff.sv
sbq_ingest.sv
sbq_ingest_unpack.sv
sbq_edge_geo.sv
sbq_peel.sv
sbq_ram_1r1w.sv
sbq_ram_1rw.sv
sbq_regs.sv
sbq_release.sv
sbq_round_buffer.sv
sbq_rst_sync.sv
sbq_sched_edf.sv
sbq_sched_engines.sv
sbq_sched_issue.sv
sbq_sched_pick.sv
sbq_sched_qualify.sv
sbq_sched_records.sv
sbq_sched_table.sv
sbq_sched_windows.sv
sbq_scheduler.sv
sbq_slab_feed.sv
sbq_top.sv
sbq_weight_table.sv
