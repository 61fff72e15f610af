// =============================================================================
// sbq_engine_load_syn.sv : the engine's loader as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build. The widths are those that the engine gives the unit.
module sbq_engine_load_syn (
    clk_i,
    rst_ni,
    start_i,
    start_art_lo_i,
    start_art_hi_i,
    layers_i,
    count_i,
    count_last_o,
    art_pop_o,
    load_i,
    drop_i,
    defect_valid_i,
    defect_ready_o,
    defect_i,
    load_valid_o,
    load_vtx_o,
    load_end_o,
    stream_taken_o,
    stream_last_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);
  localparam int unsigned PopW = sbq_pkg::sbq_clog2(2 * Cfg.VPL + 1);

  `SBQ_TYPEDEF_ALL(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic start_i;
  input logic [Cfg.VPL-1:0] start_art_lo_i;
  input logic [Cfg.VPL-1:0] start_art_hi_i;
  input logic [Cfg.LAYER_W-1:0] layers_i;
  input logic count_i;
  output logic count_last_o;
  output logic [PopW-1:0] art_pop_o;
  input logic load_i;
  input logic drop_i;
  input logic defect_valid_i;
  output logic defect_ready_o;
  input defect_t defect_i;
  output logic load_valid_o;
  output vtx_t load_vtx_o;
  output logic load_end_o;
  output logic stream_taken_o;
  output logic stream_last_o;

  sbq_engine_load #(
      .Cfg     (Cfg),
      .vtx_t   (vtx_t),
      .defect_t(defect_t),
      .PopW    (PopW)
  ) u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .start_art_lo_i(start_art_lo_i),
      .start_art_hi_i(start_art_hi_i),
      .layers_i      (layers_i),
      .count_i       (count_i),
      .count_last_o  (count_last_o),
      .art_pop_o     (art_pop_o),
      .load_i        (load_i),
      .drop_i        (drop_i),
      .defect_valid_i(defect_valid_i),
      .defect_ready_o(defect_ready_o),
      .defect_i      (defect_i),
      .load_valid_o  (load_valid_o),
      .load_vtx_o    (load_vtx_o),
      .load_end_o    (load_end_o),
      .stream_taken_o(stream_taken_o),
      .stream_last_o (stream_last_o)
  );

endmodule
