// =============================================================================
// sbq_scheduler_tb.sv : scheduler wrapper for the unit testbench
// =============================================================================

`include "sbq_typedef.svh"

module sbq_scheduler_tb
  import sbq_pkg::*;
#(
    parameter  int unsigned DMax       = 3,
    parameter  int unsigned NumEngines = 4,
    parameter  int unsigned CycleStart = 0,
    localparam sbq_cfg_t    Cfg        = sbq_cfg(DMax, NumEngines),
    localparam int unsigned SummaryW   = 9 + Cfg.WIN_W + 2 * NumEngines
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // ingest
    input  logic                                        evt_valid_i,
    input  logic [                1:0]                  evt_kind_i,
    input  logic                                        evt_first_i,
    input  logic [         RoundW-1:0]                  evt_round_i,
    input  logic [     Cfg.SLOT_W-1:0]                  evt_slot_i,
    input  logic [         StampW-1:0]                  evt_stamp_i,
    input  logic [       Cfg.PLAQ_W:0]                  evt_count_x_i,
    input  logic [       Cfg.PLAQ_W:0]                  evt_count_z_i,
    input  logic [          DistW-1:0]                  xcfg_d_i,
    input  logic [          DistW-1:0]                  xcfg_c_i,
    input  logic [          DistW-1:0]                  xcfg_u_i,
    input  logic [       LatencyW-1:0]                  xcfg_latency_i,
    input  logic [        BudgetW-1:0]                  xcfg_budget_i,
    input  logic                                        xcfg_init_basis_i,
    input  logic                                        xcfg_readout_basis_i,
    input  logic                                        xcfg_graph_i,
    input  logic                                        xcfg_bank_i,
    output logic                                        win_free_o,
    output logic [         CycleW-1:0]                  cycle_o,
    // round buffer
    output logic [                1:0]                  rd_req_valid_o,
    input  logic [                1:0]                  rd_req_ready_i,
    input  logic [                1:0]                  slab_busy_i,
    output logic [                1:0][ Cfg.SLOT_W-1:0] rd_first_o,
    output logic [                1:0][Cfg.LAYER_W-1:0] rd_count_o,
    output logic                                        rel_valid_o,
    output logic                                        rel_basis_o,
    output logic [     Cfg.SLOT_W-1:0]                  rel_first_o,
    output logic [    Cfg.LAYER_W-1:0]                  rel_count_o,
    // release timer
    output logic                                        epoch_valid_o,
    output logic [      Cfg.REL_W-1:0]                  epoch_rel_o,
    output logic [         CycleW-1:0]                  epoch_release_o,
    output logic [         StampW-1:0]                  epoch_stamp_o,
    output logic [         RoundW-1:0]                  epoch_round_o,
    output logic                                        epoch_final_o,
    output logic                                        epoch_aborted_o,
    output logic [          DistW-1:0]                  epoch_d_o,
    output logic [         EpochW-1:0]                  epoch_index_o,
    output logic [                2:0]                  epoch_sections_o,
    input  logic                                        rel_free_i,
    input  logic [      Cfg.REL_W-1:0]                  rel_free_id_i,
    // engines
    output logic [     NumEngines-1:0]                  dispatch_valid_o,
    output logic [      Cfg.WIN_W-1:0]                  dsp_win_o,
    output logic                                        dsp_basis_o,
    output logic [                1:0]                  dsp_kind_o,
    output logic [    Cfg.LAYER_W-1:0]                  dsp_layers_o,
    output logic                                        dsp_lower_open_o,
    output logic                                        dsp_upper_open_o,
    output logic [    Cfg.LAYER_W-1:0]                  dsp_space_lo_o,
    output logic [    Cfg.LAYER_W-1:0]                  dsp_space_hi_o,
    output logic [    Cfg.LAYER_W-1:0]                  dsp_time_lo_o,
    output logic [    Cfg.LAYER_W-1:0]                  dsp_time_hi_o,
    output logic                                        dsp_cross_lo_en_o,
    output logic [    Cfg.LAYER_W-1:0]                  dsp_cross_lo_layer_o,
    output logic                                        dsp_cross_hi_en_o,
    output logic [    Cfg.LAYER_W-1:0]                  dsp_cross_hi_layer_o,
    output logic [        Cfg.VPL-1:0]                  dsp_art_lo_o,
    output logic [        Cfg.VPL-1:0]                  dsp_art_hi_o,
    output logic [        BudgetW-1:0]                  dsp_limit_o,
    output logic [          DistW-1:0]                  dsp_d_o,
    output logic [        WeightW-1:0]                  dsp_w_space_o,
    output logic [        WeightW-1:0]                  dsp_w_time_o,
    output logic                                        dsp_graph_o,
    output logic                                        dsp_bank_o,
    output logic [     NumEngines-1:0]                  abort_o,
    input  logic [     NumEngines-1:0]                  idle_i,
    input  logic [     NumEngines-1:0]                  ready_i,
    input  logic [     NumEngines-1:0]                  result_valid_i,
    // checker
    output logic                                        launch_valid_o,
    output logic [      Cfg.WIN_W-1:0]                  ln_win_o,
    output logic                                        ln_basis_o,
    output logic [                1:0]                  ln_kind_o,
    output logic [      Cfg.REL_W-1:0]                  ln_rel_o,
    output logic [                1:0]                  ln_section_o,
    output logic [         RoundW-1:0]                  ln_first_round_o,
    output logic [         RoundW-1:0]                  ln_last_round_o,
    output logic [        BudgetW-1:0]                  ln_limit_o,
    output logic [         CycleW-1:0]                  ln_deadline_o,
    output logic [                5:0]                  ln_carry_o,
    output logic                                        ln_lo_target_en_o,
    output logic [      Cfg.WIN_W-1:0]                  ln_lo_target_o,
    output logic                                        ln_hi_target_en_o,
    output logic [      Cfg.WIN_W-1:0]                  ln_hi_target_o,
    output logic [     NumEngines-1:0]                  ln_copies_o,
    output logic [      Cfg.ENG_W-1:0]                  ln_primary_o,
    output logic [          DistW-1:0]                  ln_d_o,
    output logic                                        drop_valid_o,
    output logic [      Cfg.ENG_W-1:0]                  drop_engine_o,
    output logic [      Cfg.WIN_W-1:0]                  drop_win_o,
    input  logic                                        final_valid_i,
    input  logic [      Cfg.WIN_W-1:0]                  final_win_i,
    input  logic                                        requeue_valid_i,
    input  logic [      Cfg.WIN_W-1:0]                  requeue_win_i,
    input  logic [     NumEngines-1:0]                  retired_i,
    input  logic [     NumEngines-1:0][ NumEngines-1:0] partners_i,
    // handoff
    input  logic [Cfg.WIN_ENTRIES-1:0]                  lo_ok_i,
    input  logic [Cfg.WIN_ENTRIES-1:0]                  hi_ok_i,
    output logic [      Cfg.WIN_W-1:0]                  art_win_o,
    input  logic [        Cfg.VPL-1:0]                  art_lo_i,
    input  logic [        Cfg.VPL-1:0]                  art_hi_i,
    input  logic [                5:0]                  carry_i,
    output logic                                        clear_valid_o,
    output logic [      Cfg.WIN_W-1:0]                  clear_win_o,
    // registers
    input  logic [     NumEngines-1:0]                  eng_en_i,
    output logic                                        not_decoded_o,
    output logic [       SummaryW-1:0]                  status_o
);

  `SBQ_TYPEDEF_ALL(Cfg)

  // ===========================================================================
  // Cycle counter
  // ===========================================================================

  logic [CycleW-1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= CycleW'(CycleStart);
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign cycle_o = cycle_q;

  // ===========================================================================
  // Flattened structs
  // ===========================================================================

  round_evt_t       evt;
  rb_rd_req_t [1:0] rd_req;
  rb_range_t        rel;
  epoch_t           epoch;
  dispatch_t        dispatch;
  win_info_t        launch;

  always_comb begin
    evt                    = '0;
    evt.kind               = evt_kind_e'(evt_kind_i);
    evt.first              = evt_first_i;
    evt.round              = evt_round_i;
    evt.slot               = evt_slot_i;
    evt.cycle              = cycle_q;
    evt.stamp              = evt_stamp_i;
    evt.count_x            = evt_count_x_i;
    evt.count_z            = evt_count_z_i;
    evt.xcfg.d             = xcfg_d_i;
    evt.xcfg.c             = xcfg_c_i;
    evt.xcfg.u             = xcfg_u_i;
    evt.xcfg.w_space       = WeightW'(2);
    evt.xcfg.w_time        = WeightW'(3);
    evt.xcfg.latency       = xcfg_latency_i;
    evt.xcfg.budget        = xcfg_budget_i;
    evt.xcfg.init_basis    = basis_e'(xcfg_init_basis_i);
    evt.xcfg.readout_basis = basis_e'(xcfg_readout_basis_i);
    evt.xcfg.graph         = graph_e'(xcfg_graph_i);
    evt.xcfg.weight_bank   = xcfg_bank_i;
  end

  for (genvar b = 0; b < 2; b++) begin : gen_rd
    assign rd_first_o[b] = rd_req[b].first;
    assign rd_count_o[b] = rd_req[b].count;
  end

  assign rel_basis_o = rel.basis;
  assign rel_first_o = rel.first;
  assign rel_count_o = rel.count;

  assign epoch_rel_o = epoch.rel;
  assign epoch_release_o = epoch.release_cycle;
  assign epoch_stamp_o = epoch.stamp;
  assign epoch_round_o = epoch.round;
  assign epoch_final_o = epoch.final_epoch;
  assign epoch_aborted_o = epoch.aborted;
  assign epoch_d_o = epoch.d;
  assign epoch_index_o = epoch.epoch;
  assign epoch_sections_o = epoch.sections;

  assign dsp_win_o = dispatch.win;
  assign dsp_basis_o = dispatch.basis;
  assign dsp_kind_o = dispatch.kind;
  assign dsp_layers_o = dispatch.layers;
  assign dsp_lower_open_o = dispatch.lower_open;
  assign dsp_upper_open_o = dispatch.upper_open;
  assign dsp_space_lo_o = dispatch.space_lo;
  assign dsp_space_hi_o = dispatch.space_hi;
  assign dsp_time_lo_o = dispatch.time_lo;
  assign dsp_time_hi_o = dispatch.time_hi;
  assign dsp_cross_lo_en_o = dispatch.cross_lo_en;
  assign dsp_cross_lo_layer_o = dispatch.cross_lo_layer;
  assign dsp_cross_hi_en_o = dispatch.cross_hi_en;
  assign dsp_cross_hi_layer_o = dispatch.cross_hi_layer;
  assign dsp_art_lo_o = dispatch.art_lo;
  assign dsp_art_hi_o = dispatch.art_hi;
  assign dsp_limit_o = dispatch.limit;

  assign dsp_d_o = dispatch.d;
  assign dsp_w_space_o = dispatch.w_space;
  assign dsp_w_time_o = dispatch.w_time;
  assign dsp_graph_o = dispatch.graph;
  assign ln_d_o = launch.d;
  assign ln_win_o = launch.win;
  assign ln_basis_o = launch.basis;
  assign ln_kind_o = launch.kind;
  assign ln_rel_o = launch.rel;
  assign ln_section_o = launch.section;
  assign ln_first_round_o = launch.first_round;
  assign ln_last_round_o = launch.last_round;
  assign ln_limit_o = launch.limit;
  assign ln_deadline_o = launch.deadline;
  assign ln_carry_o = launch.carry;
  assign ln_lo_target_en_o = launch.lo_target_en;
  assign ln_lo_target_o = launch.lo_target;
  assign ln_hi_target_en_o = launch.hi_target_en;
  assign ln_hi_target_o = launch.hi_target;
  assign ln_copies_o = launch.copies;
  assign ln_primary_o = launch.primary;

  // ===========================================================================
  // Status summary
  // ===========================================================================

  assign status_o = {
    abort_o,
    dispatch_valid_o,
    art_win_o,
    rd_req_valid_o,
    not_decoded_o,
    rel_valid_o,
    clear_valid_o,
    drop_valid_o,
    launch_valid_o,
    epoch_valid_o,
    win_free_o
  };

  // ===========================================================================
  // Assertion control
  // ===========================================================================

  // Inputs hold random values before the first reset, so assertions start
  // with the first reset release.
  initial $assertoff;

  always @(posedge rst_ni) $asserton;

  // ===========================================================================
  // Unit
  // ===========================================================================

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
      .evt_i           (evt),
      .win_free_o      (win_free_o),
      .cycle_i         (cycle_q),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req),
      .slab_busy_i     (slab_busy_i),
      .rel_valid_o     (rel_valid_o),
      .rel_o           (rel),
      .epoch_valid_o   (epoch_valid_o),
      .epoch_o         (epoch),
      .rel_free_i      (rel_free_i),
      .rel_free_id_i   (rel_free_id_i),
      .dispatch_valid_o(dispatch_valid_o),
      .dispatch_o      (dispatch),
      .dispatch_bank_o (dsp_bank_o),
      .abort_o         (abort_o),
      .idle_i          (idle_i),
      .ready_i         (ready_i),
      .result_valid_i  (result_valid_i),
      .launch_valid_o  (launch_valid_o),
      .launch_o        (launch),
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
      .carry_i         (win_flags_t'(carry_i)),
      .clear_valid_o   (clear_valid_o),
      .clear_win_o     (clear_win_o),
      .eng_en_i        (eng_en_i),
      .not_decoded_o   (not_decoded_o)
  );

endmodule
