// =============================================================================
// sbq_control_formal.sv : window order and release proof harness
// =============================================================================

`include "sbq_typedef.svh"

module sbq_control_formal (
    input logic clk_i,
    input logic rst_ni,

    // free round events
    input logic                       evt_go_i,
    input logic [                1:0] evt_end_i,
    input logic [                1:0] evt_lag_i,
    input logic [                1:0] evt_count_x_i,
    input logic [                1:0] evt_count_z_i,
    input logic [sbq_pkg::StampW-1:0] evt_stamp_i,
    input logic [                1:0] cfg_c_i,
    input logic [                1:0] cfg_u_i,
    input logic                       cfg_init_basis_i,
    input logic                       cfg_readout_basis_i,
    input logic                       cfg_graph_i,
    input logic                       cfg_bank_i,

    // free round buffer and engine behaviour
    input logic [               1:0] rd_req_ready_i,
    input logic [               1:0] scrubbed_i,
    input logic [               1:0] finish_i,
    input logic                      overflow_i,
    input logic [sbq_pkg::StepW-1:0] grow_sig_i,
    input logic [               7:0] fuse_check_i,
    input logic [               7:0] peel_sig_i,
    input logic [               8:0] data_mask_i,
    input logic [               7:0] cross_lo_i,
    input logic [               7:0] cross_hi_i,
    input logic                      copy_differs_i
);

  import sbq_pkg::*;

  localparam sbq_cfg_t Cfg = sbq_cfg(3, 2);
  localparam int unsigned NumEngines = Cfg.NUM_ENGINES;
  localparam int unsigned Entries = Cfg.WIN_ENTRIES;
  localparam int unsigned WinW = Cfg.WIN_W;
  localparam int unsigned PartnerW = NumEngines * NumEngines;

  // cycles from a window's deadline to its final result at the latest
  localparam int unsigned FinalLag = 16;

  `SBQ_TYPEDEF_ALL(Cfg)

  // scaled rates at d = 3
  // A window is dispatched only when its limit covers the fixed need of 144
  // cycles plus pick latency, so the smallest legal BUDGET (128) would
  // release every window not decoded. At BUDGET 184 all four A windows of
  // the path are dispatched. L is the least legal value for it,
  // 2 * BUDGET + Tail.
  // A circuit-level window needs its slab load and SlabWait more, 30
  // cycles at d = 3, so the circuit-level path and the free tasks run at
  // BUDGET 232 and its least legal L.
`ifdef SBQ_CONTROL_PHEN
  localparam logic [LatencyW-1:0] Latency = LatencyW'(608);
  localparam logic [BudgetW-1:0] Budget = BudgetW'(184);
`else
  localparam logic [LatencyW-1:0] Latency = LatencyW'(704);
  localparam logic [BudgetW-1:0] Budget = BudgetW'(232);
`endif

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // stimulus, from the free inputs or, in the deep run, from one fixed path
  logic                        evt_go;
  logic       [           1:0] evt_end;
  logic       [           1:0] evt_lag;
  logic       [           1:0] evt_count_x;
  logic       [           1:0] evt_count_z;
  logic       [    StampW-1:0] evt_stamp;
  logic       [           1:0] cfg_c;
  logic       [           1:0] cfg_u;
  logic                        cfg_init_basis;
  logic                        cfg_readout_basis;
  logic                        cfg_graph;
  logic                        cfg_bank;
  logic       [           1:0] slab_busy;
  logic       [           1:0] slab_ready;
  logic                        dispatch_bank;
  logic       [           1:0] rd_req_ready;
  logic       [           1:0] scrubbed;
  logic       [           1:0] finish;
  logic                        overflow;
  logic       [     StepW-1:0] grow_sig;
  logic       [           7:0] fuse_check;
  logic       [           7:0] peel_sig;
  logic       [           8:0] data_mask;
  logic       [           7:0] cross_lo;
  logic       [           7:0] cross_hi;
  logic                        copy_differs;

  logic       [    CycleW-1:0] cycle;
  logic                        evt_valid;
  round_evt_t                  evt;
  logic                        win_free;
  logic       [           1:0] rd_req_valid;
  rb_rd_req_t [           1:0] rd_req;
  logic                        rb_rel_valid;
  rb_range_t                   rb_rel;
  logic                        epoch_valid;
  epoch_t                      epoch;
  logic                        rel_free;
  logic       [ Cfg.REL_W-1:0] rel_free_id;
  logic       [NumEngines-1:0] dispatch_valid;
  dispatch_t                   dispatch;
  logic       [NumEngines-1:0] abort;
  logic       [NumEngines-1:0] eng_idle;
  logic       [NumEngines-1:0] eng_ready;
  logic       [NumEngines-1:0] result_valid;
  result_t                     result            [NumEngines];
  logic                        result_valid_list [NumEngines];
  logic                        launch_valid;
  win_info_t                   launch;
  logic                        drop_valid;
  logic       [ Cfg.ENG_W-1:0] drop_engine;
  logic       [      WinW-1:0] drop_win;
  logic                        final_valid;
  logic       [      WinW-1:0] final_win;
  final_t                      final_result;
  logic                        requeue_valid;
  logic       [      WinW-1:0] requeue_win;
  logic       [NumEngines-1:0] retired;
  logic       [  PartnerW-1:0] partners;
  logic       [   Entries-1:0] lo_ok;
  logic       [   Entries-1:0] hi_ok;
  logic       [      WinW-1:0] art_win;
  logic       [   Cfg.VPL-1:0] art_lo;
  logic       [   Cfg.VPL-1:0] art_hi;
  win_flags_t                  carry;
  logic                        clear_valid;
  logic       [      WinW-1:0] clear_win;
  logic                        sched_not_decoded;
  logic                        first_q = 1'b1;
  logic                        rst_n;

  // The fixed path resets from the first cycle rather than from the port, so
  // that no frame of that run has a free input.
`ifdef SBQ_CONTROL_DEEP
  assign rst_n = !first_q;
`else
  assign rst_n = rst_ni;
`endif

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // ===========================================================================
  // Round events of d = 3 rounds sent back to back
  // ===========================================================================

  // A round packet at d = 3 is two beats, so events are at least two cycles
  // apart. Configuration is free per experiment within the valid range.
  logic                  active_q;
  logic [    RoundW-1:0] round_q;
  logic [Cfg.SLOT_W-1:0] slot_q;
  logic [Cfg.SLOT_W-1:0] good_slot_q;
  logic [    RoundW-1:0] good_round_q;
  logic [           1:0] gap_q;
  logic [           2:0] phase_q;
  logic [           2:0] phase_last_q;
  logic [    CycleW-1:0] last_close_q;
  logic                  closed_once_q;
  logic                  evt_round;
  logic                  evt_closing;
  logic                  evt_abort;
  logic                  evt_fixes_close;
  logic [Cfg.SLOT_W-1:0] slot_next;
  logic [    CycleW-1:0] evt_cycle;

  assign evt_round = evt_go && evt_end == 2'd0;
  assign evt_closing = evt_go && evt_end == 2'd1;
  assign evt_abort = evt_go && evt_end == 2'd2;
  assign slot_next = (slot_q == Cfg.SLOT_W'(Cfg.RING_SLOTS - 1)) ? '0 : slot_q + 1'b1;
  assign evt_cycle = evt_abort ? cycle - CycleW'(1) : cycle - CycleW'(evt_lag) - CycleW'(1);

  // Every A close and every end of an experiment closes an epoch. Round 0
  // never does, because C and U are at least 1.
  assign evt_fixes_close = evt_go && (evt_end != 2'd0 || (active_q && phase_q == phase_last_q));

  always_comb begin
    evt                    = '0;
    evt.kind               = evt_abort ? EvtAbort : evt_closing ? EvtClosing : EvtRound;
    evt.first              = !active_q;
    evt.round              = evt_abort ? good_round_q : active_q ? round_q : '0;
    evt.slot               = evt_abort ? good_slot_q : slot_q;
    evt.cycle              = evt_cycle;
    evt.stamp              = evt_stamp;
    evt.count_x            = (Cfg.PLAQ_W + 1)'(evt_count_x);
    evt.count_z            = (Cfg.PLAQ_W + 1)'(evt_count_z);
    evt.xcfg               = '0;
    evt.xcfg.d             = DistW'(3);
    evt.xcfg.c             = DistW'(cfg_c);
    evt.xcfg.u             = DistW'(cfg_u);
    evt.xcfg.w_space       = WeightW'(2);
    evt.xcfg.w_time        = WeightW'(2);
    evt.xcfg.latency       = Latency;
    evt.xcfg.budget        = Budget;
    evt.xcfg.init_basis    = basis_e'(cfg_init_basis);
    evt.xcfg.readout_basis = basis_e'(cfg_readout_basis);
    evt.xcfg.graph         = graph_e'(cfg_graph);
    evt.xcfg.weight_bank   = cfg_bank;
  end

  assign evt_valid = evt_go;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      round_q       <= '0;
      slot_q        <= '0;
      good_slot_q   <= '0;
      good_round_q  <= '0;
      gap_q         <= '0;
      phase_q       <= '0;
      phase_last_q  <= '0;
      last_close_q  <= '0;
      closed_once_q <= 1'b0;
    end else begin
      gap_q <= (gap_q == 2'd3) ? gap_q : gap_q + 2'd1;
      if (evt_go) gap_q <= '0;
      if (evt_fixes_close) begin
        last_close_q  <= evt_cycle;
        closed_once_q <= 1'b1;
      end
      if (evt_round) begin
        active_q     <= 1'b1;
        round_q      <= (active_q ? round_q : '0) + 1'b1;
        slot_q       <= slot_next;
        good_slot_q  <= slot_q;
        good_round_q <= active_q ? round_q : '0;
        if (!active_q) begin
          phase_last_q <= 3'(cfg_c) + 3'(cfg_u) - 3'd1;
          phase_q      <= (3'(cfg_c) + 3'(cfg_u) == 3'd1) ? '0 : 3'd1;
        end else begin
          phase_q <= (phase_q == phase_last_q) ? '0 : phase_q + 3'd1;
        end
      end
      if (evt_closing) begin
        active_q <= 1'b0;
        slot_q   <= slot_next;
      end
      if (evt_abort) active_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Units under proof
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
      .rst_ni          (rst_n),
      .evt_valid_i     (evt_valid),
      .evt_i           (evt),
      .win_free_o      (win_free),
      .cycle_i         (cycle),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready),
      .rd_req_o        (rd_req),
      .slab_busy_i     (slab_busy),
      .rel_valid_o     (rb_rel_valid),
      .rel_o           (rb_rel),
      .epoch_valid_o   (epoch_valid),
      .epoch_o         (epoch),
      .rel_free_i      (rel_free),
      .rel_free_id_i   (rel_free_id),
      .dispatch_valid_o(dispatch_valid),
      .dispatch_o      (dispatch),
      .dispatch_bank_o (dispatch_bank),
      .abort_o         (abort),
      .idle_i          (eng_idle),
      .ready_i         (eng_ready),
      .result_valid_i  (result_valid),
      .launch_valid_o  (launch_valid),
      .launch_o        (launch),
      .drop_valid_o    (drop_valid),
      .drop_engine_o   (drop_engine),
      .drop_win_o      (drop_win),
      .final_valid_i   (final_valid),
      .final_win_i     (final_win),
      .requeue_valid_i (requeue_valid),
      .requeue_win_i   (requeue_win),
      .retired_i       (retired),
      .partners_i      (partners),
      .lo_ok_i         (lo_ok),
      .hi_ok_i         (hi_ok),
      .art_win_o       (art_win),
      .art_lo_i        (art_lo),
      .art_hi_i        (art_hi),
      .carry_i         (carry),
      .clear_valid_o   (clear_valid),
      .clear_win_o     (clear_win),
      .eng_en_i        ('1),
      .not_decoded_o   (sched_not_decoded)
  );

  // ===========================================================================
  // Slab streams
  // ===========================================================================

  // As in the top, a port takes a request once its round-buffer port is
  // free, the scheduler keeps circuit-level requests off a running slab
  // stream, and the feed reads the bank that the window's experiment
  // latched. Table words are not checked here.
  logic     [           1:0][NumEngines-1:0] slab_owners;
  logic     [           1:0]                 wt_disp_re;
  wt_disp_t [           1:0]                 wt_disp_addr;
  logic     [           1:0][NumEngines-1:0] slab_feed_valid;
  slab_t    [           1:0]                 slab_feed;
  logic     [NumEngines-1:0]                 slab_pending;

  assign slab_busy = ~slab_ready;

  for (genvar b = 0; b < 2; b++) begin : g_slab_feed
    sbq_slab_feed #(
        .Cfg      (Cfg),
        .slab_t   (slab_t),
        .wt_disp_t(wt_disp_t)
    ) u_slab_feed (
        .clk_i   (clk_i),
        .rst_ni  (rst_n),
        .take_i  (rd_req_valid[b] && rd_req_ready[b]),
        .graph_i (dispatch.graph),
        .bank_i  (dispatch_bank),
        .d_i     (dispatch.d),
        .owners_i(dispatch_valid),
        .ready_o (slab_ready[b]),
        .owners_o(slab_owners[b]),
        .re_o    (wt_disp_re[b]),
        .addr_o  (wt_disp_addr[b]),
        .rdata_i ('0),
        .valid_o (slab_feed_valid[b]),
        .slab_o  (slab_feed[b])
    );
  end

  // An engine finishes only after the last word of its slab.
  assign slab_pending = slab_owners[0] | slab_owners[1];

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    result_t payload;

    // the second engine's copy differs when the solver says so
    always_comb begin
      payload            = '0;
      payload.overflow   = overflow;
      payload.steps      = grow_sig;
      payload.grow_sig   = CheckW'(grow_sig);
      payload.fuse_check = CheckW'(fuse_check);
      payload.peel_sig   = CheckW'(peel_sig) ^ CheckW'(e == 1 && copy_differs);
      payload.data_mask  = data_mask;
      payload.cross_lo   = cross_lo;
      payload.cross_hi   = cross_hi;
    end

    sbq_engine_abstract #(
        .Cfg       (Cfg),
        .dispatch_t(dispatch_t),
        .result_t  (result_t),
        .MayHang   (1'b1)
    ) u_engine (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .ready_o         (eng_ready[e]),
        .idle_o          (eng_idle[e]),
        .dispatch_valid_i(dispatch_valid[e]),
        .dispatch_i      (dispatch),
        .abort_i         (abort[e]),
        .result_valid_o  (result_valid[e]),
        .result_o        (result[e]),
        .scrubbed_i      (scrubbed[e]),
        .finish_i        (finish[e] && !slab_pending[e]),
        .payload_i       (payload)
    );

    assign result_valid_list[e] = result_valid[e];
  end

  // checker statistics and the error buffer are not part of these properties
  logic                stat_window;
  logic                stat_duplicated;
  logic                stat_voted;
  logic                stat_overflow;
  logic                stat_not_decoded;
  logic                stat_mismatch;
  logic                stat_retired;
  logic                last_err_valid;
  logic [LastErrW-1:0] last_err;

  sbq_checker #(
      .Cfg       (Cfg),
      .result_t  (result_t),
      .win_info_t(win_info_t),
      .final_t   (final_t)
  ) u_checker (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .result_valid_i    (result_valid_list),
      .result_i          (result),
      .launch_valid_i    (launch_valid),
      .launch_i          (launch),
      .drop_valid_i      (drop_valid),
      .drop_engine_i     (drop_engine),
      .drop_win_i        (drop_win),
      .final_valid_o     (final_valid),
      .final_win_o       (final_win),
      .final_o           (final_result),
      .requeue_valid_o   (requeue_valid),
      .requeue_win_o     (requeue_win),
      .retired_o         (retired),
      .partners_o        (partners),
      .eng_en_i          ('1),
      .retire_i          ('0),
      .stat_window_o     (stat_window),
      .stat_duplicated_o (stat_duplicated),
      .stat_voted_o      (stat_voted),
      .stat_overflow_o   (stat_overflow),
      .stat_not_decoded_o(stat_not_decoded),
      .stat_mismatch_o   (stat_mismatch),
      .stat_retired_o    (stat_retired),
      .last_err_valid_o  (last_err_valid),
      .last_err_o        (last_err)
  );

  sbq_handoff #(
      .Cfg    (Cfg),
      .final_t(final_t)
  ) u_handoff (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .final_valid_i(final_valid),
      .final_i      (final_result),
      .clear_valid_i(clear_valid),
      .clear_win_i  (clear_win),
      .lo_ok_o      (lo_ok),
      .hi_ok_o      (hi_ok),
      .art_win_i    (art_win),
      .art_lo_o     (art_lo),
      .art_hi_o     (art_hi),
      .carry_o      (carry)
  );

  // The release timer supplies the cycle counter and the free entries. The
  // record body is not written here, and its timing is proved on its own.
  logic             query_ok;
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
      .rst_ni             (rst_n),
      .cycle_o            (cycle),
      .query_valid_i      (1'b0),
      .query_time_i       ('0),
      .query_ok_o         (query_ok),
      .free_o             (rel_free),
      .free_id_o          (rel_free_id),
      .freed_o            (),
      .reserve_valid_i    (epoch_valid),
      .reserve_i          (epoch),
      .body_valid_i       (1'b0),
      .body_rel_i         ('0),
      .body_beat_i        ('0),
      .body_data_i        ('0),
      .done_valid_i       (1'b0),
      .done_rel_i         ('0),
      .done_flip_i        ('0),
      .m_axis_tvalid_o    (cmt_tvalid),
      .m_axis_tready_i    (1'b1),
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
  // Reference bookkeeping
  // ===========================================================================

  // masks handed off per entry, entries held by a B or F window, windows
  // launched and waiting for their final result
  logic [Entries-1:0] lo_written_q;
  logic [Entries-1:0] hi_written_q;
  logic [Entries-1:0] held_q;
  logic [Entries-1:0] waiting_q;
  logic               write_lo;
  logic               write_hi;
  logic [   WinW-1:0] lo_target;
  logic [   WinW-1:0] hi_target;
  logic               final_other;

  assign write_lo = final_valid && final_result.info.kind == WinA && final_result.info.hi_target_en;
  assign write_hi = final_valid && final_result.info.kind == WinA && final_result.info.lo_target_en;
  assign lo_target = final_result.info.hi_target;
  assign hi_target = final_result.info.lo_target;
  assign final_other = final_valid && final_result.info.kind != WinA;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lo_written_q <= '0;
      hi_written_q <= '0;
      held_q       <= '0;
      waiting_q    <= '0;
    end else begin
      for (int w = 0; w < Entries; w++) begin
        if (clear_valid && clear_win == WinW'(w)) begin
          lo_written_q[w] <= 1'b0;
          hi_written_q[w] <= 1'b0;
          held_q[w]       <= 1'b1;
        end
        if (final_other && final_win == WinW'(w)) held_q[w] <= 1'b0;
        if (write_lo && lo_target == WinW'(w)) lo_written_q[w] <= 1'b1;
        if (write_hi && hi_target == WinW'(w)) hi_written_q[w] <= 1'b1;
        if (launch_valid && launch.win == WinW'(w)) waiting_q[w] <= 1'b1;
        if (final_valid && final_win == WinW'(w)) waiting_q[w] <= 1'b0;
      end
    end
  end

  // copies still running and not withdrawn, per engine
  logic [NumEngines-1:0] copy_live_q;
  logic [      WinW-1:0] copy_win_q  [NumEngines];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      copy_live_q <= '0;
      for (int e = 0; e < NumEngines; e++) copy_win_q[e] <= '0;
    end else begin
      for (int e = 0; e < NumEngines; e++) begin
        if (result_valid[e] || abort[e]) copy_live_q[e] <= 1'b0;
        if (dispatch_valid[e]) begin
          copy_live_q[e] <= 1'b1;
          copy_win_q[e]  <= dispatch.win;
        end
      end
    end
  end

  function automatic logic [NumEngines-1:0] copy_live_on(logic [WinW-1:0] win);
    logic [NumEngines-1:0] live;
    for (int e = 0; e < NumEngines; e++) live[e] = copy_live_q[e] && copy_win_q[e] == win;
    return live;
  endfunction

  // deadline of every launched window, and copies whose result the checker
  // must take: dispatched, not withdrawn and not yet reported
  logic [    CycleW-1:0] launch_deadline_q[Entries];
  logic [NumEngines-1:0] counted_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < Entries; w++) launch_deadline_q[w] <= '0;
      counted_q <= '0;
    end else begin
      if (launch_valid) launch_deadline_q[launch.win] <= launch.deadline;
      for (int e = 0; e < NumEngines; e++) begin
        if (result_valid[e]) counted_q[e] <= 1'b0;
        if (drop_valid && drop_engine == Cfg.ENG_W'(e)) counted_q[e] <= 1'b0;
        if (dispatch_valid[e]) counted_q[e] <= 1'b1;
      end
    end
  end

  logic [Entries-1:0] on_time;
  logic [NumEngines-1:0] taken_ok;
  logic [NumEngines-1:0] once_ok;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      taken_ok[e] = !(result_valid[e] && counted_q[e]) || u_checker.accept[e];
      once_ok[e]  = !u_checker.accept[e] || !u_checker.reported_q[result[e].win][e];
    end
  end

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      on_time[w] = !waiting_q[w] ||
          $signed(cycle - launch_deadline_q[w]) <= $signed(CycleW'(FinalLag));
    end
  end

  // Full-width copies of the scheduler's table times. Deadlines are kept in
  // TimeW bits and latest dispatch cycles too, and are rebuilt against the
  // cycle counter where they are read.
  localparam int unsigned TimeW = LatencyW + 2;

  logic [CycleW-1:0] deadline_full_q[Entries];
  logic [CycleW-1:0] latest_full_q  [Entries];

  function automatic logic [CycleW-1:0] widen(logic [TimeW-1:0] time_low, logic [CycleW-1:0] now);
    logic [TimeW-1:0] ahead;
    ahead = time_low - now[TimeW-1:0];
    return now + {{(CycleW - TimeW) {ahead[TimeW-1]}}, ahead};
  endfunction

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Entries; w++) begin
      if (u_scheduler.u_table.write_a[w] || u_scheduler.u_table.write_b[w] || u_scheduler.u_table.write_f[w] ||
          u_scheduler.u_table.write_epoch[w]) begin
        deadline_full_q[w] <= u_scheduler.u_table.write_a[w] ? u_scheduler.deadline_a :
            u_scheduler.pending_deadline;
      end
    end
    if (u_scheduler.u_qualify.done_stage_q.valid) begin
      latest_full_q[u_scheduler.u_qualify.done_stage_q.win] <=
          deadline_full_q[u_scheduler.u_qualify.done_stage_q.win] -
          CycleW'(u_scheduler.u_qualify.need_total_q) - CycleW'(u_scheduler.u_qualify.wait_o);
    end
  end

  logic [Entries-1:0] deadline_low_ok;
  logic [Entries-1:0] latest_low_ok;

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      deadline_low_ok[w] = !(u_scheduler.u_table.state_q[w] inside {3'd3, 3'd4, 3'd5, 3'd6}) ||
          widen(u_scheduler.u_table.entry_q[w].deadline, cycle) == deadline_full_q[w];
      latest_low_ok[w] = u_scheduler.u_table.state_q[w] != 3'd4 ||
          widen(u_scheduler.u_qualify.latest_q[w], cycle) == latest_full_q[w];
    end
  end

  // expected release cycles of the epochs still to be reserved, in order
  localparam int unsigned CloseDepth = 4;

  logic [CloseDepth-1:0][CycleW-1:0] close_due_q;
  logic [CloseDepth-1:0]             close_end_q;
  logic [           2:0]             close_count_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      close_due_q   <= '0;
      close_end_q   <= '0;
      close_count_q <= '0;
    end else begin
      if (epoch_valid) begin
        for (int k = 0; k < CloseDepth - 1; k++) begin
          close_due_q[k] <= close_due_q[k+1];
          close_end_q[k] <= close_end_q[k+1];
        end
      end
      if (evt_fixes_close) begin
        close_due_q[close_count_q-3'(epoch_valid)] <= evt_cycle + CycleW'(Latency);
        close_end_q[close_count_q-3'(epoch_valid)] <= evt_end != 2'd0;
      end
      close_count_q <= close_count_q + 3'(evt_fixes_close) - 3'(epoch_valid);
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  always @* begin
`ifndef SBQ_CONTROL_DEEP
    if (first_q) assume (!rst_ni);
    if (!first_q) assume (rst_ni);
`endif
    if (evt_go) begin
      // ingest admission: table entries, a release entry, the packet length
      assume (win_free && rel_free && gap_q >= 2'd1);
      assume (evt_end != 2'd3);
      if (!active_q) assume (evt_end == 2'd0 && cfg_c != '0 && cfg_u != '0);
      // release spacing, R_MAX = 14 beats at D_MAX 3
      if (evt_fixes_close && closed_once_q) begin
        assume (evt_cycle - last_close_q >= CycleW'(Cfg.R_MAX));
      end
    end
    assume (close_count_q < 3'(CloseDepth));
  end

`ifdef SBQ_CONTROL_DEEP
  // The deep run follows one experiment of C = U = 1 to the release of
  // epoch 1, which holds B_0 and A_1. Rounds 0 to 3 come at the first cycle
  // the admission rules allow, engines are scrubbed at once and finish in the
  // cycle after their dispatch with equal empty results, and the round buffer
  // port is always ready. The path is driven by constants rather than
  // assumed, so the run has one trace and no free value in any frame.
  logic [2:0] events_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) events_q <= '0;
    else if (evt_go && events_q != 3'd7) events_q <= events_q + 3'd1;
  end

  assign evt_go = !first_q && events_q < 3'd4 && win_free && rel_free && gap_q >= 2'd1 &&
      !(active_q && phase_q == phase_last_q && closed_once_q &&
        cycle - CycleW'(1) - last_close_q < CycleW'(Cfg.R_MAX));
  assign evt_end = 2'd0;
  assign evt_lag = '0;
  assign evt_count_x = '0;
  assign evt_count_z = '0;
  assign evt_stamp = '0;
  assign cfg_c = 2'd1;
  assign cfg_u = 2'd1;
  assign cfg_init_basis = 1'b0;
  assign cfg_readout_basis = 1'b0;
`ifdef SBQ_CONTROL_PHEN
  assign cfg_graph = 1'b0;
`else
  assign cfg_graph = 1'b1;
`endif
  assign cfg_bank = 1'b1;
  assign rd_req_ready = 2'b11;
  assign scrubbed = 2'b11;
`ifdef SBQ_CONTROL_HANG
  // engines that never finish, so every copy is aborted at its deadline
  assign finish = 2'b00;
`else
  assign finish = 2'b11;
`endif
  assign overflow     = 1'b0;
  assign grow_sig     = '0;
  assign fuse_check   = '0;
  assign peel_sig     = '0;
  assign data_mask    = '0;
  assign cross_lo     = '0;
  assign cross_hi     = '0;
  assign copy_differs = 1'b0;

  // events of the path seen so far
  typedef enum int unsigned {
    SeenADispatch,
    SeenAFinal,
    SeenBDispatch,
    SeenBFinal,
    SeenRelease0,
    SeenAbort,
    SeenOtherStream,
    SeenPassedOver,
    SeenCount
  } seen_e;

  logic [SeenCount-1:0] seen;
  logic [SeenCount-1:0] seen_q;
  logic [SeenCount-1:0] seen_needed;
  logic                 release_0;
  logic                 release_1;

  assign release_0 = strobe && u_release.epoch_q[u_release.fire_rel].epoch == '0;
  assign release_1 = strobe && u_release.epoch_q[u_release.fire_rel].epoch == EpochW'(1);

  always_comb begin
    seen                  = '0;
    seen[SeenADispatch]   = dispatch_valid != '0 && dispatch.kind == WinA;
    seen[SeenAFinal]      = final_valid && final_result.info.kind == WinA;
    seen[SeenBDispatch]   = dispatch_valid != '0 && dispatch.kind == WinB;
    seen[SeenBFinal]      = final_valid && final_result.info.kind == WinB;
    seen[SeenRelease0]    = release_0;
    seen[SeenAbort]       = abort != '0;
    seen[SeenOtherStream] = dispatch_valid != '0 && slab_busy[!dispatch.basis];
    seen[SeenPassedOver]  = |(u_scheduler.u_pick.ready_i & u_scheduler.u_pick.held);
    seen_needed           = '1;
`ifndef SBQ_CONTROL_HANG
    seen_needed[SeenAbort] = 1'b0;
`endif
`ifdef SBQ_CONTROL_PHEN
    seen_needed[SeenOtherStream] = 1'b0;
    seen_needed[SeenPassedOver]  = 1'b0;
`endif
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) seen_q <= '0;
    else seen_q <= seen_q | seen;
  end
`else
  assign evt_go            = evt_go_i;
  assign evt_end           = evt_end_i;
  assign evt_lag           = evt_lag_i;
  assign evt_count_x       = evt_count_x_i;
  assign evt_count_z       = evt_count_z_i;
  assign evt_stamp         = evt_stamp_i;
  assign cfg_c             = cfg_c_i;
  assign cfg_u             = cfg_u_i;
  assign cfg_init_basis    = cfg_init_basis_i;
  assign cfg_readout_basis = cfg_readout_basis_i;
  assign cfg_graph         = cfg_graph_i;
  assign cfg_bank          = cfg_bank_i;
  assign rd_req_ready      = rd_req_ready_i;
  assign scrubbed          = scrubbed_i;
  assign finish            = finish_i;
  assign overflow          = overflow_i;
  assign grow_sig          = grow_sig_i;
  assign fuse_check        = fuse_check_i;
  assign peel_sig          = peel_sig_i;
  assign data_mask         = data_mask_i;
  assign cross_lo          = cross_lo_i;
  assign cross_hi          = cross_hi_i;
  assign copy_differs      = copy_differs_i;
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(posedge clk_i) begin
    if (rst_n && !first_q) begin
      // B waits for both crossing masks, F after an A window for the lower one
      if (launch_valid && launch.kind == WinB) begin
        b_after_both : assert (lo_written_q[launch.win] && hi_written_q[launch.win]);
      end
      if (launch_valid && launch.kind == WinF && launch.first_round != '0) begin
        f_after_lower : assert (lo_written_q[launch.win]);
      end
      if (dispatch_valid != '0 && dispatch.kind == WinB) begin
        b_dispatch_after_both : assert (lo_written_q[dispatch.win] && hi_written_q[dispatch.win]);
      end

      // every handed-off mask lands once in a held B or F slot
      if (write_lo) begin
        lo_mask_once :
        assert ((held_q[lo_target] && !lo_written_q[lo_target]) ||
                               (clear_valid && clear_win == lo_target));
      end
      if (write_hi) begin
        hi_mask_once :
        assert ((held_q[hi_target] && !hi_written_q[hi_target]) ||
                               (clear_valid && clear_win == hi_target));
      end

      // the checker takes every counted copy's result, and only once
      result_taken : assert (&taken_ok);
      result_once : assert (&once_ok);

      // a circuit-level request never meets a running slab stream on its
      // port, and a circuit-level window in issue never waits on a port that
      // a slab stream holds
      if (dispatch.graph == GraphCircuit) begin
        slab_take_free : assert ((rd_req_valid & rd_req_ready & ~slab_ready) == '0);
      end
      if (u_scheduler.u_issue.issue_state_q == 2'd2 && u_scheduler.u_issue.issue_circuit_q) begin
        issue_port_unheld :
        assert (!u_scheduler.u_issue.fired_circuit_q[u_scheduler.u_issue.issue_basis] &&
                !u_scheduler.u_issue.slab_busy_q[u_scheduler.u_issue.issue_basis]);
      end

      // table times in TimeW bits equal their full values where they are read
      deadline_low : assert (&deadline_low_ok);
      latest_low : assert (&latest_low_ok);

      // every launched window has its final result by its deadline and a lag
      final_in_time : assert (&on_time);

      // one final result per launch, after every live copy has reported
      if (final_valid) begin
        final_once : assert (waiting_q[final_win]);
        final_after_copies : assert (copy_live_on(final_win) == '0);
      end

      // each epoch is reserved once, for L after its closing beat
      if (epoch_valid) begin
        epoch_once : assert (close_count_q != '0);
        epoch_at_latency : assert (epoch.release_cycle == close_due_q[0]);
        epoch_final : assert (epoch.final_epoch == close_end_q[0]);
      end

`ifndef SBQ_CONTROL_DEEP
      // Reachability of the checked cases from the free inputs. B and F
      // dispatches and releases lie deeper and are reached by the path.
      reach_epoch_1 : cover (epoch_valid && epoch.epoch == EpochW'(1));
      reach_final_epoch : cover (epoch_valid && epoch.final_epoch && epoch.epoch != '0);
      reach_a_dispatch : cover (dispatch_valid != '0 && dispatch.kind == WinA);
      reach_a_final :
      cover (final_valid && final_result.info.kind == WinA && !final_result.flags.not_decoded);
      reach_duplicated : cover (dispatch_valid == 2'b11);
`endif
`ifdef SBQ_CONTROL_DEEP
      // The path tasks expect this check to fail. It fails only in the
      // release of epoch 1 after every event of the path.
      path_reached : assert (!(release_1 && (seen_q & seen_needed) == seen_needed));
`endif
    end
  end

endmodule
