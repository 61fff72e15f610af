// =============================================================================
// sbq_epoch_formal.sv : epoch reservation and release spacing proof harness
// =============================================================================

`include "sbq_typedef.svh"

module sbq_epoch_formal (
    input logic clk_i,
    input logic rst_ni,

    // free syndrome stream and configuration
    input logic                                s_tvalid_i,
    input logic           [sbq_pkg::DataW-1:0] s_tdata_i,
    input logic                                s_tlast_i,
    input logic                                s_tuser_i,
    input sbq_pkg::xcfg_t                      xcfg_i,
    input logic                                apb_fence_i,
    input logic                                engines_ready_i,
    input logic                                rb_free_i,
    input logic           [               4:0] rb_slot_i,
    input logic                                win_free_i,

    // free engines, checker and handoff as the scheduler sees them
    input logic                [ 1:0] rd_req_ready_i,
    input logic                [ 1:0] slab_busy_i,
    input logic                [ 1:0] bank_loaded_i,
    input logic                [ 1:0] idle_i,
    input logic                [ 1:0] ready_i,
    input logic                [ 1:0] result_valid_i,
    input logic                       final_valid_i,
    input logic                [ 3:0] final_win_i,
    input logic                [ 1:0] retired_i,
    input logic                [15:0] lo_ok_i,
    input logic                [15:0] hi_ok_i,
    input logic                [ 7:0] art_lo_i,
    input logic                [ 7:0] art_hi_i,
    input sbq_pkg::win_flags_t        carry_i,
    input logic                [ 1:0] eng_en_i,

    // free release timer completion and sink
    input logic       done_valid_i,
    input logic [2:0] done_rel_i,
    input logic [1:0] done_flip_i,
    input logic       m_axis_tready_i
);

  import sbq_pkg::*;

  localparam sbq_cfg_t Cfg = sbq_cfg(3, 2);
  localparam int unsigned NumEngines = Cfg.NUM_ENGINES;
  localparam int unsigned Entries = Cfg.WIN_ENTRIES;
  localparam int unsigned RelEntries = Cfg.REL_ENTRIES;
  localparam int unsigned WinW = Cfg.WIN_W;
  localparam logic [CycleW-1:0] ReleaseGap = CycleW'(Cfg.REL_GAP);
  localparam logic [CycleW-1:0] Half = CycleW'(1) << (CycleW - 1);

  `SBQ_TYPEDEF_ALL(Cfg)

  // ===========================================================================
  // Ingest
  // ===========================================================================

  logic        [   CycleW-1:0] cycle;
  logic                        s_tready;
  logic                        rel_free;
  logic        [Cfg.REL_W-1:0] rel_free_id;
  logic                        rel_freed;
  logic                        spacing_query;
  logic        [   CycleW-1:0] spacing_time;
  logic                        spacing_ok;
  logic                        rb_wr_valid;
  rb_wr_t                      rb_wr;
  logic                        evt_valid;
  round_evt_t                  evt;
  ingest_evt_t                 ingest_stat;
  logic                        ingest_active;
  logic                        ingest_holding;

  sbq_ingest #(
      .Cfg        (Cfg),
      .rb_wr_t    (rb_wr_t),
      .round_evt_t(round_evt_t)
  ) u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_tvalid_i),
      .s_axis_tready_o(s_tready),
      .s_axis_tdata_i (s_tdata_i),
      .s_axis_tlast_i (s_tlast_i),
      .s_axis_tuser_i (s_tuser_i),
      .cycle_i        (cycle),
      .xcfg_i         (xcfg_i),
      .apb_fence_i    (apb_fence_i),
      .engines_ready_i(engines_ready_i),
      .bank_loaded_i  (bank_loaded_i),
      .latch_valid_o  (),
      .latch_bank_o   (),
      .unlatch_valid_o(),
      .unlatch_bank_o (),
      .rb_free_i      (rb_free_i),
      .rb_slot_i      (Cfg.SLOT_W'(rb_slot_i)),
      .win_free_i     (win_free_i),
      .rel_freed_i    (rel_freed),
      .spacing_query_o(spacing_query),
      .spacing_time_o (spacing_time),
      .spacing_ok_i   (spacing_ok),
      .rb_wr_valid_o  (rb_wr_valid),
      .rb_wr_o        (rb_wr),
      .evt_valid_o    (evt_valid),
      .evt_o          (evt),
      .stat_o         (ingest_stat),
      .active_o       (ingest_active),
      .holding_o      (ingest_holding)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  // Window-table room toward ingest is left free, which allows more event
  // sequences than the table does. The epoch path does not read the table.
  logic                        win_free;
  logic       [           1:0] rd_req_valid;
  rb_rd_req_t [           1:0] rd_req;
  logic                        rb_rel_valid;
  rb_range_t                   rb_rel;
  logic                        epoch_valid;
  epoch_t                      epoch;
  logic       [NumEngines-1:0] dispatch_valid;
  dispatch_t                   dispatch;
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
      .evt_valid_i     (evt_valid),
      .evt_i           (evt),
      .win_free_o      (win_free),
      .cycle_i         (cycle),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req),
      .slab_busy_i     (slab_busy_i),
      .rel_valid_o     (rb_rel_valid),
      .rel_o           (rb_rel),
      .epoch_valid_o   (epoch_valid),
      .epoch_o         (epoch),
      .rel_free_i      (rel_free),
      .rel_free_id_i   (rel_free_id),
      .dispatch_valid_o(dispatch_valid),
      .dispatch_o      (dispatch),
      .dispatch_bank_o (),
      .abort_o         (abort),
      .idle_i          (idle_i),
      .ready_i         (ready_i),
      .result_valid_i  (result_valid_i),
      .launch_valid_o  (launch_valid),
      .launch_o        (launch),
      .drop_valid_o    (drop_valid),
      .drop_engine_o   (drop_engine),
      .drop_win_o      (drop_win),
      .final_valid_i   (final_valid_i),
      .final_win_i     (final_win_i),
      .retired_i       (retired_i),
      .partners_i      ('0),
      .lo_ok_i         (lo_ok_i),
      .hi_ok_i         (hi_ok_i),
      .art_win_o       (art_win),
      .art_lo_i        (art_lo_i),
      .art_hi_i        (art_hi_i),
      .carry_i         (carry_i),
      .clear_valid_o   (clear_valid),
      .clear_win_o     (clear_win),
      .eng_en_i        (eng_en_i),
      .not_decoded_o   (not_decoded)
  );

  // ===========================================================================
  // Release timer
  // ===========================================================================

  logic             cmt_tvalid;
  logic [DataW-1:0] cmt_tdata;
  logic             cmt_tlast;
  logic             cmt_tuser;
  logic             strobe;
  logic [      1:0] flip;
  logic             rel_late;
  logic             rel_incomplete;
  logic             rel_overlap;

  sbq_release #(
      .Cfg    (Cfg),
      .epoch_t(epoch_t)
  ) u_release (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cycle_o            (cycle),
      .query_valid_i      (spacing_query),
      .query_time_i       (spacing_time),
      .query_ok_o         (spacing_ok),
      .free_o             (rel_free),
      .free_id_o          (rel_free_id),
      .freed_o            (rel_freed),
      .reserve_valid_i    (epoch_valid),
      .reserve_i          (epoch),
      .body_valid_i       (1'b0),
      .body_rel_i         ('0),
      .body_beat_i        ('0),
      .body_data_i        ('0),
      .done_valid_i       (done_valid_i),
      .done_rel_i         (done_rel_i),
      .done_flip_i        (done_flip_i),
      .m_axis_tvalid_o    (cmt_tvalid),
      .m_axis_tready_i    (m_axis_tready_i),
      .m_axis_tdata_o     (cmt_tdata),
      .m_axis_tlast_o     (cmt_tlast),
      .m_axis_tuser_o     (cmt_tuser),
      .flip_strobe_o      (strobe),
      .flip_o             (flip),
      .late_o             (rel_late),
      .incomplete_o       (rel_incomplete),
      .overlap_o          (rel_overlap),
      .bank_release_o     (),
      .bank_release_bank_o()
  );

  // ===========================================================================
  // Closing beats still to be reserved
  // ===========================================================================

  // Every beat that ingest accepts and that fixes a T_close is queued with
  // T_close + L, where L is the one that ingest latched for its experiment.
  localparam int unsigned CloseDepth = 2;
  localparam int unsigned AgeMax = 31;

  logic                              close_fire;
  logic [CloseDepth-1:0][CycleW-1:0] close_due_q;
  logic [CloseDepth-1:0]             close_end_q;
  logic [           1:0]             close_count_q;
  logic [           4:0]             close_age_q;
  logic [    CycleW-1:0]             close_cycle_q;

  assign close_fire = u_ingest.fire && u_ingest.fixes_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_due_q   <= '0;
      close_end_q   <= '0;
      close_count_q <= '0;
      close_age_q   <= '0;
      close_cycle_q <= '0;
    end else begin
      if (close_fire) close_cycle_q <= cycle;
      if (epoch_valid) begin
        close_due_q[0] <= close_due_q[1];
        close_end_q[0] <= close_end_q[1];
      end
      if (close_fire) begin
        close_due_q[close_count_q-2'(epoch_valid)] <= cycle + CycleW'(u_ingest.xcfg_q.latency);
        close_end_q[close_count_q-2'(epoch_valid)] <= !u_ingest.in_payload ||
            u_ingest.length_error || u_ingest.pkt_closing_q;
      end
      close_count_q <= close_count_q + 2'(close_fire) - 2'(epoch_valid);
      if (epoch_valid || close_count_q == '0) close_age_q <= '0;
      else if (close_age_q != '1) close_age_q <= close_age_q + 5'd1;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // a beat offered and not taken stays as it is
  logic             held_q;
  logic [DataW+1:0] beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      beat_q <= '0;
    end else begin
      held_q <= s_tvalid_i && !s_tready;
      beat_q <= {s_tuser_i, s_tlast_i, s_tdata_i};
    end
  end

  always @* begin
    if (first_q) assume (!rst_ni);
    if (!first_q) assume (rst_ni);
    if (held_q) assume (s_tvalid_i && {s_tuser_i, s_tlast_i, s_tdata_i} == beat_q);
  end

`ifdef SBQ_EPOCH_TIME
  // One legal L and BUDGET for the whole run, chosen by the solver. Other
  // values are rejected at round 0, so they start no experiment.
  logic [LatencyW-1:0] latency_q;
  logic [ BudgetW-1:0] budget_q;

  always_ff @(posedge clk_i) begin
    latency_q <= xcfg_i.latency;
    budget_q  <= xcfg_i.budget;
  end

  always @* begin
    if (!first_q) assume (xcfg_i.latency == latency_q && xcfg_i.budget == budget_q);
    assume (xcfg_i.budget >= BudgetW'(BudgetMin));
    assume ((LatencyW + 1)'(xcfg_i.latency) >= ((LatencyW + 1)'(xcfg_i.budget) << 1) +
            (LatencyW + 1)'(Tail));
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // reservation against every entry still to fire
  logic [RelEntries-1:0] pending_apart;
  logic [    CycleW-1:0] reserve_lead;

  always_comb begin
    for (int e = 0; e < RelEntries; e++) begin
      logic [CycleW-1:0] ahead;
      ahead = epoch.release_cycle - u_release.due_q[e];
      pending_apart[e] = !(u_release.used_q[e] && !u_release.fired_q[e]) ||
          (ahead >= ReleaseGap && ahead <= ~ReleaseGap + CycleW'(1));
    end
  end

  assign reserve_lead = epoch.release_cycle - cycle;

`ifdef SBQ_EPOCH_TIME
  // ===========================================================================
  // Events on their way from ingest to the scheduler
  // ===========================================================================

  // Cycles the unpack unit has been busy, counted as in unpack_latency.sby,
  // which proves a bound of 18. The proof here takes 20.
  localparam int unsigned UnpackMax = 20;

  logic [4:0] unpack_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) unpack_age_q <= '0;
    else if (!u_ingest.unpack_busy) unpack_age_q <= '0;
    else if (unpack_age_q != '1) unpack_age_q <= unpack_age_q + 5'd1;
  end

  function automatic logic [5:0] config_last(xcfg_t cfg);
    return 6'(cfg.c) + 6'(cfg.u) - 6'd1;
  endfunction

  // An event is in the unpack unit (round and closing packets), in the
  // ingest event register, or in the scheduler's event register. Only the
  // round-0 unpack can overlap the abort before it.
  logic       flight_unpack;
  logic       flight_ingest;
  logic       flight_sched;
  logic       flight_idle;
  logic       flight_round;
  logic       flight_end;
  logic       flight_first;
  logic       close_flight;
  logic [5:0] sched_phase_next;
  logic [5:0] sched_last;
  logic [5:0] ingest_phase_after;
  logic [5:0] first_last;
  logic       pkt_closes;

  assign flight_unpack = u_ingest.unpack_busy && !u_ingest.pkt_first_q;
  assign flight_ingest = u_ingest.evt_valid_q;
  assign flight_sched = u_scheduler.u_windows.evt_valid_q;
  assign flight_idle = !u_ingest.unpack_busy && !flight_ingest && !flight_sched;
  assign sched_last = 6'(u_scheduler.u_windows.phase_last_q);
  assign sched_phase_next = (u_scheduler.u_windows.phase_q == u_scheduler.u_windows.phase_last_q) ?
      '0 : 6'(u_scheduler.u_windows.phase_q) + 6'd1;
  assign pkt_closes = u_ingest.pkt_phase_q == u_ingest.period_last_q;
  assign ingest_phase_after = pkt_closes ? '0 : u_ingest.pkt_phase_q + 6'd1;

  // a round event of a running experiment in flight, a closing or abort
  // event, and a round-0 event
  assign flight_round = (flight_unpack && !u_ingest.pkt_closing_q) ||
      (flight_ingest && u_ingest.evt_q.kind == EvtRound && !u_ingest.evt_q.first) ||
      (flight_sched && u_scheduler.u_windows.evt_q.kind == EvtRound &&
       !u_scheduler.u_windows.evt_q.first);
  assign flight_end = (flight_unpack && u_ingest.pkt_closing_q) ||
      (flight_ingest && u_ingest.evt_q.kind != EvtRound) ||
      (flight_sched && u_scheduler.u_windows.evt_q.kind != EvtRound);
  assign flight_first = (u_ingest.unpack_busy && u_ingest.pkt_first_q) ||
      (flight_ingest && u_ingest.evt_q.kind == EvtRound && u_ingest.evt_q.first) ||
      (flight_sched && u_scheduler.u_windows.evt_q.kind == EvtRound &&
       u_scheduler.u_windows.evt_q.first);
  assign first_last = (flight_ingest && u_ingest.evt_q.first) ? config_last(
      u_ingest.evt_q.xcfg
  ) : (flight_sched && u_scheduler.u_windows.evt_q.first) ? config_last(
      u_scheduler.u_windows.evt_q.xcfg
  ) : config_last(
      u_ingest.xcfg_q
  );
  assign close_flight = flight_end || (flight_round && pkt_closes);

  // Induction invariants of the spacing rule. Release entries in use, the
  // releases ingest keeps until they start, and the closing beat not yet
  // reserved lie REL_GAP apart, except an own release and its reserved entry.
  localparam int unsigned OwnEntries = RelEntries;

  // Both distances are written as the units under proof compute them, one
  // difference each, so the solver meets the same terms on both sides. A
  // second difference of the operands swapped costs it an adder identity per
  // pair and left the induction undecided.
  function automatic logic apart(logic [CycleW-1:0] first, logic [CycleW-1:0] second);
    logic [CycleW-1:0] diff;
    diff = first - second;
    return diff >= ReleaseGap && diff <= ~ReleaseGap + CycleW'(1);
  endfunction

  // the same rule as ingest applies it to its own releases
  function automatic logic near(logic [CycleW-1:0] first, logic [CycleW-1:0] second);
    return (first - second + ReleaseGap - CycleW'(1)) < CycleW'(2 * Cfg.REL_GAP - 1);
  endfunction

  logic [RelEntries-1:0] used_apart;
  logic [OwnEntries-1:0] own_apart;
  logic [OwnEntries-1:0] own_pair_apart;
  logic [OwnEntries-1:0] own_used_apart;
  logic [OwnEntries-1:0] own_ahead;
  logic [OwnEntries-1:0] close_own;
  logic [RelEntries-1:0] close_apart;
  logic [           2:0] close_where;
  logic [    CycleW-1:0] close_due;

  assign close_due = close_cycle_q + CycleW'(latency_q);

  always_comb begin
    for (int e = 0; e < RelEntries; e++) begin
      used_apart[e] = 1'b1;
      for (int f = e + 1; f < RelEntries; f++) begin
        if (u_release.used_q[e] && u_release.used_q[f] && !apart(
                u_release.due_q[e], u_release.due_q[f]
            )) begin
          used_apart[e] = 1'b0;
        end
      end
      close_apart[e] = !u_release.used_q[e] || apart(close_due, u_release.due_q[e]);
    end
    for (int o = 0; o < OwnEntries; o++) begin
      own_pair_apart[o] = 1'b1;
      own_used_apart[o] = 1'b1;
      for (int p = o + 1; p < OwnEntries; p++) begin
        if (u_ingest.own_valid_q[o] && u_ingest.own_valid_q[p] && !apart(
                u_ingest.own_start_q[o], u_ingest.own_start_q[p]
            )) begin
          own_pair_apart[o] = 1'b0;
        end
      end
      for (int e = 0; e < RelEntries; e++) begin
        if (u_ingest.own_valid_q[o] && u_release.used_q[e] &&
            u_ingest.own_start_q[o] != u_release.due_q[e] &&
            !apart(
                u_ingest.own_start_q[o], u_release.due_q[e]
            )) begin
          own_used_apart[o] = 1'b0;
        end
      end
      own_apart[o] = own_pair_apart[o] && own_used_apart[o];
      own_ahead[o] = !u_ingest.own_valid_q[o] ||
          u_ingest.own_start_q[o] - cycle <= CycleW'(latency_q) + CycleW'(4);
      close_own[o] = u_ingest.own_valid_q[o] && u_ingest.own_start_q[o] == close_due;
    end
  end

  // Credits of ingest, closing beats not yet reserved and the entry given
  // back in the cycle before add up to the entries not in use. The free flag
  // follows the entries not in use, except in the first cycle after reset.
  int unsigned rel_unused;
  logic        rel_empty;

  assign rel_unused = $countones(~u_release.used_q);
  assign rel_empty  = u_release.used_q == '0 && close_count_q == '0;

  // the closing beat not yet reserved, on its way to the scheduler
  always_comb begin
    close_where[0] = !u_scheduler.u_windows.evt_valid_q ||
        u_scheduler.u_windows.evt_q.cycle == close_cycle_q;
    close_where[1] = !u_ingest.evt_valid_q || u_ingest.evt_q.cycle == close_cycle_q;
    close_where[2] = !u_ingest.unpack_busy || u_ingest.pkt_first_q ||
        u_ingest.close_cycle_q == close_cycle_q;
  end

  // ===========================================================================
  // Spacing facts, proved one group per task
  // ===========================================================================

  // The spacing invariants together were too much for one solver call, while
  // each group closes in about a minute. A group task asserts its facts in
  // the current cycle and assumes every fact of every group in all earlier
  // cycles, so the groups together are an induction on time and none of them
  // assumes what it proves. The facts hold an own release apart from the
  // other own releases only. Its distance to table entries other than its
  // own reservation is not needed by the other facts, and as a group of its
  // own it stayed undecided after 10 minutes. inv_own_apart still states it
  // for prove_spacing.
  localparam int unsigned Facts = 13;

  logic [Facts-1:0] spacing_fact;
  logic             facts_held_q;

  always_comb begin
    spacing_fact[0]  = !epoch_valid || epoch.release_cycle == close_due_q[0];
    spacing_fact[1]  = !epoch_valid || (rel_free && epoch.rel == rel_free_id);
    spacing_fact[2]  = !epoch_valid || !u_release.used_q[epoch.rel];
    spacing_fact[3]  = !epoch_valid || (reserve_lead >= CycleW'(2) && reserve_lead < Half);
    spacing_fact[4]  = !epoch_valid || epoch.sections == 3'd2 || epoch.sections == 3'd4;
    spacing_fact[5]  = !epoch_valid || epoch.d == DistW'(3);
    spacing_fact[6]  = !epoch_valid || &pending_apart;
    spacing_fact[7]  = &used_apart;
    spacing_fact[8]  = &own_pair_apart;
    spacing_fact[9]  = &own_ahead;
    spacing_fact[10] = close_count_q == '0 || |close_own;
    spacing_fact[11] = close_count_q == '0 || &close_apart;
    spacing_fact[12] = close_count_q == '0 || u_release.used_q != '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) facts_held_q <= 1'b1;
    else facts_held_q <= facts_held_q && (first_q || &spacing_fact);
  end

  always @* begin
    facts_past : assume (facts_held_q);
    if (rst_ni && !first_q) begin
      fact_at_latency : assert (spacing_fact[0]);
      fact_reserve_free : assert (spacing_fact[1]);
      fact_reserve_unused : assert (spacing_fact[2]);
      fact_reserve_ahead : assert (spacing_fact[3]);
      fact_reserve_sections : assert (spacing_fact[4]);
      fact_reserve_distance : assert (spacing_fact[5]);
      fact_reserve_apart : assert (spacing_fact[6]);
      fact_used_apart : assert (spacing_fact[7]);
      fact_own_pairs : assert (spacing_fact[8]);
      fact_own_ahead : assert (spacing_fact[9]);
      fact_close_own : assert (spacing_fact[10]);
      fact_close_apart : assert (spacing_fact[11]);
      fact_close_room : assert (spacing_fact[12]);
    end
  end

  // ===========================================================================
  // Spacing query pipeline
  // ===========================================================================

  // Latency that ingest held one, two and three cycles ago. It is zero from
  // reset to the first round-0 header and L of the run from then on.
  logic [2:0][LatencyW-1:0] ingest_latency_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ingest_latency_q <= '0;
    else ingest_latency_q <= {ingest_latency_q[1:0], u_ingest.xcfg_q.latency};
  end

  logic close_fire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) close_fire_q <= 1'b0;
    else close_fire_q <= close_fire;
  end

  // Distance lemmas. Every invariant states a distance in one operand order,
  // and a new release meets the old ones in either order. The swap and the
  // link to ingest's rule hold for every pair of values, which lemma_swap
  // proves on free operands, so they are assumed on the stored times.
  logic [CycleW-1:0] lemma_first;
  logic [CycleW-1:0] lemma_second;

  assign lemma_first  = s_tdata_i[CycleW-1:0];
  assign lemma_second = s_tdata_i[2*CycleW-1:CycleW];

  function automatic logic swap_ok(logic [CycleW-1:0] first, logic [CycleW-1:0] second);
    return apart(first, second) == apart(second, first) &&
        near(first, second) == !apart(first, second);
  endfunction

`ifdef SBQ_EPOCH_LEMMA
  always @* begin
    if (!first_q) begin
      for (int e = 0; e < RelEntries; e++) begin
        assume (swap_ok(close_due, u_release.due_q[e]));
        assume (swap_ok(u_ingest.target_now_q, u_release.due_q[e]));
        for (int f = e + 1; f < RelEntries; f++) begin
          assume (swap_ok(u_release.due_q[e], u_release.due_q[f]));
        end
      end
      for (int o = 0; o < OwnEntries; o++) begin
        assume (swap_ok(close_due, u_ingest.own_start_q[o]));
        assume (swap_ok(u_ingest.own_start_q[o], u_ingest.target_now_q));
        for (int e = 0; e < RelEntries; e++) begin
          assume (swap_ok(u_ingest.own_start_q[o], u_release.due_q[e]));
        end
        for (int p = o + 1; p < OwnEntries; p++) begin
          assume (swap_ok(u_ingest.own_start_q[o], u_ingest.own_start_q[p]));
        end
      end
    end
  end
`endif

  // A query answer covers the release table and the own releases of the
  // cycle before, so the closing beat of that cycle is the only own release
  // it may clash with.
  logic [RelEntries-1:0] answer_table;
  logic [OwnEntries-1:0] answer_own;
  logic [    CycleW-1:0] target_due;

  assign target_due = cycle + CycleW'(latency_q);

  always_comb begin
    for (int e = 0; e < RelEntries; e++) begin
      answer_table[e] = !u_release.used_q[e] || apart(u_ingest.target_now_q, u_release.due_q[e]);
    end
    for (int o = 0; o < OwnEntries; o++) begin
      answer_own[o] = !u_ingest.own_valid_q[o] ||
          !near(u_ingest.own_start_q[o], u_ingest.target_now_q) ||
          (u_ingest.own_start_q[o] == u_ingest.target_now_q - CycleW'(1) && close_fire_q);
    end
  end

  // the unpack unit, once started, stays busy or hands over its event
  logic unpack_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) unpack_started_q <= 1'b0;
    else unpack_started_q <= u_ingest.launch;
  end
`endif

  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
`ifndef SBQ_EPOCH_TIME
      // every closing beat is reserved once, as the epoch kind it closes, and
      // within a bound of cycles
      if (epoch_valid) begin
        epoch_once : assert (close_count_q != '0);
        epoch_final : assert (epoch.final_epoch == close_end_q[0]);
      end
      close_single : assert (close_count_q <= 2'd1);
      close_reserved : assert (close_age_q <= 5'(AgeMax - 1));
`endif
      // each reservation is L after its closing beat
      if (epoch_valid) begin
        epoch_at_latency : assert (epoch.release_cycle == close_due_q[0]);
      end

      // every reservation keeps the rules the release timer proof assumes
      if (epoch_valid) begin
        reserve_free : assert (rel_free && epoch.rel == rel_free_id);
        reserve_unused : assert (!u_release.used_q[epoch.rel]);
        reserve_ahead : assert (reserve_lead >= CycleW'(2) && reserve_lead < Half);
        reserve_sections : assert (epoch.sections == 3'd2 || epoch.sections == 3'd4);
        reserve_distance : assert (epoch.d == DistW'(3));
        reserve_apart : assert (&pending_apart);
      end

`ifdef SBQ_EPOCH_TIME
      // unpack_latency.sby proves this bound on the unpack unit
      assume (unpack_age_q <= 5'(UnpackMax));

      unpack_idle_start :
      assert (!(u_ingest.unpack_busy && (u_ingest.pay_fire || u_ingest.launch)));

      // every closing beat is reserved once
      if (epoch_valid) begin
        epoch_once : assert (close_count_q != '0);
        epoch_final : assert (epoch.final_epoch == close_end_q[0]);
      end
      inv_close_count : assert (close_count_q == 2'(close_flight));
      inv_close_end : assert (close_count_q == '0 || close_end_q[0] == flight_end);
      inv_phase_idle :
      assert (!flight_idle || (u_scheduler.u_windows.exp_active_q ==
                                                u_ingest.active_q && (!u_ingest.active_q ||
                                                (sched_phase_next == u_ingest.next_phase_q &&
                                                 sched_last == u_ingest.period_last_q))));
      inv_flight_header :
      assert (!(u_ingest.unpack_busy ||
                                    (flight_ingest && u_ingest.evt_q.kind != EvtAbort) ||
                                    (flight_sched && u_scheduler.u_windows.evt_q.kind != EvtAbort)) ||
                                  u_ingest.in_header);
      inv_phase_round :
      assert (!flight_round ||
                                (u_scheduler.u_windows.exp_active_q && u_ingest.active_q &&
                                 sched_phase_next == u_ingest.pkt_phase_q &&
                                 sched_last == u_ingest.period_last_q &&
                                 u_ingest.next_phase_q == ingest_phase_after));
      inv_phase_end :
      assert (!flight_end || (u_scheduler.u_windows.exp_active_q &&
                                              (flight_first || !u_ingest.active_q)));
      inv_phase_first :
      assert (!flight_first || ((!u_scheduler.u_windows.exp_active_q ||
                                                   flight_end) && u_ingest.active_q &&
                                                  first_last == u_ingest.period_last_q &&
                                                  u_ingest.next_phase_q == 6'd1));
      inv_phase_range :
      assert (!u_ingest.active_q ||
                                (u_ingest.period_last_q != '0 &&
                                 u_ingest.next_phase_q <= u_ingest.period_last_q &&
                                 u_ingest.pkt_phase_q <= u_ingest.period_last_q));
      inv_sched_range :
      assert (!u_scheduler.u_windows.exp_active_q ||
                                (sched_last != '0 && u_scheduler.u_windows.phase_q <= sched_last));
      inv_first_config :
      assert (!(u_ingest.pkt_first_q &&
                                   (u_ingest.in_payload || u_ingest.unpack_busy)) ||
                                 (u_ingest.period_last_q == config_last(
          u_ingest.xcfg_q
      ) && u_ingest.period_last_q != '0));
      inv_close_recent :
      assert (close_count_q == '0 || cycle - close_cycle_q <= CycleW'(UnpackMax + 3));
      inv_close_unpack :
      assert (!(close_count_q != '0 && flight_unpack) ||
                                 cycle - close_cycle_q == CycleW'(unpack_age_q) + CycleW'(1));

      // induction invariants
      inv_latency_sched :
      assert (!u_scheduler.u_windows.exp_active_q ||
                                  u_scheduler.u_windows.xcfg_q.latency == latency_q &&
                                  u_scheduler.u_windows.xcfg_q.d == DistW'(3));
      inv_latency_ingest :
      assert (!u_ingest.active_q || u_ingest.xcfg_q.latency == latency_q && u_ingest.xcfg_q.d == DistW'(3));
      inv_latency_first :
      assert (!(u_ingest.pkt_first_q &&
                                    (u_ingest.in_payload || u_ingest.unpack_busy)) ||
                                  (u_ingest.xcfg_q.latency == latency_q &&
                                   u_ingest.xcfg_q.d == DistW'(3)));
      inv_latency_event :
      assert (!(u_ingest.evt_valid_q && u_ingest.evt_q.first) ||
                                  (u_ingest.evt_q.xcfg.latency == latency_q &&
                                   u_ingest.evt_q.xcfg.d == DistW'(3)));
      inv_latency_sched_event :
      assert (!(u_scheduler.u_windows.evt_valid_q &&
                                          u_scheduler.u_windows.evt_q.first) ||
                                        (u_scheduler.u_windows.evt_q.xcfg.latency == latency_q &&
                                         u_scheduler.u_windows.evt_q.xcfg.d == DistW'(3)));
      inv_close_due :
      assert (close_count_q == '0 || close_due_q[0] == close_cycle_q + CycleW'(latency_q));
      inv_payload_active :
      assert (!u_ingest.in_payload || u_ingest.active_q == !u_ingest.pkt_first_q);
      inv_unpack_ends :
      assert (!u_ingest.unpack_busy || u_ingest.u_unpack.walking_q ||
                                u_ingest.u_unpack.close_pend_q ||
                                (u_ingest.u_unpack.out_valid_q && u_ingest.u_unpack.out_q.close));
      inv_state_legal : assert (u_ingest.state_q != 2'd3);
      inv_first_round : assert (!(u_ingest.pkt_first_q && u_ingest.pkt_closing_q));
      inv_payload_phase :
      assert (!u_ingest.in_payload ||
                                  u_ingest.pkt_phase_q == (u_ingest.pkt_first_q ? '0 :
                                                           u_ingest.next_phase_q));
      inv_bank_pending :
      assert (!u_ingest.bank_pending_q || (u_ingest.in_payload && u_ingest.pkt_first_q));
      inv_payload_idle :
      assert (!(u_ingest.in_payload && !u_ingest.pkt_first_q) ||
                                 (!u_ingest.unpack_busy && !u_ingest.evt_valid_q &&
                                  !u_scheduler.u_windows.evt_valid_q));
      inv_close_where : assert (close_count_q == '0 || &close_where);
      inv_used_apart : assert (&used_apart);
      inv_own_apart : assert (&own_apart);
      inv_own_ahead : assert (&own_ahead);
      inv_close_own : assert (close_count_q == '0 || |close_own);
      inv_close_apart : assert (close_count_q == '0 || &close_apart);
      inv_close_room : assert (close_count_q == '0 || u_release.used_q != '1);
      inv_credit_count :
      assert (32'(u_ingest.credit_q) + 32'(close_count_q) + 32'(rel_freed) == rel_unused);
      inv_free_flag : assert (rel_free == (rel_unused != 32'(rel_freed)) || rel_empty);
      inv_free_entry : assert (!rel_free || !u_release.used_q[rel_free_id]);

      // spacing query pipeline, own releases and the answers they give
      spc_latency_value :
      assert (u_ingest.xcfg_q.latency == '0 || u_ingest.xcfg_q.latency == latency_q);
      spc_latency_past : assert (ingest_latency_q[0] == '0 || ingest_latency_q[0] == latency_q);
      spc_latency_order :
      assert ((ingest_latency_q[2] == '0 || ingest_latency_q[1] == latency_q) &&
                                (ingest_latency_q[1] == '0 || ingest_latency_q[0] == latency_q) &&
                                (ingest_latency_q[0] == '0 || u_ingest.xcfg_q.latency == latency_q));
      spc_latency_active : assert (!u_ingest.active_q || ingest_latency_q[0] == latency_q);
      spc_latency_first :
      assert (!u_ingest.active_q || ingest_latency_q[1] == latency_q || unpack_started_q);
      spc_latency_settled :
      assert (!u_ingest.active_q || ingest_latency_q[2] == latency_q ||
                                  u_ingest.unpack_busy || u_ingest.evt_valid_q);
      spc_unpack_started : assert (!unpack_started_q || u_ingest.unpack_busy);
      spc_time :
      assert (!u_ingest.run_q || u_ingest.spacing_time_q ==
                        cycle + CycleW'(2) + CycleW'(ingest_latency_q[0]));
      spc_target :
      assert (!u_ingest.answer_valid_q[0] || u_ingest.target_q ==
                          cycle + CycleW'(1) + CycleW'(ingest_latency_q[1]));
      spc_target_now :
      assert (!u_ingest.answer_valid_q[1] || u_ingest.target_now_q ==
                              cycle + CycleW'(ingest_latency_q[2]));
      spc_run : assert (u_ingest.run_q || u_ingest.answer_valid_q == '0);
      spc_answer_order : assert (!u_ingest.answer_valid_q[1] || u_ingest.answer_valid_q[0]);
      spc_answer_run : assert (!u_ingest.answer_valid_q[0] || u_ingest.run_q);
      spc_query_time : assert (u_release.query_time_q == u_ingest.target_q[SpacingW-1:0]);
      spc_query_valid : assert (u_release.query_valid_q == u_ingest.answer_valid_q[0]);
      spc_answer_table : assert (!spacing_ok || &answer_table);
      spc_answer_own : assert (!u_ingest.own_ok_q || &answer_own);
      spc_held_header :
      assert (!u_ingest.hdr_held_q || (held_q && u_ingest.in_header &&
                                                        u_ingest.hdr_close_q == u_ingest.fixes_close));
      spc_close_checked :
      assert (!(u_ingest.fire && u_ingest.fixes_close) ||
                                 (u_ingest.answer_valid_q[1] && spacing_ok && u_ingest.own_ok_q &&
                                  !u_ingest.own_full));
      spc_close_single : assert (!(close_fire && close_fire_q));
      lemma_swap : assert (swap_ok(lemma_first, lemma_second));
      spc_close_target :
      assert (!(u_ingest.fire && u_ingest.fixes_close) || u_ingest.target_now_q == target_due);
`endif

      reach_epoch : cover (epoch_valid && epoch.epoch == EpochW'(1));
      reach_final : cover (epoch_valid && epoch.final_epoch && epoch.epoch != '0);
    end
  end

endmodule
