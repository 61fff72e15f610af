// =============================================================================
// sbq_engine.sv : union-find decoding engine and its lookup port
// =============================================================================

`include "sbq_assert.svh"
`include "sbq_typedef.svh"

module sbq_engine #(
    parameter sbq_pkg::sbq_cfg_t Cfg          = sbq_pkg::SbqCfgDefault,
    parameter type               dispatch_t   = logic,
    parameter type               defect_t     = logic,
    parameter type               slab_t       = logic,
    parameter type               result_t     = logic,
    parameter type               correction_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    output logic ready_o,
    output logic idle_o,

    input logic      dispatch_valid_i,
    input dispatch_t dispatch_i,

    input  logic    defect_valid_i,
    output logic    defect_ready_o,
    input  defect_t defect_i,

    // slab words of a circuit-level window
    input logic  slab_valid_i,
    input slab_t slab_i,

    input logic abort_i,

    output logic    result_valid_o,
    output result_t result_o,

    output logic        corr_valid_o,
    output correction_t corr_o
);

  import sbq_pkg::*;

  // ===========================================================================
  // Sizes and local types
  // ===========================================================================

  localparam int unsigned Vpl = Cfg.VPL;
  localparam int unsigned DMax = Cfg.D_MAX;
  localparam int unsigned OddW = Cfg.DEFECT_W;
  // a visit can complete twelve edges
  localparam int unsigned FusW = Cfg.DEFECT_W + 4;
  localparam int unsigned TreeW = Cfg.DEFECT_W;

  // Work is only charged past the limit by the load, which has no check, so
  // the larger of the limit and the largest load work bounds every sum that
  // the accumulator and the checks form.
  localparam int unsigned HeightW = sbq_height_w(DMax);
  localparam int unsigned LinkW = Cfg.DEFECT_W + HeightW;
  // A slab word costs no more than a defect entry, so the slab words count
  // as entries in the width.
  localparam int unsigned LoadMax = Cfg.LAYERS_MAX * Cfg.S_MAX + 2 * Vpl;
  localparam int unsigned SlabMax = (DMax + 1) * Cfg.HALF;
  localparam int unsigned AccW = sbq_acc_w(DMax, LoadMax + SlabMax);
  localparam int unsigned PopW = sbq_clog2(2 * Vpl + 1);

  // field names fixed by the fusion and peeling interfaces
  // verilator lint_off SYMRSVDWORD
  `SBQ_TYPEDEF_VTX(Cfg)
  `SBQ_TYPEDEF_ENGINE(Cfg)
  // verilator lint_on SYMRSVDWORD

  // window control outputs
  logic                    dispatch;
  dispatch_t               desc_q;
  logic      [   TagW-1:0] tag_q;
  logic                    clear_next;
  logic      [  TreeW-1:0] tree_count_q;
  logic      [HeightW-1:0] height_q;
  logic                    count_phase;
  logic                    load_phase;
  logic                    load_drop;
  logic                    peel_open;

  // ===========================================================================
  // Loader
  // ===========================================================================

  logic                    load_valid;
  vtx_t                    load_vtx;
  logic                    load_end;
  logic                    load_taken;
  logic                    stream_last;
  logic                    count_last;
  logic      [   PopW-1:0] art_pop;

  sbq_engine_load #(
      .Cfg     (Cfg),
      .vtx_t   (vtx_t),
      .defect_t(defect_t),
      .PopW    (PopW)
  ) u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (dispatch),
      .start_art_lo_i(dispatch_i.art_lo),
      .start_art_hi_i(dispatch_i.art_hi),
      .layers_i      (desc_q.layers),
      .count_i       (count_phase),
      .count_last_o  (count_last),
      .art_pop_o     (art_pop),
      .load_i        (load_phase),
      .drop_i        (load_drop),
      .defect_valid_i(defect_valid_i),
      .defect_ready_o(defect_ready_o),
      .defect_i      (defect_i),
      .load_valid_o  (load_valid),
      .load_vtx_o    (load_vtx),
      .load_end_o    (load_end),
      .stream_taken_o(load_taken),
      .stream_last_o (stream_last)
  );

  // ===========================================================================
  // Units
  // ===========================================================================

  logic                          pass_start;
  logic       [        AccW-1:0] pass_base;
  logic                          pass_done;
  logic       [        OddW-1:0] pass_visits;
  logic       [       LinkW-1:0] pass_links;
  logic       [        FusW-1:0] pass_queued;
  logic                          pass_overflow;
  logic                          front_empty;
  logic       [      CheckW-1:0] grow_sig;
  logic                          grow_busy;

  logic                          scrub_valid;
  vtx_t                          scrub_vtx;
  logic       [   Cfg.VTX_W-1:0] scrub_addr;

  logic                          grow_find_valid;
  logic                          grow_find_ready;
  vtx_t                          grow_find_vtx;
  logic                          peel_find_valid;
  logic                          peel_find_ready;
  vtx_t                          peel_find_vtx;
  logic                          find_valid;
  logic                          find_ready;
  vtx_t                          find_vtx;
  logic                          find_rsp_valid;
  logic       [   Cfg.VTX_W-1:0] find_rsp_root;
  logic                          find_rsp_parity;
  logic                          find_rsp_flag;
  logic       [     HeightW-1:0] find_rsp_height;
  logic                          find_to_peel_q;

  logic                          fuse_valid;
  logic                          fuse_ready;
  fuse_edge_t                    fuse_edge;
  logic                          fuse_idle;
  logic                          flush_next;
  logic                          entry_go;
  logic                          entry_head;
  logic                          entry_valid;
  logic       [       HeightW:0] entry_links;
  logic       [     HeightW-1:0] entry_height;
  logic                          tree_valid;
  fuse_edge_t                    tree_edge;
  logic       [        OddW-1:0] odd;
  logic       [      CheckW-1:0] fuse_check;

  logic                          peel_start;
  logic                          peel_done;
  logic       [Cfg.DEFECT_W-1:0] peel_tree_count;
  logic                          peel_corr_valid;
  fuse_edge_t                    peel_corr_edge;

  sbq_grow #(
      .Cfg        (Cfg),
      .vtx_t      (vtx_t),
      .fuse_edge_t(fuse_edge_t),
      .AccW       (AccW),
      .HeightW    (HeightW)
  ) u_grow (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_next_i     (clear_next),
      .graph_i          (desc_q.graph),
      .tag_i            (tag_q),
      .d_i              (desc_q.d),
      .basis_i          (desc_q.basis),
      .layers_i         (desc_q.layers),
      .lower_open_i     (desc_q.lower_open),
      .upper_open_i     (desc_q.upper_open),
      .w_space_i        (desc_q.w_space),
      .w_time_i         (desc_q.w_time),
      .limit_i          (desc_q.limit),
      .slab_valid_i     (slab_valid_i),
      .slab_i           (slab_i),
      .scrub_valid_i    (scrub_valid),
      .scrub_vtx_i      (scrub_vtx),
      .load_valid_i     (load_valid),
      .load_vtx_i       (load_vtx),
      .pass_start_i     (pass_start),
      .pass_base_i      (pass_base),
      .tree_count_i     (tree_count_q),
      .height_i         (height_q),
      .pass_done_o      (pass_done),
      .pass_visits_o    (pass_visits),
      .pass_links_o     (pass_links),
      .pass_fusions_o   (pass_queued),
      .pass_overflow_o  (pass_overflow),
      .front_empty_o    (front_empty),
      .grow_sig_o       (grow_sig),
      .busy_o           (grow_busy),
      .find_valid_o     (grow_find_valid),
      .find_ready_i     (grow_find_ready),
      .find_vtx_o       (grow_find_vtx),
      .find_rsp_valid_i (find_rsp_valid && !find_to_peel_q),
      .find_rsp_parity_i(find_rsp_parity),
      .find_rsp_flag_i  (find_rsp_flag),
      .find_rsp_height_i(find_rsp_height),
      .fuse_valid_o     (fuse_valid),
      .fuse_ready_i     (fuse_ready),
      .fuse_edge_o      (fuse_edge),
      .flush_next_o     (flush_next),
      .entry_go_o       (entry_go),
      .entry_head_i     (entry_head),
      .entry_valid_i    (entry_valid),
      .entry_links_i    (entry_links),
      .entry_height_i   (entry_height),
      .entry_tree_i     (tree_valid)
  );

  // one lookup port, owned by growth or by peeling
  assign find_valid      = find_to_peel_q ? peel_find_valid : grow_find_valid;
  assign find_vtx        = find_to_peel_q ? peel_find_vtx : grow_find_vtx;
  assign grow_find_ready = find_ready && !find_to_peel_q;

  // Peeling takes the fusion unit's ready without the term of a fusion entry
  // in the same cycle, because growth sends none while peeling owns the port.
  // This keeps the growth feed off the peeling unit's state-bank addresses.
  assign peel_find_ready = fuse_ready && find_to_peel_q;

  sbq_fuse #(
      .Cfg        (Cfg),
      .vtx_t      (vtx_t),
      .fuse_edge_t(fuse_edge_t),
      .HeightW    (HeightW)
  ) u_fuse (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_next_i     (clear_next),
      .flush_next_i     (flush_next),
      .tag_i            (tag_q),
      .scrub_valid_i    (scrub_valid),
      .scrub_addr_i     (scrub_addr),
      .init_valid_i     (load_valid),
      .init_vtx_i       (load_vtx),
      .find_valid_i     (find_valid),
      .find_ready_o     (find_ready),
      .find_vtx_i       (find_vtx),
      .find_rsp_valid_o (find_rsp_valid),
      .find_rsp_root_o  (find_rsp_root),
      .find_rsp_parity_o(find_rsp_parity),
      .find_rsp_flag_o  (find_rsp_flag),
      .find_rsp_height_o(find_rsp_height),
      .fuse_valid_i     (fuse_valid),
      .fuse_ready_o     (fuse_ready),
      .fuse_edge_i      (fuse_edge),
      .fuse_idle_o      (fuse_idle),
      .entry_go_i       (entry_go),
      .entry_head_o     (entry_head),
      .entry_valid_o    (entry_valid),
      .entry_links_o    (entry_links),
      .entry_height_o   (entry_height),
      .tree_valid_o     (tree_valid),
      .tree_edge_o      (tree_edge),
      .odd_o            (odd),
      .fuse_check_o     (fuse_check)
  );

  sbq_peel #(
      .Cfg         (Cfg),
      .vtx_t       (vtx_t),
      .fuse_edge_t (fuse_edge_t),
      .correction_t(correction_t)
  ) u_peel (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_next_i      (clear_next),
      .tag_i             (tag_q),
      .scrub_valid_i     (scrub_valid),
      .scrub_addr_i      (scrub_addr),
      .graph_i           (desc_q.graph),
      .d_i               (desc_q.d),
      .basis_i           (desc_q.basis),
      .layers_i          (desc_q.layers),
      .lower_open_i      (desc_q.lower_open),
      .upper_open_i      (desc_q.upper_open),
      .init_valid_i      (load_valid),
      .init_vtx_i        (load_vtx),
      .tree_valid_i      (tree_valid),
      .tree_edge_i       (tree_edge),
      .tree_count_o      (peel_tree_count),
      .start_i           (peel_start),
      .done_o            (peel_done),
      .pfind_valid_o     (peel_find_valid),
      .pfind_ready_i     (peel_find_ready),
      .pfind_vtx_o       (peel_find_vtx),
      .pfind_rsp_valid_i (find_rsp_valid && find_to_peel_q),
      .pfind_rsp_parity_i(find_rsp_parity),
      .pfind_rsp_flag_i  (find_rsp_flag),
      .corr_valid_o      (peel_corr_valid),
      .corr_edge_o       (peel_corr_edge)
  );

  logic unused_units;
  assign unused_units = ^{find_rsp_root, peel_tree_count};

  // ===========================================================================
  // Corrections: owner, slot, masks and signature
  // ===========================================================================

  logic                   corr_busy;
  logic [Cfg.DQ_BITS-1:0] data_mask;
  logic [        Vpl-1:0] cross_lo;
  logic [        Vpl-1:0] cross_hi;
  logic [     CheckW-1:0] peel_sig;

  sbq_engine_corr #(
      .Cfg         (Cfg),
      .vtx_t       (vtx_t),
      .fuse_edge_t (fuse_edge_t),
      .dispatch_t  (dispatch_t),
      .correction_t(correction_t)
  ) u_corr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (dispatch),
      .desc_i      (desc_q),
      .edge_valid_i(peel_corr_valid && peel_open),
      .edge_i      (peel_corr_edge),
      .corr_valid_o(corr_valid_o),
      .corr_o      (corr_o),
      .busy_o      (corr_busy),
      .data_mask_o (data_mask),
      .cross_lo_o  (cross_lo),
      .cross_hi_o  (cross_hi),
      .peel_sig_o  (peel_sig)
  );

  // ===========================================================================
  // Window control
  // ===========================================================================

  sbq_engine_ctrl #(
      .Cfg       (Cfg),
      .vtx_t     (vtx_t),
      .dispatch_t(dispatch_t),
      .result_t  (result_t),
      .AccW      (AccW),
      .HeightW   (HeightW),
      .PopW      (PopW)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_o         (ready_o),
      .idle_o          (idle_o),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_i      (dispatch_i),
      .abort_i         (abort_i),
      .result_valid_o  (result_valid_o),
      .result_o        (result_o),
      .start_o         (dispatch),
      .desc_o          (desc_q),
      .tag_o           (tag_q),
      .clear_next_o    (clear_next),
      .scrub_valid_o   (scrub_valid),
      .scrub_vtx_o     (scrub_vtx),
      .scrub_addr_o    (scrub_addr),
      .count_o         (count_phase),
      .count_last_i    (count_last),
      .art_pop_i       (art_pop),
      .load_o          (load_phase),
      .drop_o          (load_drop),
      .load_valid_i    (load_valid),
      .load_end_i      (load_end),
      .load_taken_i    (load_taken),
      .stream_last_i   (stream_last),
      .slab_valid_i    (slab_valid_i),
      .pass_start_o    (pass_start),
      .pass_base_o     (pass_base),
      .tree_count_o    (tree_count_q),
      .height_o        (height_q),
      .pass_done_i     (pass_done),
      .pass_visits_i   (pass_visits),
      .pass_links_i    (pass_links),
      .pass_queued_i   (pass_queued),
      .pass_overflow_i (pass_overflow),
      .front_empty_i   (front_empty),
      .grow_sig_i      (grow_sig),
      .grow_busy_i     (grow_busy),
      .fuse_valid_i    (fuse_valid),
      .fuse_idle_i     (fuse_idle),
      .entry_valid_i   (entry_valid),
      .entry_links_i   (entry_links),
      .entry_height_i  (entry_height),
      .tree_valid_i    (tree_valid),
      .odd_i           (odd),
      .fuse_check_i    (fuse_check),
      .peel_start_o    (peel_start),
      .peel_done_i     (peel_done),
      .peel_open_o     (peel_open),
      .find_to_peel_o  (find_to_peel_q),
      .corr_busy_i     (corr_busy),
      .data_mask_i     (data_mask),
      .cross_lo_i      (cross_lo),
      .cross_hi_i      (cross_hi),
      .peel_sig_i      (peel_sig)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
  default disable iff (!sbq_checking);

  // each side asks on the lookup port only while it owns it
  grow_find_owned :
  assert property (@(posedge clk_i) grow_find_valid |-> !find_to_peel_q);

  peel_find_owned :
  assert property (@(posedge clk_i) peel_find_valid |-> find_to_peel_q);

  // the peeling side's ready leaves out fusion entries
  grow_fuse_owned :
  assert property (@(posedge clk_i) fuse_valid |-> !find_to_peel_q);

  // each unit's copy of the clear and flush registers follows its sender
  clear_copies_agree :
  assert property (@(posedge clk_i)
      u_grow.clear_q == u_ctrl.clear_q && u_fuse.clear_q == u_ctrl.clear_q &&
      u_peel.clear_q == u_ctrl.clear_q);

  flush_copy_agrees :
  assert property (@(posedge clk_i) u_fuse.flush_q == u_grow.flush_q);

  // slab words are charged at no more than a defect entry
  initial assert (CostSlab <= CostLoad);
`endif

endmodule
