// =============================================================================
// sbq_engine.f : source list of one decoding engine
// =============================================================================
sbq_pkg.sv
sbq_ram_1r1w.sv
sbq_fifo.sv
sbq_edge_geo.sv
sbq_grow_land.sv
sbq_grow_front.sv
sbq_grow_eval.sv
sbq_grow_feed.sv
sbq_grow_weight.sv
sbq_grow.sv
sbq_fuse.sv
sbq_peel.sv
sbq_engine_corr.sv
sbq_engine_ctrl.sv
sbq_engine_load.sv
sbq_engine.sv
