// =============================================================================
// sbq_handoff_tb.sv : boundary handoff test wrapper
// =============================================================================

`include "sbq_typedef.svh"

module sbq_handoff_tb #(
    parameter int unsigned DMax = 11,
    parameter int unsigned NumEngines = 4,
    localparam sbq_pkg::sbq_cfg_t TbCfg = sbq_pkg::sbq_cfg(DMax, NumEngines),
    localparam int unsigned InfoW = 3 * TbCfg.WIN_W + TbCfg.REL_W + TbCfg.NUM_ENGINES +
        TbCfg.ENG_W + 1 + 2 + 2 + 2 * sbq_pkg::RoundW + sbq_pkg::DistW + sbq_pkg::BudgetW +
        sbq_pkg::CycleW + $bits(
        sbq_pkg::win_flags_t
    ) + 2,
    localparam int unsigned FinalW = InfoW + $bits(
        sbq_pkg::win_flags_t
    ) + TbCfg.DQ_BITS + 2 * TbCfg.VPL
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              final_valid_i,
    input logic [FinalW-1:0] final_i,

    input  logic                         clear_valid_i,
    input  logic [      TbCfg.WIN_W-1:0] clear_win_i,
    output logic [TbCfg.WIN_ENTRIES-1:0] lo_ok_o,
    output logic [TbCfg.WIN_ENTRIES-1:0] hi_ok_o,
    input  logic [      TbCfg.WIN_W-1:0] art_win_i,
    output logic [        TbCfg.VPL-1:0] art_lo_o,
    output logic [        TbCfg.VPL-1:0] art_hi_o,
    output logic [                  5:0] carry_o
);

  localparam sbq_pkg::sbq_cfg_t Cfg = TbCfg;

  `SBQ_TYPEDEF_ALL(Cfg)

  sbq_pkg::win_flags_t carry;

  sbq_handoff #(
      .Cfg    (Cfg),
      .final_t(final_t)
  ) u_handoff (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .final_valid_i(final_valid_i),
      .final_i      (final_t'(final_i)),
      .clear_valid_i(clear_valid_i),
      .clear_win_i  (clear_win_i),
      .lo_ok_o      (lo_ok_o),
      .hi_ok_o      (hi_ok_o),
      .art_win_i    (art_win_i),
      .art_lo_o     (art_lo_o),
      .art_hi_o     (art_hi_o),
      .carry_o      (carry)
  );

  assign carry_o = carry;

  if ($bits(final_t) != FinalW) begin : g_width_check
    $error("sbq_handoff_tb: flat port width does not match final_t");
  end

endmodule
