// =============================================================================
// sbq_peel_syn.sv : the engine's peeling unit as a synthesis and layout top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build.
module sbq_peel_syn (
    clk_i,
    rst_ni,
    clear_next_i,
    tag_i,
    scrub_valid_i,
    scrub_addr_i,
    graph_i,
    d_i,
    basis_i,
    layers_i,
    lower_open_i,
    upper_open_i,
    init_valid_i,
    init_vtx_i,
    tree_valid_i,
    tree_edge_i,
    tree_count_o,
    start_i,
    done_o,
    pfind_valid_o,
    pfind_ready_i,
    pfind_vtx_o,
    pfind_rsp_valid_i,
    pfind_rsp_parity_i,
    pfind_rsp_flag_i,
    corr_valid_o,
    corr_edge_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)
  `SBQ_TYPEDEF_ENGINE(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic clear_next_i;
  input logic [sbq_pkg::TagW-1:0] tag_i;
  input logic scrub_valid_i;
  input logic [Cfg.VTX_W-1:0] scrub_addr_i;
  input sbq_pkg::graph_e graph_i;
  input logic [sbq_pkg::DistW-1:0] d_i;
  input sbq_pkg::basis_e basis_i;
  input logic [Cfg.LAYER_W-1:0] layers_i;
  input logic lower_open_i;
  input logic upper_open_i;
  input logic init_valid_i;
  input vtx_t init_vtx_i;
  input logic tree_valid_i;
  input fuse_edge_t tree_edge_i;
  output logic [Cfg.DEFECT_W-1:0] tree_count_o;
  input logic start_i;
  output logic done_o;
  output logic pfind_valid_o;
  input logic pfind_ready_i;
  output vtx_t pfind_vtx_o;
  input logic pfind_rsp_valid_i;
  input logic pfind_rsp_parity_i;
  input logic pfind_rsp_flag_i;
  output logic corr_valid_o;
  output fuse_edge_t corr_edge_o;

  sbq_peel #(
      .Cfg         (Cfg),
      .vtx_t       (vtx_t),
      .fuse_edge_t (fuse_edge_t),
      .correction_t(correction_t)
  ) u_peel (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_next_i      (clear_next_i),
      .tag_i             (tag_i),
      .scrub_valid_i     (scrub_valid_i),
      .scrub_addr_i      (scrub_addr_i),
      .graph_i           (graph_i),
      .d_i               (d_i),
      .basis_i           (basis_i),
      .layers_i          (layers_i),
      .lower_open_i      (lower_open_i),
      .upper_open_i      (upper_open_i),
      .init_valid_i      (init_valid_i),
      .init_vtx_i        (init_vtx_i),
      .tree_valid_i      (tree_valid_i),
      .tree_edge_i       (tree_edge_i),
      .tree_count_o      (tree_count_o),
      .start_i           (start_i),
      .done_o            (done_o),
      .pfind_valid_o     (pfind_valid_o),
      .pfind_ready_i     (pfind_ready_i),
      .pfind_vtx_o       (pfind_vtx_o),
      .pfind_rsp_valid_i (pfind_rsp_valid_i),
      .pfind_rsp_parity_i(pfind_rsp_parity_i),
      .pfind_rsp_flag_i  (pfind_rsp_flag_i),
      .corr_valid_o      (corr_valid_o),
      .corr_edge_o       (corr_edge_o)
  );

endmodule
