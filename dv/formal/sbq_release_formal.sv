// =============================================================================
// sbq_release_formal.sv : release cycle proof harness for the release timer
// =============================================================================

`include "sbq_typedef.svh"

module sbq_release_formal (
    input logic clk_i,
    input logic rst_ni,

    // free stimulus
    input logic                       query_valid_i,
    input logic [sbq_pkg::CycleW-1:0] query_time_i,
    input logic                       reserve_valid_i,
    input logic [sbq_pkg::CycleW-1:0] reserve_lead_i,
    input logic [sbq_pkg::EpochW-1:0] reserve_epoch_i,
    input logic [                2:0] reserve_sections_i,
    input logic                       reserve_final_i,
    input logic                       done_valid_i,
    input logic [                2:0] done_rel_i,
    input logic [                1:0] done_flip_i,
    input logic                       m_axis_tready_i
);

  import sbq_pkg::*;

  localparam sbq_cfg_t Cfg = sbq_cfg(3, 2);

  `SBQ_TYPEDEF_ALL(Cfg)

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic   [   CycleW-1:0] cycle;
  logic                   query_ok;
  logic                   free;
  logic   [Cfg.REL_W-1:0] free_id;
  epoch_t                 reserve;
  logic                   tvalid;
  logic   [    DataW-1:0] tdata;
  logic                   tlast;
  logic                   tuser;
  logic                   strobe;
  logic   [          1:0] flip;
  logic                   late;
  logic                   incomplete;
  logic                   overlap;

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
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cycle_o            (cycle),
      .query_valid_i      (query_valid_i),
      .query_time_i       (query_time_i),
      .query_ok_o         (query_ok),
      .free_o             (free),
      .free_id_o          (free_id),
      .freed_o            (),
      .reserve_valid_i    (reserve_valid_i),
      .reserve_i          (reserve),
      .body_valid_i       (1'b0),
      .body_rel_i         ('0),
      .body_beat_i        ('0),
      .body_data_i        ('0),
      .done_valid_i       (done_valid_i),
      .done_rel_i         (done_rel_i),
      .done_flip_i        (done_flip_i),
      .m_axis_tvalid_o    (tvalid),
      .m_axis_tready_i    (m_axis_tready_i),
      .m_axis_tdata_o     (tdata),
      .m_axis_tlast_o     (tlast),
      .m_axis_tuser_o     (tuser),
      .flip_strobe_o      (strobe),
      .flip_o             (flip),
      .late_o             (late),
      .incomplete_o       (incomplete),
      .overlap_o          (overlap),
      .bank_release_o     (),
      .bank_release_bank_o()
  );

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
    if (!first_q) assume (rst_ni);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The invariants sit on the unit's own state, so they are bound into it.
  bind sbq_release sbq_release_props #(
      .Entries  (Entries),
      .RelW     (RelW),
      .ObufDepth(ObufDepth),
      .ObufW    (ObufW),
      .QueueW   (QueueW),
      .RecordMax(Cfg.R_MAX)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .used_q         (used_q),
      .fired_q        (fired_q),
      .hit            (hit),
      .fire_q         (fire_q),
      .fire_any_q     (fire_any_q),
      .due_q          (due_q),
      .cycle_q        (cycle_q),
      .reserve_valid_i(reserve_valid_i),
      .reserve_due_i  (reserve_i.release_cycle),
      .free_o         (free_o),
      .free_id_o      (free_id_o),
      .flip_strobe_o  (flip_strobe_o),
      .obuf_q         (obuf_q),
      .ocount_q       (ocount_q),
      .gen_busy_q     (gen_busy_q),
      .gen_rel_q      (gen_rel_q),
      .gen_beat_q     (gen_beat_q),
      .read_q         (read_q),
      .read_rel_q     (read_rel_q),
      .read_last_q    (read_last_q),
      .order_q        (order_q),
      .order_count_q  (order_count_q),
      .on_time_q      (on_time_q)
  );

endmodule
