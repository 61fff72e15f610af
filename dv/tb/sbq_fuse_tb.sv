// =============================================================================
// sbq_fuse_tb.sv : fusion unit test wrapper
// =============================================================================

`include "sbq_typedef.svh"

module sbq_fuse_tb #(
    parameter  int unsigned       DMax       = 11,
    parameter  int unsigned       NumEngines = 4,
    localparam sbq_pkg::sbq_cfg_t Cfg        = sbq_pkg::sbq_cfg(DMax, NumEngines),
    localparam int unsigned       VtxW       = Cfg.LAYER_W + Cfg.ROW_W + Cfg.COL_W,
    localparam int unsigned       HeightW    = sbq_pkg::sbq_clog2(sbq_pkg::sbq_link_max(DMax) + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     clear_next_i,
    input logic                     flush_next_i,
    input logic [sbq_pkg::TagW-1:0] tag_i,
    input logic                     scrub_valid_i,
    input logic [    Cfg.VTX_W-1:0] scrub_addr_i,

    input logic            init_valid_i,
    input logic [VtxW-1:0] init_vtx_i,

    input  logic                 find_valid_i,
    output logic                 find_ready_o,
    input  logic [     VtxW-1:0] find_vtx_i,
    output logic                 find_rsp_valid_o,
    output logic [Cfg.VTX_W-1:0] find_rsp_root_o,
    output logic                 find_rsp_parity_o,
    output logic                 find_rsp_flag_o,
    output logic [  HeightW-1:0] find_rsp_height_o,

    input  logic            fuse_valid_i,
    output logic            fuse_ready_o,
    input  logic [VtxW-1:0] fuse_x_i,
    input  logic [     2:0] fuse_dir_i,
    input  logic [VtxW-1:0] fuse_far_i,
    input  logic            fuse_far_boundary_i,
    output logic            fuse_idle_o,

    // held entries wait at the head, so the default lets every entry go
    input  logic               entry_hold_i,
    output logic               entry_head_o,
    output logic               entry_valid_o,
    output logic [  HeightW:0] entry_links_o,
    output logic [HeightW-1:0] entry_height_o,

    output logic            tree_valid_o,
    output logic [VtxW-1:0] tree_x_o,
    output logic [     2:0] tree_dir_o,
    output logic [VtxW-1:0] tree_far_o,
    output logic            tree_far_boundary_o,

    output logic [   Cfg.DEFECT_W-1:0] odd_o,
    output logic [sbq_pkg::CheckW-1:0] fuse_check_o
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

  fuse_edge_t fuse_edge;
  fuse_edge_t tree_edge;
  logic [Cfg.VTX_W-1:0] find_rsp_root;


  // the unit tests drive the three-bit codes of the phenomenological graph
  function automatic sbq_pkg::dir_e dir_of_code(logic [2:0] code);
    return (code >= 3'd1 && code <= 3'd6) ? sbq_pkg::PhenLaneDir[code-1] : sbq_pkg::DirNone;
  endfunction

  function automatic logic [2:0] code_of_dir(sbq_pkg::dir_e dir);
    logic [2:0] code;
    code = '0;
    for (int k = 0; k < sbq_pkg::PhenDirs; k++) begin
      if (sbq_pkg::PhenLaneDir[k] == dir) code = 3'(k + 1);
    end
    return code;
  endfunction

  assign fuse_edge.x            = vtx_t'(fuse_x_i);
  assign fuse_edge.dir          = dir_of_code(fuse_dir_i);
  assign fuse_edge.far          = vtx_t'(fuse_far_i);
  assign fuse_edge.far_boundary = fuse_far_boundary_i;

  sbq_fuse #(
      .Cfg        (Cfg),
      .vtx_t      (vtx_t),
      .fuse_edge_t(fuse_edge_t),
      .HeightW    (HeightW)
  ) u_fuse (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_next_i     (clear_next_i),
      .flush_next_i     (flush_next_i),
      .tag_i            (tag_i),
      .scrub_valid_i    (scrub_valid_i),
      .scrub_addr_i     (scrub_addr_i),
      .init_valid_i     (init_valid_i),
      .init_vtx_i       (vtx_t'(init_vtx_i)),
      .find_valid_i     (find_valid_i),
      .find_ready_o     (find_ready_o),
      .find_vtx_i       (vtx_t'(find_vtx_i)),
      .find_rsp_valid_o (find_rsp_valid_o),
      .find_rsp_root_o  (find_rsp_root),
      .find_rsp_parity_o(find_rsp_parity_o),
      .find_rsp_flag_o  (find_rsp_flag_o),
      .find_rsp_height_o(find_rsp_height_o),
      .fuse_valid_i     (fuse_valid_i),
      .fuse_ready_o     (fuse_ready_o),
      .fuse_edge_i      (fuse_edge),
      .fuse_idle_o      (fuse_idle_o),
      .entry_go_i       (!entry_hold_i),
      .entry_head_o     (entry_head_o),
      .entry_valid_o    (entry_valid_o),
      .entry_links_o    (entry_links_o),
      .entry_height_o   (entry_height_o),
      .tree_valid_o     (tree_valid_o),
      .tree_edge_o      (tree_edge),
      .odd_o            (odd_o),
      .fuse_check_o     (fuse_check_o)
  );

  assign find_rsp_root_o     = find_rsp_root;
  assign tree_x_o            = tree_edge.x;
  assign tree_dir_o          = code_of_dir(tree_edge.dir);
  assign tree_far_o          = tree_edge.far;
  assign tree_far_boundary_o = tree_edge.far_boundary;

endmodule
