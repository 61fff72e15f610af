// =============================================================================
// sbq_peel_tb.sv : peeling unit test wrapper
// =============================================================================

`include "sbq_typedef.svh"

module sbq_peel_tb #(
    parameter  int unsigned       DMax       = 11,
    parameter  int unsigned       NumEngines = 4,
    localparam sbq_pkg::sbq_cfg_t Cfg        = sbq_pkg::sbq_cfg(DMax, NumEngines),
    localparam int unsigned       VtxW       = Cfg.LAYER_W + Cfg.ROW_W + Cfg.COL_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     clear_next_i,
    input logic [sbq_pkg::TagW-1:0] tag_i,
    input logic                     scrub_valid_i,
    input logic [    Cfg.VTX_W-1:0] scrub_addr_i,

    input logic                      graph_i,
    input logic [sbq_pkg::DistW-1:0] d_i,
    input logic                      basis_i,
    input logic [   Cfg.LAYER_W-1:0] layers_i,
    input logic                      lower_open_i,
    input logic                      upper_open_i,

    input logic            init_valid_i,
    input logic [VtxW-1:0] init_vtx_i,

    input  logic                    tree_valid_i,
    input  logic [        VtxW-1:0] tree_x_i,
    input  logic [             3:0] tree_dir_i,
    input  logic [        VtxW-1:0] tree_far_i,
    input  logic                    tree_far_boundary_i,
    output logic [Cfg.DEFECT_W-1:0] tree_count_o,

    input  logic start_i,
    output logic done_o,

    output logic            pfind_valid_o,
    input  logic            pfind_ready_i,
    output logic [VtxW-1:0] pfind_vtx_o,
    input  logic            pfind_rsp_valid_i,
    input  logic            pfind_rsp_parity_i,
    input  logic            pfind_rsp_flag_i,

    output logic            corr_valid_o,
    output logic [VtxW-1:0] corr_x_o,
    output logic [     3:0] corr_dir_o,
    output logic [VtxW-1:0] corr_far_o,
    output logic            corr_far_boundary_o
);

  `SBQ_TYPEDEF_ALL(Cfg)

  // The field name far is fixed by the engine's edge type.
  // verilator lint_off SYMRSVDWORD
  typedef struct packed {
    vtx_t          x;
    sbq_pkg::dir_e dir;
    vtx_t          far;
    logic          far_boundary;
  } fuse_edge_t;
  // verilator lint_on SYMRSVDWORD

  fuse_edge_t tree_edge;
  fuse_edge_t corr_edge;
  vtx_t       pfind_vtx;


  // Phenomenological windows are driven with the three-bit codes of their
  // graph and circuit-level windows with the four-bit codes.
  function automatic sbq_pkg::dir_e dir_of_code(logic [3:0] code);
    if (graph_i) return sbq_pkg::dir_e'(code);
    return (code >= 4'd1 && code <= 4'd6) ? sbq_pkg::PhenLaneDir[code-1] : sbq_pkg::DirNone;
  endfunction

  function automatic logic [3:0] code_of_dir(sbq_pkg::dir_e dir);
    logic [3:0] code;
    if (graph_i) return 4'(dir);
    code = '0;
    for (int k = 0; k < sbq_pkg::PhenDirs; k++) begin
      if (sbq_pkg::PhenLaneDir[k] == dir) code = 4'(k + 1);
    end
    return code;
  endfunction

  assign tree_edge.x            = vtx_t'(tree_x_i);
  assign tree_edge.dir          = dir_of_code(tree_dir_i);
  assign tree_edge.far          = vtx_t'(tree_far_i);
  assign tree_edge.far_boundary = tree_far_boundary_i;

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
      .graph_i           (sbq_pkg::graph_e'(graph_i)),
      .d_i               (d_i),
      .basis_i           (sbq_pkg::basis_e'(basis_i)),
      .layers_i          (layers_i),
      .lower_open_i      (lower_open_i),
      .upper_open_i      (upper_open_i),
      .init_valid_i      (init_valid_i),
      .init_vtx_i        (vtx_t'(init_vtx_i)),
      .tree_valid_i      (tree_valid_i),
      .tree_edge_i       (tree_edge),
      .tree_count_o      (tree_count_o),
      .start_i           (start_i),
      .done_o            (done_o),
      .pfind_valid_o     (pfind_valid_o),
      .pfind_ready_i     (pfind_ready_i),
      .pfind_vtx_o       (pfind_vtx),
      .pfind_rsp_valid_i (pfind_rsp_valid_i),
      .pfind_rsp_parity_i(pfind_rsp_parity_i),
      .pfind_rsp_flag_i  (pfind_rsp_flag_i),
      .corr_valid_o      (corr_valid_o),
      .corr_edge_o       (corr_edge)
  );

  assign pfind_vtx_o         = pfind_vtx;
  assign corr_x_o            = corr_edge.x;
  assign corr_dir_o          = code_of_dir(corr_edge.dir);
  assign corr_far_o          = corr_edge.far;
  assign corr_far_boundary_o = corr_edge.far_boundary;

endmodule
