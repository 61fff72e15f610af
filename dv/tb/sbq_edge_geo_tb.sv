// =============================================================================
// sbq_edge_geo_tb.sv : edge geometry test wrapper
// =============================================================================

`include "sbq_typedef.svh"

module sbq_edge_geo_tb #(
    parameter  int unsigned       DMax       = 5,
    parameter  int unsigned       NumEngines = 4,
    localparam sbq_pkg::sbq_cfg_t Cfg        = sbq_pkg::sbq_cfg(DMax, NumEngines),
    localparam int unsigned       VtxW       = Cfg.LAYER_W + Cfg.ROW_W + Cfg.COL_W
) (
    input logic                      circuit_i,
    input logic [sbq_pkg::DistW-1:0] d_i,
    input logic                      basis_i,
    input logic [   Cfg.LAYER_W-1:0] layers_i,
    input logic                      lower_open_i,
    input logic                      upper_open_i,
    input logic [          VtxW-1:0] vtx_i,
    input logic [               3:0] code_i,

    output logic                                exists_o,
    output logic [VtxW-1:0]                     far_o,
    output logic                                far_boundary_o,
    output logic [VtxW-1:0]                     owner_o,
    output logic [     2:0]                     slot_o,
    output logic                                inter_o,
    output logic [     1:0]                     data_valid_o,
    output logic [     1:0][sbq_pkg::DistW-1:0] data_r_o,
    output logic [     1:0][sbq_pkg::DistW-1:0] data_c_o
);

  `SBQ_TYPEDEF_VTX(Cfg)

  vtx_t geo_far;
  vtx_t geo_owner;

  sbq_edge_geo #(
      .Cfg  (Cfg),
      .vtx_t(vtx_t)
  ) u_geo (
      .circuit_i     (circuit_i),
      .d_i           (d_i),
      .basis_i       (sbq_pkg::basis_e'(basis_i)),
      .layers_i      (layers_i),
      .lower_open_i  (lower_open_i),
      .upper_open_i  (upper_open_i),
      .vtx_i         (vtx_t'(vtx_i)),
      .code_i        (code_i),
      .exists_o      (exists_o),
      .far_o         (geo_far),
      .far_boundary_o(far_boundary_o),
      .owner_o       (geo_owner),
      .slot_o        (slot_o),
      .inter_o       (inter_o),
      .data_valid_o  (data_valid_o),
      .data_r_o      (data_r_o),
      .data_c_o      (data_c_o)
  );

  assign far_o   = VtxW'(geo_far);
  assign owner_o = VtxW'(geo_owner);

endmodule
