// =============================================================================
// sbq_release_formal.sv : release cycle proof harness for the release timer
// =============================================================================

`include "sbq_typedef.svh"

module sbq_release_formal (
    input logic clk_i,
    input logic rst_ni,

    // free stimulus
    input logic                         query_valid_i,
    input logic [sbq_pkg::CycleW-1:0]   query_time_i,
    input logic                         reserve_valid_i,
    input logic [sbq_pkg::CycleW-1:0]   reserve_lead_i,
    input logic [sbq_pkg::EpochW-1:0]   reserve_epoch_i,
    input logic [                  2:0] reserve_sections_i,
    input logic                         reserve_final_i,
    input logic                         reserve_track_i,
    input logic                         done_valid_i,
    input logic [                  2:0] done_rel_i,
    input logic [                  1:0] done_flip_i,
    input logic                         m_axis_tready_i
);

  import sbq_pkg::*;

  localparam sbq_cfg_t Cfg = sbq_cfg(3, 2);

  `SBQ_TYPEDEF_ALL(Cfg)

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic [CycleW-1:0] cycle;
  logic              query_ok;
  logic              free;
  logic [ Cfg.REL_W-1:0] free_id;
  epoch_t            reserve;
  logic              tvalid;
  logic [ DataW-1:0] tdata;
  logic              tlast;
  logic              tuser;
  logic              strobe;
  logic [       1:0] flip;
  logic              late;
  logic              incomplete;
  logic              overlap;

  // d = 3 with the record length of the reservation's own section count
  always_comb begin
    reserve               = '0;
    reserve.rel           = free_id;
    reserve.release_cycle = cycle + reserve_lead_i;
    reserve.round         = RoundW'(reserve_epoch_i);
    reserve.final_epoch   = reserve_final_i;
    reserve.d             = DistW'(3);
    reserve.epoch         = reserve_epoch_i;
    reserve.sections      = reserve_sections_i;
  end

  sbq_release #(
      .Cfg    (Cfg),
      .epoch_t(epoch_t)
  ) u_release (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_o        (cycle),
      .query_valid_i  (query_valid_i),
      .query_time_i   (query_time_i),
      .query_ok_o     (query_ok),
      .free_o         (free),
      .free_id_o      (free_id),
      .reserve_valid_i(reserve_valid_i),
      .reserve_i      (reserve),
      .body_valid_i   (1'b0),
      .body_rel_i     ('0),
      .body_beat_i    ('0),
      .body_data_i    ('0),
      .done_valid_i   (done_valid_i),
      .done_rel_i     (done_rel_i),
      .done_flip_i    (done_flip_i),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser),
      .flip_strobe_o  (strobe),
      .flip_o         (flip),
      .late_o         (late),
      .incomplete_o   (incomplete),
      .overlap_o      (overlap)
  );

  // ===========================================================================
  // Tracked record
  // ===========================================================================

  // One reservation, chosen by the solver, is followed to its release.
  logic                tracking_q;
  logic [CycleW-1:0]   due_q;
  logic [EpochW-1:0]   epoch_q;
  logic                presented_q;
  logic                taken_q;
  logic                track;
  logic                header_tracked;

  assign track          = reserve_valid_i && reserve_track_i && !tracking_q;
  assign header_tracked = tvalid && tuser && tdata[47:32] == epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q  <= 1'b0;
      due_q       <= '0;
      epoch_q     <= '0;
      presented_q <= 1'b0;
      taken_q     <= 1'b0;
    end else begin
      if (track) begin
        tracking_q <= 1'b1;
        due_q      <= reserve.release_cycle;
        epoch_q    <= reserve_epoch_i;
      end
      if (tracking_q && header_tracked) presented_q <= 1'b1;
      if (tracking_q && header_tracked && m_axis_tready_i) taken_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_ni);
    // The scheduler reserves the entry offered as free, and a release lies
    // at least two cycles and less than half the counter range ahead.
    if (reserve_valid_i) begin
      assume (free);
      assume (reserve_lead_i >= CycleW'(2) && !reserve_lead_i[CycleW-1]);
      assume (reserve_sections_i == 3'd2 || reserve_sections_i == 3'd4);
    end
    // The epoch field is payload to this unit, so its top bit marks the
    // tracked record and no other.
    if (reserve_valid_i) assume (reserve_epoch_i[EpochW-1] == track);
    // no reset once the tracked record is reserved
    if (tracking_q) assume (rst_ni);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(posedge clk_i) begin
    if (rst_ni && !first_q && tracking_q) begin
      // the strobe pulses in the release cycle
      if (cycle == due_q) strobe_at_release : assert (strobe);
      // the record is never presented before its release cycle
      if (header_tracked) record_not_early : assert (cycle - due_q < CycleW'(1) << (CycleW - 1));
      // and its header is taken once
      if (header_tracked && m_axis_tready_i) record_once : assert (!taken_q);
    end
  end

endmodule
