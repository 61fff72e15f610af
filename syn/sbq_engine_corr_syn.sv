// =============================================================================
// sbq_engine_corr_syn.sv : the engine's correction builder as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build.
module sbq_engine_corr_syn (
    clk_i,
    rst_ni,
    clear_i,
    desc_i,
    edge_valid_i,
    edge_i,
    corr_valid_o,
    corr_o,
    busy_o,
    data_mask_o,
    cross_lo_o,
    cross_hi_o,
    peel_sig_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)
  `SBQ_TYPEDEF_ENGINE(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic clear_i;
  input dispatch_t desc_i;
  input logic edge_valid_i;
  input fuse_edge_t edge_i;
  output logic corr_valid_o;
  output correction_t corr_o;
  output logic busy_o;
  output logic [Cfg.DQ_BITS-1:0] data_mask_o;
  output logic [Cfg.VPL-1:0] cross_lo_o;
  output logic [Cfg.VPL-1:0] cross_hi_o;
  output logic [sbq_pkg::CheckW-1:0] peel_sig_o;

  sbq_engine_corr #(
      .Cfg         (Cfg),
      .vtx_t       (vtx_t),
      .fuse_edge_t (fuse_edge_t),
      .dispatch_t  (dispatch_t),
      .correction_t(correction_t)
  ) u_corr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .desc_i      (desc_i),
      .edge_valid_i(edge_valid_i),
      .edge_i      (edge_i),
      .corr_valid_o(corr_valid_o),
      .corr_o      (corr_o),
      .busy_o      (busy_o),
      .data_mask_o (data_mask_o),
      .cross_lo_o  (cross_lo_o),
      .cross_hi_o  (cross_hi_o),
      .peel_sig_o  (peel_sig_o)
  );

endmodule
