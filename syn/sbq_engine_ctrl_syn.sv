// =============================================================================
// sbq_engine_ctrl_syn.sv : the engine's window control as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build. The widths are those that the engine gives the unit.
module sbq_engine_ctrl_syn (
    clk_i,
    rst_ni,
    ready_o,
    idle_o,
    dispatch_valid_i,
    dispatch_i,
    abort_i,
    result_valid_o,
    result_o,
    start_o,
    desc_o,
    tag_o,
    clear_next_o,
    scrub_valid_o,
    scrub_vtx_o,
    scrub_addr_o,
    count_o,
    count_last_i,
    art_pop_i,
    load_o,
    drop_o,
    load_valid_i,
    load_end_i,
    load_taken_i,
    stream_last_i,
    slab_valid_i,
    pass_start_o,
    pass_base_o,
    tree_count_o,
    height_o,
    pass_done_i,
    pass_visits_i,
    pass_links_i,
    pass_queued_i,
    pass_overflow_i,
    front_empty_i,
    grow_sig_i,
    grow_busy_i,
    fuse_valid_i,
    fuse_idle_i,
    entry_valid_i,
    entry_links_i,
    entry_height_i,
    tree_valid_i,
    odd_i,
    fuse_check_i,
    peel_start_o,
    peel_done_i,
    peel_open_o,
    find_to_peel_o,
    corr_busy_i,
    data_mask_i,
    cross_lo_i,
    cross_hi_i,
    peel_sig_i
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);
  localparam int unsigned HeightW = sbq_pkg::sbq_height_w(DMax);
  localparam int unsigned AccW = sbq_pkg::sbq_acc_w(DMax, Cfg.LAYERS_MAX * Cfg.S_MAX + 2 * Cfg.VPL);
  localparam int unsigned PopW = sbq_pkg::sbq_clog2(2 * Cfg.VPL + 1);

  `SBQ_TYPEDEF_ALL(Cfg)

  input logic clk_i;
  input logic rst_ni;
  output logic ready_o;
  output logic idle_o;
  input logic dispatch_valid_i;
  input dispatch_t dispatch_i;
  input logic abort_i;
  output logic result_valid_o;
  output result_t result_o;
  output logic start_o;
  output dispatch_t desc_o;
  output logic [sbq_pkg::TagW-1:0] tag_o;
  output logic clear_next_o;
  output logic scrub_valid_o;
  output vtx_t scrub_vtx_o;
  output logic [Cfg.VTX_W-1:0] scrub_addr_o;
  output logic count_o;
  input logic count_last_i;
  input logic [PopW-1:0] art_pop_i;
  output logic load_o;
  output logic drop_o;
  input logic load_valid_i;
  input logic load_end_i;
  input logic load_taken_i;
  input logic stream_last_i;
  input logic slab_valid_i;
  output logic pass_start_o;
  output logic [AccW-1:0] pass_base_o;
  output logic [Cfg.DEFECT_W-1:0] tree_count_o;
  output logic [HeightW-1:0] height_o;
  input logic pass_done_i;
  input logic [Cfg.DEFECT_W-1:0] pass_visits_i;
  input logic [Cfg.DEFECT_W+HeightW-1:0] pass_links_i;
  input logic [Cfg.DEFECT_W+3:0] pass_queued_i;
  input logic pass_overflow_i;
  input logic front_empty_i;
  input logic [sbq_pkg::CheckW-1:0] grow_sig_i;
  input logic grow_busy_i;
  input logic fuse_valid_i;
  input logic fuse_idle_i;
  input logic entry_valid_i;
  input logic [HeightW:0] entry_links_i;
  input logic [HeightW-1:0] entry_height_i;
  input logic tree_valid_i;
  input logic [Cfg.DEFECT_W-1:0] odd_i;
  input logic [sbq_pkg::CheckW-1:0] fuse_check_i;
  output logic peel_start_o;
  input logic peel_done_i;
  output logic peel_open_o;
  output logic find_to_peel_o;
  input logic corr_busy_i;
  input logic [Cfg.DQ_BITS-1:0] data_mask_i;
  input logic [Cfg.VPL-1:0] cross_lo_i;
  input logic [Cfg.VPL-1:0] cross_hi_i;
  input logic [sbq_pkg::CheckW-1:0] peel_sig_i;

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
      .start_o         (start_o),
      .desc_o          (desc_o),
      .tag_o           (tag_o),
      .clear_next_o    (clear_next_o),
      .scrub_valid_o   (scrub_valid_o),
      .scrub_vtx_o     (scrub_vtx_o),
      .scrub_addr_o    (scrub_addr_o),
      .count_o         (count_o),
      .count_last_i    (count_last_i),
      .art_pop_i       (art_pop_i),
      .load_o          (load_o),
      .drop_o          (drop_o),
      .load_valid_i    (load_valid_i),
      .load_end_i      (load_end_i),
      .load_taken_i    (load_taken_i),
      .stream_last_i   (stream_last_i),
      .slab_valid_i    (slab_valid_i),
      .pass_start_o    (pass_start_o),
      .pass_base_o     (pass_base_o),
      .tree_count_o    (tree_count_o),
      .height_o        (height_o),
      .pass_done_i     (pass_done_i),
      .pass_visits_i   (pass_visits_i),
      .pass_links_i    (pass_links_i),
      .pass_queued_i   (pass_queued_i),
      .pass_overflow_i (pass_overflow_i),
      .front_empty_i   (front_empty_i),
      .grow_sig_i      (grow_sig_i),
      .grow_busy_i     (grow_busy_i),
      .fuse_valid_i    (fuse_valid_i),
      .fuse_idle_i     (fuse_idle_i),
      .entry_valid_i   (entry_valid_i),
      .entry_links_i   (entry_links_i),
      .entry_height_i  (entry_height_i),
      .tree_valid_i    (tree_valid_i),
      .odd_i           (odd_i),
      .fuse_check_i    (fuse_check_i),
      .peel_start_o    (peel_start_o),
      .peel_done_i     (peel_done_i),
      .peel_open_o     (peel_open_o),
      .find_to_peel_o  (find_to_peel_o),
      .corr_busy_i     (corr_busy_i),
      .data_mask_i     (data_mask_i),
      .cross_lo_i      (cross_lo_i),
      .cross_hi_i      (cross_hi_i),
      .peel_sig_i      (peel_sig_i)
  );

endmodule
