// =============================================================================
// sbq_checker_tb.sv : duplicate checker test wrapper
// =============================================================================

`include "sbq_typedef.svh"

module sbq_checker_tb #(
    parameter int unsigned DMax = 11,
    parameter int unsigned NumEngines = 4,
    localparam sbq_pkg::sbq_cfg_t TbCfg = sbq_pkg::sbq_cfg(DMax, NumEngines),
    localparam int unsigned ResultW = TbCfg.WIN_W + 3 + sbq_pkg::StepW + 3 * sbq_pkg::CheckW +
        TbCfg.DQ_BITS + 2 * TbCfg.VPL,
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

    // Engine results, engine e in bits [e*ResultW +: ResultW]
    input logic [            NumEngines-1:0] result_valid_i,
    input logic [NumEngines * ResultW - 1:0] result_i,

    input  logic                   launch_valid_i,
    input  logic [      InfoW-1:0] launch_i,
    input  logic                   drop_valid_i,
    input  logic [TbCfg.ENG_W-1:0] drop_engine_i,
    input  logic [TbCfg.WIN_W-1:0] drop_win_i,
    output logic                   final_valid_o,
    output logic [TbCfg.WIN_W-1:0] final_win_o,
    output logic [     FinalW-1:0] final_o,
    output logic                   requeue_valid_o,
    output logic [TbCfg.WIN_W-1:0] requeue_win_o,
    output logic [ NumEngines-1:0] retired_o,

    input  logic [NumEngines-1:0] eng_en_i,
    input  logic [NumEngines-1:0] retire_i,
    output logic                  stat_window_o,
    output logic                  stat_duplicated_o,
    output logic                  stat_voted_o,
    output logic                  stat_overflow_o,
    output logic                  stat_not_decoded_o,
    output logic                  stat_mismatch_o,
    output logic                  stat_retired_o,
    output logic                  last_err_valid_o,
    output logic [          16:0] last_err_o
);

  localparam sbq_pkg::sbq_cfg_t Cfg = TbCfg;

  `SBQ_TYPEDEF_ALL(Cfg)

  logic    result_valid [NumEngines];
  result_t result       [NumEngines];
  final_t  final_result;

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    assign result_valid[e] = result_valid_i[e];
    assign result[e] = result_t'(result_i[e*ResultW+:ResultW]);
  end

  sbq_checker #(
      .Cfg       (Cfg),
      .result_t  (result_t),
      .win_info_t(win_info_t),
      .final_t   (final_t)
  ) u_checker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .result_valid_i    (result_valid),
      .result_i          (result),
      .launch_valid_i    (launch_valid_i),
      .launch_i          (win_info_t'(launch_i)),
      .drop_valid_i      (drop_valid_i),
      .drop_engine_i     (drop_engine_i),
      .drop_win_i        (drop_win_i),
      .final_valid_o     (final_valid_o),
      .final_win_o       (final_win_o),
      .final_o           (final_result),
      .requeue_valid_o   (requeue_valid_o),
      .requeue_win_o     (requeue_win_o),
      .retired_o         (retired_o),
      .partners_o        (),
      .eng_en_i          (eng_en_i),
      .retire_i          (retire_i),
      .stat_window_o     (stat_window_o),
      .stat_duplicated_o (stat_duplicated_o),
      .stat_voted_o      (stat_voted_o),
      .stat_overflow_o   (stat_overflow_o),
      .stat_not_decoded_o(stat_not_decoded_o),
      .stat_mismatch_o   (stat_mismatch_o),
      .stat_retired_o    (stat_retired_o),
      .last_err_valid_o  (last_err_valid_o),
      .last_err_o        (last_err_o)
  );

  assign final_o = final_result;

  // flat widths must match the structs
  if ($bits(
          result_t
      ) != ResultW || $bits(
          win_info_t
      ) != InfoW || $bits(
          final_t
      ) != FinalW) begin : g_width_check
    $error("sbq_checker_tb: flat port widths do not match the structs");
  end

endmodule
