// =============================================================================
// sbq_engine_syn.sv : decoding engine as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build.
module sbq_engine_syn (
    clk_i,
    rst_ni,
    ready_o,
    idle_o,
    dispatch_valid_i,
    dispatch_i,
    defect_valid_i,
    defect_ready_o,
    defect_i,
    slab_valid_i,
    slab_i,
    abort_i,
    result_valid_o,
    result_o,
    corr_valid_o,
    corr_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)

  input logic clk_i;
  input logic rst_ni;
  output logic ready_o;
  output logic idle_o;
  input logic dispatch_valid_i;
  input dispatch_t dispatch_i;
  input logic defect_valid_i;
  output logic defect_ready_o;
  input defect_t defect_i;
  input logic slab_valid_i;
  input slab_t slab_i;
  input logic abort_i;
  output logic result_valid_o;
  output result_t result_o;
  output logic corr_valid_o;
  output correction_t corr_o;

  sbq_engine #(
      .Cfg         (Cfg),
      .dispatch_t  (dispatch_t),
      .defect_t    (defect_t),
      .slab_t      (slab_t),
      .result_t    (result_t),
      .correction_t(correction_t)
  ) u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_o         (ready_o),
      .idle_o          (idle_o),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_i      (dispatch_i),
      .defect_valid_i  (defect_valid_i),
      .defect_ready_o  (defect_ready_o),
      .defect_i        (defect_i),
      .slab_valid_i    (slab_valid_i),
      .slab_i          (slab_i),
      .abort_i         (abort_i),
      .result_valid_o  (result_valid_o),
      .result_o        (result_o),
      .corr_valid_o    (corr_valid_o),
      .corr_o          (corr_o)
  );

endmodule
