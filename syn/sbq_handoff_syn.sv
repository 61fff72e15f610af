// =============================================================================
// sbq_handoff_syn.sv : boundary handoff as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build.
module sbq_handoff_syn (
    clk_i,
    rst_ni,
    final_valid_i,
    final_i,
    clear_valid_i,
    clear_win_i,
    lo_ok_o,
    hi_ok_o,
    art_win_i,
    art_lo_o,
    art_hi_o,
    carry_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic final_valid_i;
  input final_t final_i;
  input logic clear_valid_i;
  input logic [Cfg.WIN_W-1:0] clear_win_i;
  output logic [Cfg.WIN_ENTRIES-1:0] lo_ok_o;
  output logic [Cfg.WIN_ENTRIES-1:0] hi_ok_o;
  input logic [Cfg.WIN_W-1:0] art_win_i;
  output logic [Cfg.VPL-1:0] art_lo_o;
  output logic [Cfg.VPL-1:0] art_hi_o;
  output sbq_pkg::win_flags_t carry_o;

  sbq_handoff #(
      .Cfg    (Cfg),
      .final_t(final_t)
  ) u_handoff (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .final_valid_i(final_valid_i),
      .final_i      (final_i),
      .clear_valid_i(clear_valid_i),
      .clear_win_i  (clear_win_i),
      .lo_ok_o      (lo_ok_o),
      .hi_ok_o      (hi_ok_o),
      .art_win_i    (art_win_i),
      .art_lo_o     (art_lo_o),
      .art_hi_o     (art_hi_o),
      .carry_o      (carry_o)
  );

endmodule
