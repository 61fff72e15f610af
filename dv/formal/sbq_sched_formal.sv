// =============================================================================
// sbq_sched_formal.sv : B and F dispatch order proof harness for the scheduler
// =============================================================================

`include "sbq_typedef.svh"

module sbq_sched_formal (
    input logic clk_i,
    input logic rst_ni,

    // free round events
    input logic       evt_go_i,
    input logic [1:0] evt_end_i,
    input logic [1:0] evt_count_x_i,
    input logic [1:0] evt_count_z_i,
    input logic [1:0] cfg_c_i,
    input logic [1:0] cfg_u_i,
    input logic       cfg_init_basis_i,
    input logic       cfg_readout_basis_i,
    input logic       cfg_graph_i,
    input logic       cfg_bank_i,

    // free engines, checker and handoff
    input logic                [ 1:0] rd_req_ready_i,
    input logic                [ 1:0] slab_busy_i,
    input logic                       rel_free_i,
    input logic                [ 2:0] rel_free_id_i,
    input logic                [ 1:0] idle_i,
    input logic                [ 1:0] result_valid_i,
    input logic                       final_valid_i,
    input logic                [ 3:0] final_win_i,
    input logic                       requeue_valid_i,
    input logic                [ 3:0] requeue_win_i,
    input logic                [15:0] lo_set_i,
    input logic                [15:0] hi_set_i,
    input logic                [ 7:0] art_lo_i,
    input logic                [ 7:0] art_hi_i,
    input sbq_pkg::win_flags_t        carry_i
);

  import sbq_pkg::*;

  localparam sbq_cfg_t Cfg = sbq_cfg(3, 2);
  localparam int unsigned NumEngines = Cfg.NUM_ENGINES;
  localparam int unsigned Entries = Cfg.WIN_ENTRIES;
  localparam int unsigned WinW = Cfg.WIN_W;

  `SBQ_TYPEDEF_ALL(Cfg)

  // ===========================================================================
  // Cycle counter
  // ===========================================================================

  logic [CycleW-1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle_q <= '0;
    else cycle_q <= cycle_q + CycleW'(1);
  end

  // ===========================================================================
  // Round events of one experiment
  // ===========================================================================

  logic                        active_q;
  logic                        ended_q;
  logic                        a_closed_q;
  logic       [    RoundW-1:0] round_q;
  logic       [Cfg.SLOT_W-1:0] slot_q;
  logic       [Cfg.SLOT_W-1:0] good_slot_q;
  logic       [    RoundW-1:0] good_round_q;
  logic       [           2:0] phase_q;
  logic       [           2:0] phase_last_q;
  logic                        evt_round;
  logic                        evt_closing;
  logic                        evt_abort;
  logic       [Cfg.SLOT_W-1:0] slot_next;
  round_evt_t                  evt;

  assign evt_round   = evt_go_i && evt_end_i == 2'd0;
  assign evt_closing = evt_go_i && evt_end_i == 2'd1;
  assign evt_abort   = evt_go_i && evt_end_i == 2'd2;
  assign slot_next   = (slot_q == Cfg.SLOT_W'(Cfg.RING_SLOTS - 1)) ? '0 : slot_q + 1'b1;

  always_comb begin
    evt                    = '0;
    evt.kind               = evt_abort ? EvtAbort : evt_closing ? EvtClosing : EvtRound;
    evt.first              = !active_q;
    evt.round              = evt_abort ? good_round_q : active_q ? round_q : '0;
    evt.slot               = evt_abort ? good_slot_q : slot_q;
    evt.cycle              = cycle_q;
    evt.count_x            = (Cfg.PLAQ_W + 1)'(evt_count_x_i);
    evt.count_z            = (Cfg.PLAQ_W + 1)'(evt_count_z_i);
    evt.xcfg.d             = DistW'(3);
    evt.xcfg.c             = DistW'(cfg_c_i);
    evt.xcfg.u             = DistW'(cfg_u_i);
    evt.xcfg.w_space       = WeightW'(2);
    evt.xcfg.w_time        = WeightW'(2);
    evt.xcfg.latency       = LatencyW'(1440);
    evt.xcfg.budget        = BudgetW'(440);
    evt.xcfg.init_basis    = basis_e'(cfg_init_basis_i);
    evt.xcfg.readout_basis = basis_e'(cfg_readout_basis_i);
    evt.xcfg.graph         = graph_e'(cfg_graph_i);
    evt.xcfg.weight_bank   = cfg_bank_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      ended_q      <= 1'b0;
      a_closed_q   <= 1'b0;
      round_q      <= '0;
      slot_q       <= '0;
      good_slot_q  <= '0;
      good_round_q <= '0;
      phase_q      <= '0;
      phase_last_q <= '0;
    end else begin
      if (evt_round) begin
        active_q     <= 1'b1;
        round_q      <= (active_q ? round_q : '0) + 1'b1;
        slot_q       <= slot_next;
        good_slot_q  <= slot_q;
        good_round_q <= active_q ? round_q : '0;
        if (!active_q) begin
          phase_last_q <= 3'(cfg_c_i) + 3'(cfg_u_i) - 3'd1;
          phase_q      <= (3'(cfg_c_i) + 3'(cfg_u_i) == 3'd1) ? '0 : 3'd1;
          if (3'(cfg_c_i) + 3'(cfg_u_i) == 3'd1) a_closed_q <= 1'b1;
        end else begin
          phase_q <= (phase_q == phase_last_q) ? '0 : phase_q + 3'd1;
          if (phase_q == phase_last_q) a_closed_q <= 1'b1;
        end
      end
      if (evt_closing) slot_q <= slot_next;
      if (evt_closing || evt_abort) begin
        active_q <= 1'b0;
        ended_q  <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                        win_free;
  logic       [           1:0] rd_req_valid;
  rb_rd_req_t [           1:0] rd_req;
  logic                        rb_rel_valid;
  rb_range_t                   rb_rel;
  logic                        epoch_valid;
  epoch_t                      epoch;
  logic       [NumEngines-1:0] dispatch_valid;
  dispatch_t                   dispatch;
  logic                        dispatch_bank;
  logic       [NumEngines-1:0] abort;
  logic                        launch_valid;
  win_info_t                   launch;
  logic                        drop_valid;
  logic       [ Cfg.ENG_W-1:0] drop_engine;
  logic       [      WinW-1:0] drop_win;
  logic       [      WinW-1:0] art_win;
  logic                        clear_valid;
  logic       [      WinW-1:0] clear_win;
  logic                        not_decoded;
  logic       [   Entries-1:0] lo_ok_q;
  logic       [   Entries-1:0] hi_ok_q;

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
      .evt_valid_i     (evt_go_i),
      .evt_i           (evt),
      .win_free_o      (win_free),
      .cycle_i         (cycle_q),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req),
      .slab_busy_i     (slab_busy_i),
      .rel_valid_o     (rb_rel_valid),
      .rel_o           (rb_rel),
      .epoch_valid_o   (epoch_valid),
      .epoch_o         (epoch),
      .rel_free_i      (rel_free_i),
      .rel_free_id_i   (rel_free_id_i),
      .dispatch_valid_o(dispatch_valid),
      .dispatch_o      (dispatch),
      .dispatch_bank_o (dispatch_bank),
      .abort_o         (abort),
      .idle_i          (idle_i),
      .ready_i         ('1),
      .result_valid_i  (result_valid_i),
      .launch_valid_o  (launch_valid),
      .launch_o        (launch),
      .drop_valid_o    (drop_valid),
      .drop_engine_o   (drop_engine),
      .drop_win_o      (drop_win),
      .final_valid_i   (final_valid_i),
      .final_win_i     (final_win_i),
      .requeue_valid_i (requeue_valid_i),
      .requeue_win_i   (requeue_win_i),
      .retired_i       ('0),
      .partners_i      ('0),
      .lo_ok_i         (lo_ok_q),
      .hi_ok_i         (hi_ok_q),
      .art_win_o       (art_win),
      .art_lo_i        (art_lo_i),
      .art_hi_i        (art_hi_i),
      .carry_i         (carry_i),
      .clear_valid_o   (clear_valid),
      .clear_win_o     (clear_win),
      .eng_en_i        ('1),
      .not_decoded_o   (not_decoded)
  );

  // ===========================================================================
  // Handoff arrival flags
  // ===========================================================================

  // A flag rises whenever the solver hands a mask off and falls only at the
  // clear of its entry, as in the handoff unit.
  logic [Entries-1:0] waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_ok_q   <= '0;
      hi_ok_q   <= '0;
      waiting_q <= '0;
    end else begin
      for (int w = 0; w < Entries; w++) begin
        if (clear_valid && clear_win == WinW'(w)) begin
          lo_ok_q[w] <= 1'b0;
          hi_ok_q[w] <= 1'b0;
        end
        if (lo_set_i[w]) lo_ok_q[w] <= 1'b1;
        if (hi_set_i[w]) hi_ok_q[w] <= 1'b1;
        if (launch_valid && launch.win == WinW'(w)) waiting_q[w] <= 1'b1;
        if (final_valid_i && final_win_i == WinW'(w)) waiting_q[w] <= 1'b0;
        if (requeue_valid_i && requeue_win_i == WinW'(w)) waiting_q[w] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // The cover run starts from any state that the order invariants allow,
  // with table entries already in place, instead of building them up from
  // reset through rounds.
`ifdef SBQ_FORMAL_FREE_START
  always @* begin
    if (first_q) begin
      assume (rst_ni);
      assume (&u_scheduler.order_deps_held && &u_scheduler.order_pending_held);
      assume (u_scheduler.order_room_busy && u_scheduler.order_room_offered);
      assume (u_scheduler.order_launch_held && u_scheduler.order_issue_held);
      assume (u_scheduler.u_pick.order_pick_held && u_scheduler.u_qualify.order_choice_held);
      // no flag set and nothing in flight, so every launch below has waited
      // for its flags and passed qualify, pick and issue within the run
      assume (lo_ok_q == '0 && hi_ok_q == '0 && !launch_valid);
      assume (!u_scheduler.u_qualify.read_stage_q.valid && !u_scheduler.u_qualify.count_stage_q.valid);
      assume (!u_scheduler.u_qualify.sum_stage_q.valid && !u_scheduler.u_qualify.need_stage_q.valid);
      assume (!u_scheduler.u_qualify.done_stage_q.valid && !u_scheduler.u_pick.pick_busy_q);
      assume (u_scheduler.u_pick.u_edf.stage_valid_q == '0 && !u_scheduler.u_pick.done_q);
      assume (u_scheduler.u_issue.issue_state_q == 2'd0);
    end
  end
`else
  always @* begin
    if (first_q) assume (!rst_ni);
  end
`endif

  always @* begin
    if (!first_q) assume (rst_ni);
    if (evt_go_i) begin
      assume (win_free && rel_free_i && !ended_q && evt_end_i != 2'd3);
      if (!active_q) assume (evt_end_i == 2'd0 && cfg_c_i != '0 && cfg_u_i != '0);
    end
    // the checker answers launched windows only
    if (final_valid_i) assume (waiting_q[final_win_i]);
    if (requeue_valid_i) assume (waiting_q[requeue_win_i] && !final_valid_i);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The F order and the invariants that carry both orders through induction
  // sit in the scheduler's own assertion section (SBQ_FORMAL). The window
  // chosen for a not-decoded launch is still ready and not yet launched when
  // the launch can use it, which carries the launch order.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_choice_held : assert (u_scheduler.u_qualify.order_choice_held);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !first_q && launch_valid) begin
      if (launch.kind == WinB) begin
        b_after_both : assert (lo_ok_q[launch.win] && hi_ok_q[launch.win]);
      end
      reach_b_launch : cover (launch.kind == WinB && launch.copies != '0);
`ifdef SBQ_FORMAL_FREE_START
      reach_f_launch :
      cover (launch.kind == WinF && !u_scheduler.u_table.entry_q[launch.win].alone && launch.copies != '0);
`else
      reach_f_launch : cover (launch.kind == WinF && a_closed_q && launch.copies != '0);
`endif
    end
  end

endmodule
