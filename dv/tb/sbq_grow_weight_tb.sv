// =============================================================================
// sbq_grow_weight_tb.sv : slab weight store test wrapper
// =============================================================================

`include "sbq_typedef.svh"

module sbq_grow_weight_tb #(
    parameter  int unsigned       DMax       = 5,
    parameter  int unsigned       NumEngines = 4,
    localparam sbq_pkg::sbq_cfg_t Cfg        = sbq_pkg::sbq_cfg(DMax, NumEngines),
    localparam int unsigned       PlaqW      = Cfg.ROW_W + Cfg.COL_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [sbq_pkg::DistW-1:0] d_i,
    input logic                      basis_i,

    input logic                          slab_valid_i,
    input logic [             PlaqW-1:0] slab_plaq_i,
    input logic [9*sbq_pkg::WeightW-1:0] slab_word_i,

    input logic             read_first_i,
    input logic [PlaqW-1:0] read_plaq_i,
    input logic             read_second_i,

    output logic                              weight_valid_o,
    output logic [11:0][sbq_pkg::WeightW-1:0] weight_o
);

  `SBQ_TYPEDEF_VTX(Cfg)

  sbq_grow_weight #(
      .Cfg   (Cfg),
      .plaq_t(plaq_t)
  ) u_weight (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .d_i           (d_i),
      .basis_i       (sbq_pkg::basis_e'(basis_i)),
      .slab_valid_i  (slab_valid_i),
      .slab_plaq_i   (plaq_t'(slab_plaq_i)),
      .slab_word_i   (slab_word_i),
      .read_first_i  (read_first_i),
      .read_plaq_i   (plaq_t'(read_plaq_i)),
      .read_second_i (read_second_i),
      .weight_valid_o(weight_valid_o),
      .weight_o      (weight_o)
  );

endmodule
