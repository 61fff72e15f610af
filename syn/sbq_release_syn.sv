// =============================================================================
// sbq_release_syn.sv : release timer as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build.
module sbq_release_syn (
    clk_i,
    rst_ni,
    cycle_o,
    query_valid_i,
    query_time_i,
    query_ok_o,
    free_o,
    free_id_o,
    freed_o,
    reserve_valid_i,
    reserve_i,
    body_valid_i,
    body_rel_i,
    body_beat_i,
    body_data_i,
    done_valid_i,
    done_rel_i,
    done_flip_i,
    m_axis_tvalid_o,
    m_axis_tready_i,
    m_axis_tdata_o,
    m_axis_tlast_o,
    m_axis_tuser_o,
    flip_strobe_o,
    flip_o,
    late_o,
    incomplete_o,
    overlap_o,
    bank_release_o,
    bank_release_bank_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);
  localparam int unsigned BeatW = Cfg.BEAT_W;

  `SBQ_TYPEDEF_ALL(Cfg)

  input logic clk_i;
  input logic rst_ni;
  output logic [sbq_pkg::CycleW-1:0] cycle_o;
  input logic query_valid_i;
  input logic [sbq_pkg::CycleW-1:0] query_time_i;
  output logic query_ok_o;
  output logic free_o;
  output logic [Cfg.REL_W-1:0] free_id_o;
  output logic freed_o;
  input logic reserve_valid_i;
  input epoch_t reserve_i;
  input logic body_valid_i;
  input logic [Cfg.REL_W-1:0] body_rel_i;
  input logic [BeatW-1:0] body_beat_i;
  input logic [sbq_pkg::DataW-1:0] body_data_i;
  input logic done_valid_i;
  input logic [Cfg.REL_W-1:0] done_rel_i;
  input logic [1:0] done_flip_i;
  output logic m_axis_tvalid_o;
  input logic m_axis_tready_i;
  output logic [sbq_pkg::DataW-1:0] m_axis_tdata_o;
  output logic m_axis_tlast_o;
  output logic m_axis_tuser_o;
  output logic flip_strobe_o;
  output logic [1:0] flip_o;
  output logic late_o;
  output logic incomplete_o;
  output logic overlap_o;
  output logic bank_release_o;
  output logic bank_release_bank_o;

  sbq_release #(
      .Cfg    (Cfg),
      .epoch_t(epoch_t),
      .BeatW  (BeatW)
  ) u_release (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cycle_o            (cycle_o),
      .query_valid_i      (query_valid_i),
      .query_time_i       (query_time_i),
      .query_ok_o         (query_ok_o),
      .free_o             (free_o),
      .free_id_o          (free_id_o),
      .freed_o            (freed_o),
      .reserve_valid_i    (reserve_valid_i),
      .reserve_i          (reserve_i),
      .body_valid_i       (body_valid_i),
      .body_rel_i         (body_rel_i),
      .body_beat_i        (body_beat_i),
      .body_data_i        (body_data_i),
      .done_valid_i       (done_valid_i),
      .done_rel_i         (done_rel_i),
      .done_flip_i        (done_flip_i),
      .m_axis_tvalid_o    (m_axis_tvalid_o),
      .m_axis_tready_i    (m_axis_tready_i),
      .m_axis_tdata_o     (m_axis_tdata_o),
      .m_axis_tlast_o     (m_axis_tlast_o),
      .m_axis_tuser_o     (m_axis_tuser_o),
      .flip_strobe_o      (flip_strobe_o),
      .flip_o             (flip_o),
      .late_o             (late_o),
      .incomplete_o       (incomplete_o),
      .overlap_o          (overlap_o),
      .bank_release_o     (bank_release_o),
      .bank_release_bank_o(bank_release_bank_o)
  );

endmodule
