// =============================================================================
// sbq_checker_syn.sv : duplicate checker as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build. Engine results enter packed, engine e in element e.
module sbq_checker_syn (
    clk_i,
    rst_ni,
    result_valid_i,
    result_i,
    launch_valid_i,
    launch_i,
    drop_valid_i,
    drop_engine_i,
    drop_win_i,
    final_valid_o,
    final_win_o,
    final_o,
    requeue_valid_o,
    requeue_win_o,
    retired_o,
    partners_o,
    eng_en_i,
    retire_i,
    stat_window_o,
    stat_duplicated_o,
    stat_voted_o,
    stat_overflow_o,
    stat_not_decoded_o,
    stat_mismatch_o,
    stat_retired_o,
    last_err_valid_o,
    last_err_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic [NumEngines-1:0] result_valid_i;
  input result_t [NumEngines-1:0] result_i;
  input logic launch_valid_i;
  input win_info_t launch_i;
  input logic drop_valid_i;
  input logic [Cfg.ENG_W-1:0] drop_engine_i;
  input logic [Cfg.WIN_W-1:0] drop_win_i;
  output logic final_valid_o;
  output logic [Cfg.WIN_W-1:0] final_win_o;
  output final_t final_o;
  output logic requeue_valid_o;
  output logic [Cfg.WIN_W-1:0] requeue_win_o;
  output logic [NumEngines-1:0] retired_o;
  output logic [NumEngines-1:0][NumEngines-1:0] partners_o;
  input logic [NumEngines-1:0] eng_en_i;
  input logic [NumEngines-1:0] retire_i;
  output logic stat_window_o;
  output logic stat_duplicated_o;
  output logic stat_voted_o;
  output logic stat_overflow_o;
  output logic stat_not_decoded_o;
  output logic stat_mismatch_o;
  output logic stat_retired_o;
  output logic last_err_valid_o;
  output logic [sbq_pkg::LastErrW-1:0] last_err_o;

  logic    engine_valid [NumEngines];
  result_t engine_result[NumEngines];

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    assign engine_valid[engine]  = result_valid_i[engine];
    assign engine_result[engine] = result_i[engine];
  end

  sbq_checker #(
      .Cfg       (Cfg),
      .result_t  (result_t),
      .win_info_t(win_info_t),
      .final_t   (final_t)
  ) u_checker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .result_valid_i    (engine_valid),
      .result_i          (engine_result),
      .launch_valid_i    (launch_valid_i),
      .launch_i          (launch_i),
      .drop_valid_i      (drop_valid_i),
      .drop_engine_i     (drop_engine_i),
      .drop_win_i        (drop_win_i),
      .final_valid_o     (final_valid_o),
      .final_win_o       (final_win_o),
      .final_o           (final_o),
      .requeue_valid_o   (requeue_valid_o),
      .requeue_win_o     (requeue_win_o),
      .retired_o         (retired_o),
      .partners_o        (partners_o),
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

endmodule
