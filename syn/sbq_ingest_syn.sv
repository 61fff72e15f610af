// =============================================================================
// sbq_ingest_syn.sv : syndrome ingest as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build.
module sbq_ingest_syn (
    clk_i,
    rst_ni,
    s_axis_tvalid_i,
    s_axis_tready_o,
    s_axis_tdata_i,
    s_axis_tlast_i,
    s_axis_tuser_i,
    cycle_i,
    xcfg_i,
    apb_fence_i,
    engines_ready_i,
    bank_loaded_i,
    latch_valid_o,
    latch_bank_o,
    unlatch_valid_o,
    unlatch_bank_o,
    rb_free_i,
    rb_slot_i,
    win_free_i,
    rel_freed_i,
    spacing_query_o,
    spacing_time_o,
    spacing_ok_i,
    rb_wr_valid_o,
    rb_wr_o,
    evt_valid_o,
    evt_o,
    stat_o,
    active_o,
    holding_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic s_axis_tvalid_i;
  output logic s_axis_tready_o;
  input logic [sbq_pkg::DataW-1:0] s_axis_tdata_i;
  input logic s_axis_tlast_i;
  input logic s_axis_tuser_i;
  input logic [sbq_pkg::CycleW-1:0] cycle_i;
  input sbq_pkg::xcfg_t xcfg_i;
  input logic apb_fence_i;
  input logic engines_ready_i;
  input logic [1:0] bank_loaded_i;
  output logic latch_valid_o;
  output logic latch_bank_o;
  output logic unlatch_valid_o;
  output logic unlatch_bank_o;
  input logic rb_free_i;
  input logic [Cfg.SLOT_W-1:0] rb_slot_i;
  input logic win_free_i;
  input logic rel_freed_i;
  output logic spacing_query_o;
  output logic [sbq_pkg::CycleW-1:0] spacing_time_o;
  input logic spacing_ok_i;
  output logic rb_wr_valid_o;
  output rb_wr_t rb_wr_o;
  output logic evt_valid_o;
  output round_evt_t evt_o;
  output sbq_pkg::ingest_evt_t stat_o;
  output logic active_o;
  output logic holding_o;

  sbq_ingest #(
      .Cfg        (Cfg),
      .rb_wr_t    (rb_wr_t),
      .round_evt_t(round_evt_t)
  ) u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .cycle_i        (cycle_i),
      .xcfg_i         (xcfg_i),
      .apb_fence_i    (apb_fence_i),
      .engines_ready_i(engines_ready_i),
      .bank_loaded_i  (bank_loaded_i),
      .latch_valid_o  (latch_valid_o),
      .latch_bank_o   (latch_bank_o),
      .unlatch_valid_o(unlatch_valid_o),
      .unlatch_bank_o (unlatch_bank_o),
      .rb_free_i      (rb_free_i),
      .rb_slot_i      (rb_slot_i),
      .win_free_i     (win_free_i),
      .rel_freed_i    (rel_freed_i),
      .spacing_query_o(spacing_query_o),
      .spacing_time_o (spacing_time_o),
      .spacing_ok_i   (spacing_ok_i),
      .rb_wr_valid_o  (rb_wr_valid_o),
      .rb_wr_o        (rb_wr_o),
      .evt_valid_o    (evt_valid_o),
      .evt_o          (evt_o),
      .stat_o         (stat_o),
      .active_o       (active_o),
      .holding_o      (holding_o)
  );

endmodule
