// =============================================================================
// sbq_grow_syn.sv : the engine's growth unit as a synthesis and layout top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build. The widths are those that the engine gives the unit.
module sbq_grow_syn (
    clk_i,
    rst_ni,
    clear_next_i,
    graph_i,
    tag_i,
    d_i,
    basis_i,
    layers_i,
    lower_open_i,
    upper_open_i,
    w_space_i,
    w_time_i,
    limit_i,
    slab_valid_i,
    slab_i,
    scrub_valid_i,
    scrub_vtx_i,
    load_valid_i,
    load_vtx_i,
    pass_start_i,
    pass_base_i,
    tree_count_i,
    height_i,
    pass_done_o,
    pass_visits_o,
    pass_links_o,
    pass_fusions_o,
    pass_overflow_o,
    front_empty_o,
    grow_sig_o,
    busy_o,
    find_valid_o,
    find_ready_i,
    find_vtx_o,
    find_rsp_valid_i,
    find_rsp_parity_i,
    find_rsp_flag_i,
    find_rsp_height_i,
    fuse_valid_o,
    fuse_ready_i,
    fuse_edge_o,
    flush_next_o,
    entry_go_o,
    entry_head_i,
    entry_valid_i,
    entry_links_i,
    entry_height_i,
    entry_tree_i
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);
  localparam int unsigned HeightW = sbq_pkg::sbq_height_w(DMax);
  localparam int unsigned AccW = sbq_pkg::sbq_acc_w(DMax, Cfg.LAYERS_MAX * Cfg.S_MAX + 2 * Cfg.VPL);

  `SBQ_TYPEDEF_VTX(Cfg)
  `SBQ_TYPEDEF_ENGINE(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic clear_next_i;
  input sbq_pkg::graph_e graph_i;
  input logic [sbq_pkg::TagW-1:0] tag_i;
  input logic [sbq_pkg::DistW-1:0] d_i;
  input sbq_pkg::basis_e basis_i;
  input logic [Cfg.LAYER_W-1:0] layers_i;
  input logic lower_open_i;
  input logic upper_open_i;
  input logic [sbq_pkg::WeightW-1:0] w_space_i;
  input logic [sbq_pkg::WeightW-1:0] w_time_i;
  input logic [sbq_pkg::BudgetW-1:0] limit_i;
  input logic slab_valid_i;
  input logic [Cfg.ROW_W+Cfg.COL_W+sbq_pkg::WtWordW-1:0] slab_i;
  input logic scrub_valid_i;
  input vtx_t scrub_vtx_i;
  input logic load_valid_i;
  input vtx_t load_vtx_i;
  input logic pass_start_i;
  input logic [AccW-1:0] pass_base_i;
  input logic [Cfg.DEFECT_W-1:0] tree_count_i;
  input logic [HeightW-1:0] height_i;
  output logic pass_done_o;
  output logic [Cfg.DEFECT_W-1:0] pass_visits_o;
  output logic [Cfg.DEFECT_W+HeightW-1:0] pass_links_o;
  output logic [Cfg.DEFECT_W+3:0] pass_fusions_o;
  output logic pass_overflow_o;
  output logic front_empty_o;
  output logic [sbq_pkg::CheckW-1:0] grow_sig_o;
  output logic busy_o;
  output logic find_valid_o;
  input logic find_ready_i;
  output vtx_t find_vtx_o;
  input logic find_rsp_valid_i;
  input logic find_rsp_parity_i;
  input logic find_rsp_flag_i;
  input logic [HeightW-1:0] find_rsp_height_i;
  output logic fuse_valid_o;
  input logic fuse_ready_i;
  output fuse_edge_t fuse_edge_o;
  output logic flush_next_o;
  output logic entry_go_o;
  input logic entry_head_i;
  input logic entry_valid_i;
  input logic [HeightW:0] entry_links_i;
  input logic [HeightW-1:0] entry_height_i;
  input logic entry_tree_i;

  sbq_grow #(
      .Cfg        (Cfg),
      .vtx_t      (vtx_t),
      .fuse_edge_t(fuse_edge_t),
      .AccW       (AccW),
      .HeightW    (HeightW)
  ) u_grow (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_next_i     (clear_next_i),
      .graph_i          (graph_i),
      .tag_i            (tag_i),
      .d_i              (d_i),
      .basis_i          (basis_i),
      .layers_i         (layers_i),
      .lower_open_i     (lower_open_i),
      .upper_open_i     (upper_open_i),
      .w_space_i        (w_space_i),
      .w_time_i         (w_time_i),
      .limit_i          (limit_i),
      .slab_valid_i     (slab_valid_i),
      .slab_i           (slab_i),
      .scrub_valid_i    (scrub_valid_i),
      .scrub_vtx_i      (scrub_vtx_i),
      .load_valid_i     (load_valid_i),
      .load_vtx_i       (load_vtx_i),
      .pass_start_i     (pass_start_i),
      .pass_base_i      (pass_base_i),
      .tree_count_i     (tree_count_i),
      .height_i         (height_i),
      .pass_done_o      (pass_done_o),
      .pass_visits_o    (pass_visits_o),
      .pass_links_o     (pass_links_o),
      .pass_fusions_o   (pass_fusions_o),
      .pass_overflow_o  (pass_overflow_o),
      .front_empty_o    (front_empty_o),
      .grow_sig_o       (grow_sig_o),
      .busy_o           (busy_o),
      .find_valid_o     (find_valid_o),
      .find_ready_i     (find_ready_i),
      .find_vtx_o       (find_vtx_o),
      .find_rsp_valid_i (find_rsp_valid_i),
      .find_rsp_parity_i(find_rsp_parity_i),
      .find_rsp_flag_i  (find_rsp_flag_i),
      .find_rsp_height_i(find_rsp_height_i),
      .fuse_valid_o     (fuse_valid_o),
      .fuse_ready_i     (fuse_ready_i),
      .fuse_edge_o      (fuse_edge_o),
      .flush_next_o     (flush_next_o),
      .entry_go_o       (entry_go_o),
      .entry_head_i     (entry_head_i),
      .entry_valid_i    (entry_valid_i),
      .entry_links_i    (entry_links_i),
      .entry_height_i   (entry_height_i),
      .entry_tree_i     (entry_tree_i)
  );

endmodule
