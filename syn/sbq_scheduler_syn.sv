// =============================================================================
// sbq_scheduler_syn.sv : window scheduler as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build.
module sbq_scheduler_syn (
    clk_i,
    rst_ni,
    evt_valid_i,
    evt_i,
    win_free_o,
    cycle_i,
    rd_req_valid_o,
    rd_req_ready_i,
    rd_req_o,
    slab_busy_i,
    rel_valid_o,
    rel_o,
    epoch_valid_o,
    epoch_o,
    rel_free_i,
    rel_free_id_i,
    dispatch_valid_o,
    dispatch_o,
    dispatch_bank_o,
    abort_o,
    idle_i,
    ready_i,
    result_valid_i,
    launch_valid_o,
    launch_o,
    drop_valid_o,
    drop_engine_o,
    drop_win_o,
    final_valid_i,
    final_win_i,
    requeue_valid_i,
    requeue_win_i,
    retired_i,
    partners_i,
    lo_ok_i,
    hi_ok_i,
    art_win_o,
    art_lo_i,
    art_hi_i,
    carry_i,
    clear_valid_o,
    clear_win_o,
    eng_en_i,
    not_decoded_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic evt_valid_i;
  input round_evt_t evt_i;
  output logic win_free_o;
  input logic [sbq_pkg::CycleW-1:0] cycle_i;
  output logic [1:0] rd_req_valid_o;
  input logic [1:0] rd_req_ready_i;
  input logic [1:0] slab_busy_i;
  output rb_rd_req_t [1:0] rd_req_o;
  output logic rel_valid_o;
  output rb_range_t rel_o;
  output logic epoch_valid_o;
  output epoch_t epoch_o;
  input logic rel_free_i;
  input logic [Cfg.REL_W-1:0] rel_free_id_i;
  output logic [NumEngines-1:0] dispatch_valid_o;
  output dispatch_t dispatch_o;
  output logic dispatch_bank_o;
  output logic [NumEngines-1:0] abort_o;
  input logic [NumEngines-1:0] idle_i;
  input logic [NumEngines-1:0] ready_i;
  input logic [NumEngines-1:0] result_valid_i;
  output logic launch_valid_o;
  output win_info_t launch_o;
  output logic drop_valid_o;
  output logic [Cfg.ENG_W-1:0] drop_engine_o;
  output logic [Cfg.WIN_W-1:0] drop_win_o;
  input logic final_valid_i;
  input logic [Cfg.WIN_W-1:0] final_win_i;
  input logic requeue_valid_i;
  input logic [Cfg.WIN_W-1:0] requeue_win_i;
  input logic [NumEngines-1:0] retired_i;
  input logic [NumEngines-1:0][NumEngines-1:0] partners_i;
  input logic [Cfg.WIN_ENTRIES-1:0] lo_ok_i;
  input logic [Cfg.WIN_ENTRIES-1:0] hi_ok_i;
  output logic [Cfg.WIN_W-1:0] art_win_o;
  input logic [Cfg.VPL-1:0] art_lo_i;
  input logic [Cfg.VPL-1:0] art_hi_i;
  input sbq_pkg::win_flags_t carry_i;
  output logic clear_valid_o;
  output logic [Cfg.WIN_W-1:0] clear_win_o;
  input logic [NumEngines-1:0] eng_en_i;
  output logic not_decoded_o;

  sbq_scheduler #(
      .Cfg        (Cfg),
      .round_evt_t(round_evt_t),
      .dispatch_t (dispatch_t),
      .win_info_t (win_info_t),
      .epoch_t    (epoch_t),
      .rb_rd_req_t(rb_rd_req_t),
      .rb_range_t (rb_range_t)
  ) u_scheduler (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .evt_valid_i     (evt_valid_i),
      .evt_i           (evt_i),
      .win_free_o      (win_free_o),
      .cycle_i         (cycle_i),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .slab_busy_i     (slab_busy_i),
      .rd_req_o        (rd_req_o),
      .rel_valid_o     (rel_valid_o),
      .rel_o           (rel_o),
      .epoch_valid_o   (epoch_valid_o),
      .epoch_o         (epoch_o),
      .rel_free_i      (rel_free_i),
      .rel_free_id_i   (rel_free_id_i),
      .dispatch_valid_o(dispatch_valid_o),
      .dispatch_o      (dispatch_o),
      .dispatch_bank_o (dispatch_bank_o),
      .abort_o         (abort_o),
      .idle_i          (idle_i),
      .ready_i         (ready_i),
      .result_valid_i  (result_valid_i),
      .launch_valid_o  (launch_valid_o),
      .launch_o        (launch_o),
      .drop_valid_o    (drop_valid_o),
      .drop_engine_o   (drop_engine_o),
      .drop_win_o      (drop_win_o),
      .final_valid_i   (final_valid_i),
      .final_win_i     (final_win_i),
      .requeue_valid_i (requeue_valid_i),
      .requeue_win_i   (requeue_win_i),
      .retired_i       (retired_i),
      .partners_i      (partners_i),
      .lo_ok_i         (lo_ok_i),
      .hi_ok_i         (hi_ok_i),
      .art_win_o       (art_win_o),
      .art_lo_i        (art_lo_i),
      .art_hi_i        (art_hi_i),
      .carry_i         (carry_i),
      .clear_valid_o   (clear_valid_o),
      .clear_win_o     (clear_win_o),
      .eng_en_i        (eng_en_i),
      .not_decoded_o   (not_decoded_o)
  );

endmodule
