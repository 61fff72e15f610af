// =============================================================================
// sbq_record_tb.sv : frame and release timer bench wrapper
// =============================================================================

`include "sbq_typedef.svh"

module sbq_record_tb #(
    parameter int unsigned DMax       = 11,
    parameter int unsigned NumEngines = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       reserve_valid_i,
    input  logic [              255:0] reserve_i,
    input  logic                       final_valid_i,
    input  logic [             2047:0] final_i,
    input  logic                       query_valid_i,
    input  logic [sbq_pkg::CycleW-1:0] query_time_i,
    output logic                       query_ok_o,
    output logic                       free_o,
    output logic [                7:0] free_id_o,
    output logic                       freed_o,
    output logic [sbq_pkg::CycleW-1:0] cycle_o,
    output logic                       m_axis_tvalid_o,
    input  logic                       m_axis_tready_i,
    output logic [ sbq_pkg::DataW-1:0] m_axis_tdata_o,
    output logic                       m_axis_tlast_o,
    output logic                       m_axis_tuser_o,
    output logic                       flip_strobe_o,
    output logic [                1:0] flip_o,
    output logic                       late_o,
    output logic                       incomplete_o,
    output logic                       overlap_o,
    output logic [               15:0] epoch_bits_o,
    output logic [               15:0] final_bits_o
);

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)

  epoch_t                  reserve;
  final_t                  final_result;
  logic                    body_valid;
  logic   [ Cfg.REL_W-1:0] body_rel;
  logic   [Cfg.BEAT_W-1:0] body_beat;
  logic   [          63:0] body_data;
  logic                    done_valid;
  logic   [ Cfg.REL_W-1:0] done_rel;
  logic   [           1:0] done_flip;
  logic   [ Cfg.REL_W-1:0] free_id;
  logic   [           1:0] frame_parity;

  assign reserve      = reserve_i[$bits(epoch_t)-1:0];
  assign final_result = final_i[$bits(final_t)-1:0];
  assign free_id_o    = 8'(free_id);
  assign epoch_bits_o = 16'($bits(epoch_t));
  assign final_bits_o = 16'($bits(final_t));

  sbq_frame #(
      .Cfg    (Cfg),
      .final_t(final_t),
      .epoch_t(epoch_t)
  ) u_frame (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_valid_i(reserve_valid_i),
      .reserve_i      (reserve),
      .final_valid_i  (final_valid_i),
      .final_i        (final_result),
      .body_valid_o   (body_valid),
      .body_rel_o     (body_rel),
      .body_beat_o    (body_beat),
      .body_data_o    (body_data),
      .done_valid_o   (done_valid),
      .done_rel_o     (done_rel),
      .done_flip_o    (done_flip),
      .frame_parity_o (frame_parity)
  );

  sbq_release #(
      .Cfg    (Cfg),
      .epoch_t(epoch_t)
  ) u_release (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cycle_o            (cycle_o),
      .query_valid_i      (query_valid_i),
      .query_time_i       (query_time_i),
      .query_ok_o         (query_ok_o),
      .free_o             (free_o),
      .free_id_o          (free_id),
      .freed_o            (freed_o),
      .reserve_valid_i    (reserve_valid_i),
      .reserve_i          (reserve),
      .body_valid_i       (body_valid),
      .body_rel_i         (body_rel),
      .body_beat_i        (body_beat),
      .body_data_i        (body_data),
      .done_valid_i       (done_valid),
      .done_rel_i         (done_rel),
      .done_flip_i        (done_flip),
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
      .bank_release_o     (),
      .bank_release_bank_o()
  );

endmodule
