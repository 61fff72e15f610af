// =============================================================================
// sbq_scheduler.sv : window table, epochs and window dispatch
// =============================================================================

`include "sbq_assert.svh"

module sbq_scheduler
  import sbq_pkg::*;
#(
    parameter sbq_cfg_t Cfg = SbqCfgDefault,
    parameter type round_evt_t = logic,
    parameter type dispatch_t = logic,
    parameter type win_info_t = logic,
    parameter type epoch_t = logic,
    parameter type rb_rd_req_t = logic,
    parameter type rb_range_t = logic,
    localparam int unsigned NumEngines = Cfg.NUM_ENGINES,
    localparam int unsigned Entries    = Cfg.WIN_ENTRIES,
    localparam int unsigned PartnerW   = NumEngines * NumEngines
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // ingest
    input  logic                        evt_valid_i,
    input  round_evt_t                  evt_i,
    output logic                        win_free_o,
    // cycle counter
    input  logic       [    CycleW-1:0] cycle_i,
    // round buffer
    output logic       [           1:0] rd_req_valid_o,
    input  logic       [           1:0] rd_req_ready_i,
    output rb_rd_req_t [           1:0] rd_req_o,
    input  logic       [           1:0] slab_busy_i,
    output logic                        rel_valid_o,
    output rb_range_t                   rel_o,
    // release timer
    output logic                        epoch_valid_o,
    output epoch_t                      epoch_o,
    input  logic                        rel_free_i,
    input  logic       [ Cfg.REL_W-1:0] rel_free_id_i,
    // engines
    output logic       [NumEngines-1:0] dispatch_valid_o,
    output dispatch_t                   dispatch_o,
    output logic                        dispatch_bank_o,
    output logic       [NumEngines-1:0] abort_o,
    input  logic       [NumEngines-1:0] idle_i,
    input  logic       [NumEngines-1:0] ready_i,
    input  logic       [NumEngines-1:0] result_valid_i,
    // checker
    output logic                        launch_valid_o,
    output win_info_t                   launch_o,
    output logic                        drop_valid_o,
    output logic       [ Cfg.ENG_W-1:0] drop_engine_o,
    output logic       [ Cfg.WIN_W-1:0] drop_win_o,
    input  logic                        final_valid_i,
    input  logic       [ Cfg.WIN_W-1:0] final_win_i,
    input  logic                        requeue_valid_i,
    input  logic       [ Cfg.WIN_W-1:0] requeue_win_i,
    input  logic       [NumEngines-1:0] retired_i,
    input  logic       [  PartnerW-1:0] partners_i,
    // handoff
    input  logic       [   Entries-1:0] lo_ok_i,
    input  logic       [   Entries-1:0] hi_ok_i,
    output logic       [ Cfg.WIN_W-1:0] art_win_o,
    input  logic       [   Cfg.VPL-1:0] art_lo_i,
    input  logic       [   Cfg.VPL-1:0] art_hi_i,
    input  win_flags_t                  carry_i,
    output logic                        clear_valid_o,
    output logic       [ Cfg.WIN_W-1:0] clear_win_o,
    // registers
    input  logic       [NumEngines-1:0] eng_en_i,
    output logic                        not_decoded_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned WinW = Cfg.WIN_W;
  localparam int unsigned EngW = Cfg.ENG_W;
  localparam int unsigned RelW = Cfg.REL_W;
  localparam int unsigned SlotW = Cfg.SLOT_W;
  localparam int unsigned LayerW = Cfg.LAYER_W;
  localparam int unsigned DefectW = Cfg.DEFECT_W;
  localparam int unsigned SizeW = $clog2(Cfg.D_MAX + 1);
  localparam int unsigned FreeCountW = $clog2(Entries + 1);
  localparam int unsigned NewWindows = 4;

  // Deadlines and latest dispatch cycles are kept in the table as their low
  // TimeW bits. Every one that is read lies within L of the cycle counter, so
  // the low bits give the full value and the sign of every difference.
  localparam int unsigned TimeW = LatencyW + 2;

  // A pick starts on a window only while this many cycles remain to its
  // latest dispatch cycle. The pick takes 6 cycles and the issue 2 more, and
  // the rest covers a round-buffer port still busy with the last dispatch.
  localparam int unsigned PickLatency = 12;

  // A candidate this close to its expiry is picked without waiting for the
  // windows in qualify, which take up to 7 cycles for the X and Z windows of
  // one close. Further out, the wait lets them share the idle engines.
  localparam int unsigned UrgentLead = 8;

  // A window waits for engines that still scrub only while its latest
  // dispatch cycle is this far ahead. The rest covers a withdrawal, its abort
  // and two scrubs, so the window still goes out in time after the wait.
  localparam int unsigned ScrubDepth = (Cfg.LAYERS_MAX + 1) * Cfg.VPL;
  localparam int unsigned ScrubCycles = (ScrubDepth + ScrubDivisor - 1) / ScrubDivisor;
  localparam int unsigned WaitMargin = PickLatency + 2 * ScrubCycles + AbortCycles + 64;

  // A slab stream holds its port from the capture of its window to the
  // scheduler's view of its end, at most VPL + 8 cycles with the port wait
  // of PickLatency, and a pick in flight then takes up to 6 cycles more.
  // A circuit-level window is dispatched this much ahead of its need.
  localparam int unsigned SlabWait = Cfg.VPL + 14;

  // ===========================================================================
  // Window table types
  // ===========================================================================

  // Fields that the qualify, pick and expiry compare across every entry stay
  // in flops. Deadlines are kept in TimeW bits.
  typedef struct packed {
    basis_e           basis;
    win_kind_e        kind;
    logic             alone;
    logic             has_epoch;
    logic [RelW-1:0]  rel;
    logic [TimeW-1:0] deadline;
    logic [EngW-1:0]  first_engine;
  } table_t;

  // The rest of a window is read one entry at a time and sits in the record
  // RAMs, with distances sized for the build. The section part goes to the
  // checker with the launch.
  typedef struct packed {
    logic [RoundW-1:0] first_round;
    logic [RoundW-1:0] last_round;
    logic [SizeW-1:0]  d;
    logic              lo_target_en;
    logic [WinW-1:0]   lo_target;
    logic              hi_target_en;
    logic [WinW-1:0]   hi_target;
  } section_t;

  typedef struct packed {
    graph_e             graph;
    logic               weight_bank;
    logic               a_first;
    logic               lower_open;
    logic               upper_open;
    logic               aborted;
    logic [LayerW-1:0]  layers;
    logic [SlotW-1:0]   first_slot;
    section_t           section;
    logic [SizeW-1:0]   c;
    logic [SizeW-1:0]   u;
    logic [WeightW-1:0] w_space;
    logic [WeightW-1:0] w_time;
    logic [BudgetW-1:0] budget;
    logic [DefectW-1:0] defects;
  } record_t;

  // full cycle of a table time, from the current cycle
  function automatic logic [CycleW-1:0] widen(logic [TimeW-1:0] time_low, logic [CycleW-1:0] now);
    logic [TimeW-1:0] ahead;
    ahead = time_low - now[TimeW-1:0];
    widen = now + {{(CycleW - TimeW) {ahead[TimeW-1]}}, ahead};
  endfunction

  // ===========================================================================
  // Engine inputs
  // ===========================================================================

  // Engine status, enables and retirements are registered on entry, so no
  // output of the scheduler depends on an input in the same cycle. An engine
  // leaves idle only by a dispatch from here, which marks it running, so the
  // late view never offers a busy engine. A copy dispatched to an engine that
  // retires in that cycle is withdrawn at once, and the checker never counts
  // it.
  logic [NumEngines-1:0] idle_q;
  logic [NumEngines-1:0] ready_q;
  logic [NumEngines-1:0] result_valid_q;
  logic [NumEngines-1:0] eligible_q;
  logic [NumEngines-1:0] struck_q;
  logic [NumEngines-1:0] running;
  logic [NumEngines-1:0] avail;
  logic [NumEngines-1:0] pick_avail;
  logic [NumEngines-1:0] soon;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q         <= '0;
      ready_q        <= '0;
      result_valid_q <= '0;
      eligible_q     <= '0;
      struck_q       <= '0;
    end else begin
      idle_q         <= idle_i;
      ready_q        <= ready_i;
      result_valid_q <= result_valid_i;
      eligible_q     <= eng_en_i & ~retired_i;
      for (int e = 0; e < NumEngines; e++) begin
        struck_q[e] <= partners_i[e*NumEngines+:NumEngines] != '0;
      end
    end
  end

  assign avail = eligible_q & ready_q & idle_q & ~running;
  assign soon  = eligible_q & ready_q & ~idle_q & ~running;

  // ===========================================================================
  // Window creation
  // ===========================================================================

  logic                              evt_busy;
  logic                              a_close;
  logic                              is_end;
  logic                              pending;
  logic      [        1:0][WinW-1:0] pending_win;
  logic      [        1:0][WinW-1:0] new_a_win;
  logic      [        1:0][WinW-1:0] new_b_win;
  logic      [ CycleW-1:0]           deadline_a;
  logic      [   EngW-1:0]           first_engine_a;
  logic                              alone_f;
  record_t   [        1:0]           record_event;
  record_t   [        1:0]           record_late_new;
  logic      [   RelW-1:0]           pending_rel;
  logic      [ CycleW-1:0]           pending_deadline;
  logic      [   EngW-1:0]           pending_first_engine;
  logic                              phantom_valid;
  rb_range_t                         phantom;
  logic                              phantom_take;
  logic      [Entries-1:0]           free_mask;

  sbq_sched_windows #(
      .Cfg        (Cfg),
      .round_evt_t(round_evt_t),
      .epoch_t    (epoch_t),
      .rb_range_t (rb_range_t),
      .record_t   (record_t)
  ) u_windows (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .evt_valid_i        (evt_valid_i),
      .evt_i              (evt_i),
      .free_i             (free_mask),
      .eligible_i         (eng_en_i & ~retired_i),
      .busy_o             (evt_busy),
      .epoch_valid_o      (epoch_valid_o),
      .epoch_o            (epoch_o),
      .rel_free_i         (rel_free_i),
      .rel_free_id_i      (rel_free_id_i),
      .create_o           (a_close),
      .new_a_win_o        (new_a_win),
      .new_b_win_o        (new_b_win),
      .deadline_a_o       (deadline_a),
      .first_engine_a_o   (first_engine_a),
      .pending_o          (pending),
      .pending_win_o      (pending_win),
      .pending_rel_o      (pending_rel),
      .pending_deadline_o (pending_deadline),
      .pending_first_eng_o(pending_first_engine),
      .end_o              (is_end),
      .alone_o            (alone_f),
      .record_o           (record_event),
      .record_late_o      (record_late_new),
      .phantom_valid_o    (phantom_valid),
      .phantom_o          (phantom),
      .phantom_take_i     (phantom_take)
  );

  // ===========================================================================
  // Window table
  // ===========================================================================

  table_t  [Entries-1:0]           entry;
  logic    [Entries-1:0]           clear_mask;
  logic    [Entries-1:0]           wait_mask;
  logic    [Entries-1:0]           qualify_state;
  logic    [Entries-1:0]           ready_mask;
  logic    [Entries-1:0]           picked_mask;
  logic    [Entries-1:0]           launched_mask;
  logic    [Entries-1:0]           held_mask;
  logic    [        1:0]           record_write;
  logic    [        1:0][WinW-1:0] record_write_win;
  logic    [        1:0]           record_late;
  logic                            record_idle;
  record_t                         record;
  logic                            window_release;
  logic    [   WinW-1:0]           release_win;
  logic    [Entries-1:0]           requeue;
  logic    [Entries-1:0]           sent_back;

  // qualify, pick and issue moves
  logic                            qualify_take;
  logic    [   WinW-1:0]           qualify_win;
  logic                            done_valid;
  logic    [   WinW-1:0]           done_win;
  logic                            pick_issue;
  logic    [Entries-1:0]           pick_onehot;
  logic                            undecoded_q;
  logic    [   WinW-1:0]           undecoded_win_q;
  logic                            fire;
  logic                            issue_cancel;
  logic                            issue_idle;

  // Windows the checker sends back, with every copy delivered but none it
  // could use, queue again like a window left with no copy.
  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      sent_back[w] = requeue_valid_i && requeue_win_i == WinW'(w);
    end
  end

  sbq_sched_table #(
      .Cfg       (Cfg),
      .table_t   (table_t),
      .rb_range_t(rb_range_t)
  ) u_table (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .evt_valid_i           (evt_valid_i),
      .evt_busy_i            (evt_busy),
      .create_i              (a_close),
      .end_i                 (is_end),
      .pending_i             (pending),
      .new_a_win_i           (new_a_win),
      .new_b_win_i           (new_b_win),
      .pending_win_i         (pending_win),
      .alone_i               (alone_f),
      .pending_rel_i         (pending_rel),
      .deadline_a_i          (deadline_a),
      .pending_deadline_i    (pending_deadline),
      .first_engine_a_i      (first_engine_a),
      .pending_first_engine_i(pending_first_engine),
      .phantom_valid_i       (phantom_valid),
      .phantom_i             (phantom),
      .phantom_take_o        (phantom_take),
      .win_free_o            (win_free_o),
      .qualify_take_i        (qualify_take),
      .qualify_win_i         (qualify_win),
      .done_valid_i          (done_valid),
      .done_win_i            (done_win),
      .pick_issue_i          (pick_issue),
      .pick_onehot_i         (pick_onehot),
      .undecoded_i           (undecoded_q),
      .undecoded_win_i       (undecoded_win_q),
      .fire_i                (fire),
      .issue_cancel_i        (issue_cancel),
      .requeue_i             (requeue | sent_back),
      .final_valid_i         (final_valid_i),
      .final_win_i           (final_win_i),
      .entry_o               (entry),
      .clear_o               (clear_mask),
      .wait_o                (wait_mask),
      .qualify_o             (qualify_state),
      .ready_o               (ready_mask),
      .picked_o              (picked_mask),
      .launched_o            (launched_mask),
      .held_o                (held_mask),
      .free_o                (free_mask),
      .record_write_o        (record_write),
      .record_write_win_o    (record_write_win),
      .record_late_o         (record_late),
      .record_idle_i         (record_idle),
      .range_first_i         (record.first_slot),
      .range_count_i         (record.layers),
      .release_o             (window_release),
      .release_win_o         (release_win),
      .rel_valid_o           (rel_valid_o),
      .rel_o                 (rel_o),
      .clear_valid_o         (clear_valid_o),
      .clear_win_o           (clear_win_o)
  );

  // ===========================================================================
  // Qualify and expiry
  // ===========================================================================

  logic                          qualify_busy;
  logic                          read_valid;
  logic [   WinW-1:0]            read_win;
  logic [ CycleW-1:0]            need;
  logic [ CycleW-1:0]            need_wait;
  logic [        1:0]            port_held;
  logic [        1:0]            issue_held;
  logic [        1:0]            issue_drop;
  logic [Entries-1:0][TimeW-1:0] latest;
  logic [Entries-1:0]            hopeless;
  logic [Entries-1:0]            late;
  logic [Entries-1:0]            circuit;
  logic [Entries-1:0]            behind;
  logic [Entries-1:0]            urgent;
  logic [Entries-1:0]            patient;
  logic [Entries-1:0]            expired;
  logic                          undecoded_launch;
  logic [   WinW-1:0]            undecoded_win;
  logic                          pick_port;
  logic [Entries-1:0]            in_pick;
  logic [Entries-1:0]            blind;

  sbq_sched_qualify #(
      .Cfg        (Cfg),
      .table_t    (table_t),
      .PickLatency(PickLatency),
      .UrgentLead (UrgentLead),
      .WaitMargin (WaitMargin),
      .SlabWait   (SlabWait)
  ) u_qualify (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cycle_i           (cycle_i[TimeW-1:0]),
      .entry_i           (entry),
      .wait_i            (wait_mask),
      .qualify_i         (qualify_state),
      .ready_i           (ready_mask),
      .picked_i          (picked_mask),
      .lo_ok_i           (lo_ok_i),
      .hi_ok_i           (hi_ok_i),
      .art_lo_i          (art_lo_i),
      .art_hi_i          (art_hi_i),
      .pick_port_i       (pick_port),
      .pick_onehot_i     (pick_onehot),
      .defects_i         (record.defects),
      .budget_i          (record.budget),
      .graph_i           (record.graph),
      .d_i               (DistW'(record.section.d)),
      .in_pick_i         (in_pick),
      .blind_i           (blind),
      .issue_idle_i      (issue_idle),
      .held_i            (port_held),
      .issue_held_i      (issue_held),
      .issue_drop_i      (issue_drop),
      .busy_o            (qualify_busy),
      .take_o            (qualify_take),
      .win_o             (qualify_win),
      .read_valid_o      (read_valid),
      .read_win_o        (read_win),
      .done_valid_o      (done_valid),
      .done_win_o        (done_win),
      .need_o            (need),
      .wait_o            (need_wait),
      .latest_o          (latest),
      .hopeless_o        (hopeless),
      .late_o            (late),
      .circuit_o         (circuit),
      .behind_o          (behind),
      .urgent_o          (urgent),
      .patient_o         (patient),
      .expired_o         (expired),
      .undecoded_launch_o(undecoded_launch),
      .undecoded_choice_o(undecoded_win),
      .undecoded_o       (undecoded_q),
      .undecoded_win_o   (undecoded_win_q)
  );

  // ===========================================================================
  // Pick
  // ===========================================================================

  logic [   Entries-1:0][TimeW-1:0] pick_deadline;
  logic [   Entries-1:0]            pick_basis_z;
  logic [   Entries-1:0][ EngW-1:0] pick_first_engine;
  logic [      WinW-1:0]            pick_port_win;
  logic                             preempt;
  logic [      WinW-1:0]            pick_win;
  logic [     TimeW-1:0]            pick_win_deadline;
  logic                             pick_win_basis_z;
  logic [NumEngines-1:0]            pick_copies;
  logic [      EngW-1:0]            pick_primary;
  logic [NumEngines-1:0][      1:0] pick_rank;

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      pick_deadline[w]     = entry[w].deadline;
      pick_basis_z[w]      = entry[w].basis == BasisZ;
      pick_first_engine[w] = entry[w].first_engine;
    end
  end

  sbq_sched_pick #(
      .Cfg(Cfg)
  ) u_pick (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_i        (cycle_i[TimeW-1:0]),
      .ready_i        (ready_mask),
      .expired_i      (expired),
      .hopeless_i     (hopeless),
      .late_i         (late),
      .urgent_i       (urgent),
      .patient_i      (patient),
      .qualify_busy_i (qualify_busy),
      .undecoded_i    (undecoded_q),
      .undecoded_win_i(undecoded_win_q),
      .deadline_i     (pick_deadline),
      .basis_z_i      (pick_basis_z),
      .held_i         (port_held),
      .circuit_i      (circuit),
      .behind_i       (behind),
      .first_engine_i (pick_first_engine),
      .avail_i        (pick_avail),
      .soon_i         (soon),
      .partners_i     (partners_i),
      .issue_idle_i   (issue_idle),
      .issue_cancel_i (issue_cancel),
      .port_o         (pick_port),
      .port_win_o     (pick_port_win),
      .issue_o        (pick_issue),
      .preempt_o      (preempt),
      .in_pick_o      (in_pick),
      .blind_o        (blind),
      .onehot_o       (pick_onehot),
      .win_o          (pick_win),
      .deadline_o     (pick_win_deadline),
      .basis_z_o      (pick_win_basis_z),
      .copies_o       (pick_copies),
      .primary_o      (pick_primary),
      .rank_o         (pick_rank)
  );

  // ===========================================================================
  // Issue and launch
  // ===========================================================================

  logic [      WinW-1:0]      issue_win;
  logic [NumEngines-1:0]      issue_copies;
  logic [NumEngines-1:0][1:0] issue_rank;
  logic [    CycleW-1:0]      issue_deadline;

  sbq_sched_issue #(
      .Cfg        (Cfg),
      .dispatch_t (dispatch_t),
      .win_info_t (win_info_t),
      .rb_rd_req_t(rb_rd_req_t),
      .table_t    (table_t),
      .section_t  (section_t),
      .record_t   (record_t),
      .SlabWait   (SlabWait)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cycle_i         (cycle_i),
      .pick_issue_i    (pick_issue),
      .pick_win_i      (pick_win),
      .pick_deadline_i (pick_win_deadline),
      .pick_basis_z_i  (pick_win_basis_z),
      .pick_copies_i   (pick_copies),
      .pick_primary_i  (pick_primary),
      .pick_rank_i     (pick_rank),
      .entry_i         (entry),
      .latest_i        (latest),
      .record_i        (record),
      .art_lo_i        (art_lo_i),
      .art_hi_i        (art_hi_i),
      .carry_i         (carry_i),
      .avail_i         (avail),
      .undecoded_i     (undecoded_q),
      .undecoded_win_i (undecoded_win_q),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req_o),
      .slab_busy_i     (slab_busy_i),
      .held_o          (port_held),
      .issue_held_o    (issue_held),
      .issue_drop_o    (issue_drop),
      .dispatch_valid_o(dispatch_valid_o),
      .dispatch_o      (dispatch_o),
      .dispatch_bank_o (dispatch_bank_o),
      .launch_valid_o  (launch_valid_o),
      .launch_o        (launch_o),
      .not_decoded_o   (not_decoded_o),
      .idle_o          (issue_idle),
      .fire_o          (fire),
      .cancel_o        (issue_cancel),
      .win_o           (issue_win),
      .copies_o        (issue_copies),
      .rank_o          (issue_rank),
      .deadline_o      (issue_deadline)
  );

  // engines of the window in issue, taken before its dispatch marks them
  assign pick_avail = issue_idle ? avail : avail & ~issue_copies;

  // ===========================================================================
  // Engine copies
  // ===========================================================================

  sbq_sched_engines #(
      .Cfg(Cfg)
  ) u_engines (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_i        (cycle_i[TimeW-1:0]),
      .fire_i         (fire),
      .fire_copies_i  (issue_copies),
      .fire_rank_i    (issue_rank),
      .fire_win_i     (issue_win),
      .fire_deadline_i(issue_deadline[TimeW-1:0]),
      .result_valid_i (result_valid_q),
      .retired_i      (retired_i),
      .struck_i       (struck_q),
      .running_o      (running),
      .abort_o        (abort_o),
      .preempt_i      (preempt),
      .engine_free_i  (|pick_avail),
      .drop_valid_o   (drop_valid_o),
      .drop_engine_o  (drop_engine_o),
      .drop_win_o     (drop_win_o),
      .requeue_o      (requeue)
  );

  // ===========================================================================
  // Record port
  // ===========================================================================

  // One read per cycle, data in the next. The pick comes first, then the
  // qualify read stage, a not-decoded launch and a range release. The
  // handoff masks are read with the record.
  logic [WinW-1:0] record_win;

  assign record_idle = !pick_port && !read_valid && !undecoded_launch;
  assign art_win_o   = record_win;

  always_comb begin
    if (pick_port) begin
      record_win = pick_port_win;
    end else if (read_valid) begin
      record_win = read_win;
    end else if (undecoded_launch) begin
      record_win = undecoded_win;
    end else begin
      record_win = release_win;
    end
  end

  sbq_sched_records #(
      .Cfg     (Cfg),
      .record_t(record_t)
  ) u_records (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_valid_i(record_write),
      .write_win_i  (record_write_win),
      .write_i      (record_event),
      .late_valid_i (record_late),
      .late_win_i   (pending_win),
      .late_i       (record_late_new),
      .read_win_i   (record_win),
      .read_basis_i (entry[record_win].basis),
      .read_o       (record)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The order invariants below also carry the B and F order through
  // k-induction, where the proof reads the design with SBQ_FORMAL.
`ifndef SYNTHESIS
  `define SBQ_SCHED_ORDER_CHECKS
`elsif SBQ_FORMAL
  `define SBQ_SCHED_ORDER_CHECKS
`endif

`ifdef SBQ_SCHED_ORDER_CHECKS
  logic [   Entries-1:0] order_deps_held;
  logic [           1:0] order_pending_held;
  logic [FreeCountW+1:0] order_free_count;
  logic                  order_room_busy;
  logic                  order_room_offered;
  logic                  order_launch_held;
  logic                  order_issue_held;
  logic                  order_undecoded_held;
  logic                  order_b_launch;
  logic                  order_f_launch;

  // B and F entries past their wait keep the flags they qualified on
  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      order_deps_held[w] = 1'b1;
      if (held_mask[w]) begin
        if (entry[w].kind == WinB) order_deps_held[w] = lo_ok_i[w] && hi_ok_i[w];
        if (entry[w].kind == WinF && !entry[w].alone) order_deps_held[w] = lo_ok_i[w];
      end
    end
  end

  // pending B entries wait for their epoch
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      order_pending_held[b] = !pending ||
          ((clear_mask[pending_win[b]] || wait_mask[pending_win[b]]) &&
           entry[pending_win[b]].kind == WinB && !entry[pending_win[b]].has_epoch);
    end
  end

  // Free entries promised to ingest. An event in process needs room only for
  // the windows it creates: four at an A close, two F windows at an end
  // with no B window pending, none otherwise.
  assign order_free_count = (FreeCountW + 2)'($countones(free_mask));
  assign order_room_busy = (!a_close || order_free_count >= (FreeCountW + 2)'(NewWindows)) &&
      (!(is_end && !pending) || order_free_count >= (FreeCountW + 2)'(2));
  assign order_room_offered = !win_free_o || order_free_count >= (FreeCountW + 2)'(NewWindows) +
      (evt_busy ? (FreeCountW + 2)'(NewWindows) : '0);

  // the launched and the issued window
  assign order_launch_held = !launch_valid_o ||
      (launched_mask[launch_o.win] && launch_o.kind == entry[launch_o.win].kind);
  assign order_issue_held = issue_idle || picked_mask[issue_win];

  // a window chosen for a not-decoded launch is still ready in the launch cycle
  assign order_undecoded_held = !undecoded_q || ready_mask[undecoded_win_q];

  assign order_b_launch = !(launch_valid_o && entry[launch_o.win].kind == WinB) ||
      (lo_ok_i[launch_o.win] && hi_ok_i[launch_o.win]);
  assign order_f_launch = !(launch_valid_o && entry[launch_o.win].kind == WinF &&
                            !entry[launch_o.win].alone) || lo_ok_i[launch_o.win];
`endif

`ifdef SBQ_FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_b_after_both : assert (order_b_launch);
      f_f_after_lower : assert (order_f_launch);
      f_deps_held : assert (&order_deps_held);
      f_pending_held : assert (&order_pending_held);
      f_room_busy : assert (order_room_busy);
      f_room_offered : assert (order_room_offered);
      f_launch_held : assert (order_launch_held);
      f_issue_held : assert (order_issue_held);
      f_undecoded_held : assert (order_undecoded_held);
    end
  end
`endif

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  a_final_not_requeued :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    final_valid_i |-> !requeue[final_win_i]);

  // the checker sends back a window whose copies all delivered
  a_checker_requeue_launched :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    requeue_valid_i |-> launched_mask[requeue_win_i] && !requeue[requeue_win_i] &&
      !final_valid_i);

  // B waits for both A neighbours, F for the lower one
  a_b_after_both :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_b_launch);

  a_f_after_lower :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_f_launch);

  // Table times in full. Only entries with an epoch are checked, because a B
  // window takes its deadline with its epoch.
  logic [CycleW-1:0] deadline_full_q[Entries];
  logic [CycleW-1:0] latest_full_q  [Entries];
  logic [CycleW-1:0] need_full_q    [Entries];
  logic [CycleW-1:0] need_full;

  assign need_full = need_full_q[issue_win];

  // dispatch with its need covered before the deadline
  a_dispatch_need :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) fire |-> $signed(
      issue_deadline - cycle_i
  ) >= $signed(
      need_full
  ) && CycleW'(dispatch_o.limit) >= need_full && issue_deadline == deadline_full_q[issue_win]);

  // PickLatency from the start of a pick to the dispatch of its window,
  // less the cycles in which the issue waits for its own port to end a
  // defect stream. The margin check bounds that wait, and a slab stream
  // never causes one. A restarted pick reports the window of its last start.
  logic [CycleW-1:0] pick_start_q;
  logic [CycleW-1:0] issue_start_q;
  logic [CycleW-1:0] port_wait_q;

  always_ff @(posedge clk_i) begin
    if (u_pick.pick_go) pick_start_q <= cycle_i;
    if (pick_issue) begin
      issue_start_q <= pick_start_q;
      port_wait_q   <= '0;
    end else if (u_issue.issue_ok && !u_issue.rd_free[u_issue.issue_basis]) begin
      port_wait_q <= port_wait_q + 1'b1;
    end
  end

  a_pick_latency :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    fire |-> cycle_i - issue_start_q - port_wait_q <= CycleW'(PickLatency));

  // Pass order. A circuit-level window that starts a slab stream leaves no
  // window of its basis waiting that a hold passed over before it was
  // passed over itself, or before its pick when no hold passed it over. A
  // window that a hold passes over therefore waits for that hold and then
  // only for the streams of windows passed over no later than it, and a
  // window passed over alone goes out within the SlabWait of its room.
  logic [ CycleW-1:0] pass_cycle_q       [Entries];
  logic [ CycleW-1:0] issue_pass_cycle_q;
  logic [Entries-1:0] passed_before;

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Entries; w++) begin
      if (u_qualify.pass_new[w]) pass_cycle_q[w] <= cycle_i;
    end
    if (pick_issue) begin
      issue_pass_cycle_q <= u_qualify.ordered[pick_win] ? pass_cycle_q[pick_win] : cycle_i;
    end
  end

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      passed_before[w] = u_qualify.pass_wait[w] && WinW'(w) != issue_win &&
          entry[w].basis == u_issue.issue_basis &&
          $signed(pass_cycle_q[w] - issue_pass_cycle_q) < 0;
    end
  end

  a_passed_first :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    fire && u_issue.issue_circuit_q |-> passed_before == '0);

  for (genvar e = 0; e < NumEngines; e++) begin : gen_engine_assert
    a_dispatch_enabled :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      dispatch_valid_o[e] |-> eligible_q[e] && idle_i[e] && ready_i[e]);
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Entries; w++) begin
      if (u_table.write_a[w] || u_table.write_b[w] || u_table.write_f[w] ||
          u_table.write_epoch[w]) begin
        deadline_full_q[w] <= u_table.write_a[w] ? deadline_a : pending_deadline;
      end
    end
    if (done_valid) begin
      latest_full_q[done_win] <= deadline_full_q[done_win] - need - need_wait;
      need_full_q[done_win]   <= need;
    end
  end

  for (genvar w = 0; w < Entries; w++) begin : gen_time_assert
    a_deadline_low :
    assert property (@(posedge clk_i) disable iff (!sbq_checking) held_mask[w] |-> widen(
        entry[w].deadline, cycle_i
    ) == deadline_full_q[w]);

    a_latest_low :
    assert property (@(posedge clk_i) disable iff (!sbq_checking) ready_mask[w] |-> widen(
        latest[w], cycle_i
    ) == latest_full_q[w]);
  end

  // no record is read in the cycle it is written
  logic record_used;

  assign record_used = pick_port || read_valid || undecoded_launch || window_release;

  for (genvar b = 0; b < 2; b++) begin : gen_record_assert
    a_record_unread :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      record_used && entry[record_win].basis == basis_e'(b) |->
        !(record_write[b] && record_win == record_write_win[b]) &&
        !(record_late[b] && record_win == pending_win[b]));
  end

  // order invariants
  a_deps_held :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) &order_deps_held);

  a_pending_held :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) &order_pending_held);

  a_room_busy :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_room_busy);

  a_room_offered :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_room_offered);

  a_launch_held :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_launch_held);

  a_issue_held :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_issue_held);

  a_undecoded_held :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_undecoded_held);
`endif
  `undef SBQ_SCHED_ORDER_CHECKS

endmodule
