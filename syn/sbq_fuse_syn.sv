// =============================================================================
// sbq_fuse_syn.sv : the engine's fusion unit as a synthesis and layout top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build. The widths are those that the engine gives the unit.
module sbq_fuse_syn (
    clk_i,
    rst_ni,
    clear_next_i,
    flush_next_i,
    tag_i,
    scrub_valid_i,
    scrub_addr_i,
    init_valid_i,
    init_vtx_i,
    find_valid_i,
    find_ready_o,
    find_vtx_i,
    find_rsp_valid_o,
    find_rsp_root_o,
    find_rsp_parity_o,
    find_rsp_flag_o,
    find_rsp_height_o,
    fuse_valid_i,
    fuse_ready_o,
    fuse_edge_i,
    fuse_idle_o,
    entry_go_i,
    entry_head_o,
    entry_valid_o,
    entry_links_o,
    entry_height_o,
    tree_valid_o,
    tree_edge_o,
    odd_o,
    fuse_check_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);
  localparam int unsigned HeightW = sbq_pkg::sbq_height_w(DMax);

  `SBQ_TYPEDEF_VTX(Cfg)
  `SBQ_TYPEDEF_ENGINE(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic clear_next_i;
  input logic flush_next_i;
  input logic [sbq_pkg::TagW-1:0] tag_i;
  input logic scrub_valid_i;
  input logic [Cfg.VTX_W-1:0] scrub_addr_i;
  input logic init_valid_i;
  input vtx_t init_vtx_i;
  input logic find_valid_i;
  output logic find_ready_o;
  input vtx_t find_vtx_i;
  output logic find_rsp_valid_o;
  output logic [Cfg.VTX_W-1:0] find_rsp_root_o;
  output logic find_rsp_parity_o;
  output logic find_rsp_flag_o;
  output logic [HeightW-1:0] find_rsp_height_o;
  input logic fuse_valid_i;
  output logic fuse_ready_o;
  input fuse_edge_t fuse_edge_i;
  output logic fuse_idle_o;
  input logic entry_go_i;
  output logic entry_head_o;
  output logic entry_valid_o;
  output logic [HeightW:0] entry_links_o;
  output logic [HeightW-1:0] entry_height_o;
  output logic tree_valid_o;
  output fuse_edge_t tree_edge_o;
  output logic [Cfg.DEFECT_W-1:0] odd_o;
  output logic [sbq_pkg::CheckW-1:0] fuse_check_o;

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
      .init_vtx_i       (init_vtx_i),
      .find_valid_i     (find_valid_i),
      .find_ready_o     (find_ready_o),
      .find_vtx_i       (find_vtx_i),
      .find_rsp_valid_o (find_rsp_valid_o),
      .find_rsp_root_o  (find_rsp_root_o),
      .find_rsp_parity_o(find_rsp_parity_o),
      .find_rsp_flag_o  (find_rsp_flag_o),
      .find_rsp_height_o(find_rsp_height_o),
      .fuse_valid_i     (fuse_valid_i),
      .fuse_ready_o     (fuse_ready_o),
      .fuse_edge_i      (fuse_edge_i),
      .fuse_idle_o      (fuse_idle_o),
      .entry_go_i       (entry_go_i),
      .entry_head_o     (entry_head_o),
      .entry_valid_o    (entry_valid_o),
      .entry_links_o    (entry_links_o),
      .entry_height_o   (entry_height_o),
      .tree_valid_o     (tree_valid_o),
      .tree_edge_o      (tree_edge_o),
      .odd_o            (odd_o),
      .fuse_check_o     (fuse_check_o)
  );

endmodule
