// =============================================================================
// sbq_ingest.sv : syndrome packet parser and detection events
// =============================================================================

module sbq_ingest #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    // unit benches set it to decode flags ahead of the build constant
    parameter bit DecodeFlags = sbq_pkg::FlagsDecode,
    parameter type rb_wr_t = logic,
    parameter type round_evt_t = logic
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // syndrome stream
    input  logic                                       s_axis_tvalid_i,
    output logic                                       s_axis_tready_o,
    input  logic                 [ sbq_pkg::DataW-1:0] s_axis_tdata_i,
    input  logic                                       s_axis_tlast_i,
    input  logic                                       s_axis_tuser_i,
    // cycle counter and configuration
    input  logic                 [sbq_pkg::CycleW-1:0] cycle_i,
    input  sbq_pkg::xcfg_t                             xcfg_i,
    input  logic                                       apb_fence_i,
    input  logic                                       engines_ready_i,
    // weight banks loaded for both bases, and the bank latch at round 0
    input  logic                 [                1:0] bank_loaded_i,
    output logic                                       latch_valid_o,
    output logic                                       latch_bank_o,
    output logic                                       unlatch_valid_o,
    output logic                                       unlatch_bank_o,
    // admission
    input  logic                                       rb_free_i,
    input  logic                 [     Cfg.SLOT_W-1:0] rb_slot_i,
    input  logic                                       win_free_i,
    input  logic                                       rel_freed_i,
    // release spacing
    output logic                                       spacing_query_o,
    output logic                 [sbq_pkg::CycleW-1:0] spacing_time_o,
    input  logic                                       spacing_ok_i,
    // round buffer writes
    output logic                                       rb_wr_valid_o,
    output rb_wr_t                                     rb_wr_o,
    // round events
    output logic                                       evt_valid_o,
    output round_evt_t                                 evt_o,
    // status
    output sbq_pkg::ingest_evt_t                       stat_o,
    output logic                                       active_o,
    output logic                                       holding_o
);

  import sbq_pkg::*;

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned DMax = Cfg.D_MAX;
  localparam int unsigned StageBeats = sbq_ceil64(Cfg.DQ_BITS);
  localparam int unsigned BeatW = sbq_clog2(StageBeats);
  localparam int unsigned CountW = Cfg.PLAQ_W + 1;
  localparam int unsigned PhaseW = DistW + 1;
  localparam int unsigned SquareW = 2 * DistW;
  localparam int unsigned Entries = Cfg.REL_ENTRIES;
  localparam int unsigned EntryW = sbq_clog2(Entries);
  localparam int unsigned CreditW = sbq_clog2(Entries + 1);
  localparam int unsigned LimitW = LatencyW + 1;

  localparam logic [SpacingW-1:0] ReleaseGap = SpacingW'(Cfg.REL_GAP);
  localparam logic [SpacingW-1:0] ClashSpan = SpacingW'(2 * Cfg.REL_GAP - 1);
  localparam logic [RoundW-1:0] RoundFirst = RoundW'(1);

  typedef enum logic [1:0] {
    StHeader  = 2'd0,
    StPayload = 2'd1,
    StDrop    = 2'd2
  } parse_state_e;

  // Payload beats of a packet, header excluded
  function automatic logic [BeatW:0] payload_beats(logic [DistW-1:0] d, logic closing);
    logic [SquareW-1:0] square;
    logic [  SquareW:0] bits;
    square = SquareW'(d) * SquareW'(d);
    bits   = closing ? {1'b0, square} : ({1'b0, square} - 1'b1);
    return (BeatW + 1)'((bits + (SquareW + 1)'(63)) >> 6);
  endfunction

  // The two basis fields take any value
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic config_valid(xcfg_t cfg);
    logic [LimitW-1:0] latency_min;
    latency_min = (LimitW'(cfg.budget) << 1) + LimitW'(Tail);
    return cfg.d[0] && (cfg.d >= DistW'(3)) && (cfg.d <= DistW'(DMax)) &&
           (cfg.c != '0) && (cfg.c <= DistW'(DMax)) &&
           (cfg.u != '0) && (cfg.u <= DistW'(DMax)) &&
           (cfg.w_space != '0) && (cfg.w_time != '0) &&
           (cfg.budget >= BudgetW'(BudgetMin)) && (LimitW'(cfg.latency) >= latency_min);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [RoundW-1:0] round_after(logic [RoundW-1:0] round);
    return (round == RoundLast) ? RoundFirst : round + 1'b1;
  endfunction

  // |a - b| < REL_GAP on the wrapping cycle count
  function automatic logic clash(logic [SpacingW-1:0] a, logic [SpacingW-1:0] b);
    return (a - b + ReleaseGap - 1'b1) < ClashSpan;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  parse_state_e                  state_q;
  logic                          run_q;
  logic                          scrubbed_q;
  logic                          active_q;
  logic                          stray_q;

  // experiment, latched at round 0
  xcfg_t                         xcfg_q;
  logic         [    PhaseW-1:0] period_last_q;
  logic         [     BeatW-1:0] round_beats_last_q;
  logic         [     BeatW-1:0] close_beats_last_q;
  logic         [    RoundW-1:0] prev_round_q;
  logic         [    RoundW-1:0] next_round_q;
  logic         [    PhaseW-1:0] next_phase_q;

  // packet in flight
  logic                          pkt_first_q;
  logic                          pkt_closing_q;
  logic         [    RoundW-1:0] pkt_round_q;
  logic         [    StampW-1:0] pkt_stamp_q;
  logic         [    PhaseW-1:0] pkt_phase_q;
  logic         [     BeatW-1:0] beat_q;
  logic         [     BeatW-1:0] beats_last_q;
  logic         [    CycleW-1:0] close_cycle_q;

  // last good round
  logic         [    RoundW-1:0] good_round_q;
  logic         [Cfg.SLOT_W-1:0] good_slot_q;
  logic         [    StampW-1:0] good_stamp_q;

  // ===========================================================================
  // Beat classification
  // ===========================================================================

  logic         [    RoundW-1:0] hdr_round;
  logic                          hdr_end;
  logic         [    StampW-1:0] hdr_stamp;
  logic                          hdr_zero;
  logic                          hdr_next;
  logic                          hdr_dup;
  logic                          in_header;
  logic                          in_payload;
  logic                          payload_last;
  logic                          length_error;
  logic                          epoch_close;
  logic                          fixes_close;
  logic                          cfg_ok;
  logic                          graph_ok;
  logic                          flags_ok;
  logic                          marked;

  assign hdr_round = s_axis_tdata_i[RoundW-1:0];
  assign hdr_end = s_axis_tdata_i[RoundW];
  assign hdr_stamp = s_axis_tdata_i[DataW-1-:StampW];
  // The weight bank of a circuit-level experiment is checked in the cycle
  // after the header (see the bank latch below).
  assign graph_ok = (xcfg_i.graph == GraphPhen) || CircuitDecode;
  assign flags_ok = !xcfg_i.flags || DecodeFlags;
  assign marked = s_axis_tuser_i;

  assign hdr_zero = hdr_round == '0;
  assign hdr_next = hdr_round == next_round_q;
  assign hdr_dup = hdr_round == prev_round_q;
  assign cfg_ok = config_valid(xcfg_i) && graph_ok && flags_ok;

  assign in_header = state_q == StHeader;
  assign in_payload = state_q == StPayload;
  assign payload_last = beat_q == beats_last_q;
  assign length_error = (s_axis_tlast_i != payload_last) || marked;
  assign epoch_close = pkt_phase_q == period_last_q;

  // Beats that fix a T_close: an abort of the running experiment, the tlast of
  // an epoch-closing round and the tlast of the closing packet. A beat
  // without the marker at a header position fixes none.
  always_comb begin
    fixes_close = 1'b0;
    if (active_q && in_header && marked) begin
      fixes_close = hdr_zero || !hdr_next || s_axis_tlast_i;
    end else if (active_q && in_payload) begin
      fixes_close = length_error || (s_axis_tlast_i && (pkt_closing_q || epoch_close));
    end
  end

  // ===========================================================================
  // Release spacing
  // ===========================================================================

  // The release timer learns of a release only when the scheduler reserves its
  // entry, long after T_close, so ingest keeps its own releases until they
  // start and checks a new one against them as well.
  logic [        1:0]               answer_valid_q;
  logic [ CycleW-1:0]               target_q;
  logic [ CycleW-1:0]               target_now_q;
  logic                             own_ok_q;
  logic [Entries-1:0]               own_valid_q;
  logic [Entries-1:0][  CycleW-1:0] own_start_q;
  logic [Entries-1:0]               own_clash;
  logic [Entries-1:0]               own_started;
  logic [Entries-1:0][SpacingW-1:0] since_start;
  logic [ EntryW-1:0]               own_free_index;
  logic                             own_full;
  logic                             spacing_ok;

  // The query time is registered from the previous cycle's count, so that
  // the add does not chain into the release timer's compare.
  logic [ CycleW-1:0]               spacing_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) spacing_time_q <= '0;
    else spacing_time_q <= cycle_i + CycleW'(SpacingLead + 1) + CycleW'(xcfg_q.latency);
  end

  assign spacing_query_o = run_q;
  assign spacing_time_o  = spacing_time_q;

  for (genvar e = 0; e < Entries; e++) begin : g_own
    assign own_clash[e] = own_valid_q[e] && clash(
        own_start_q[e][SpacingW-1:0], target_q[SpacingW-1:0]
    );
    assign own_started[e] = own_valid_q[e] && !since_start[e][SpacingW-1];
    assign since_start[e] = cycle_i[SpacingW-1:0] - own_start_q[e][SpacingW-1:0];
  end

  always_comb begin
    own_free_index = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!own_valid_q[e]) own_free_index = EntryW'(e);
    end
  end

  assign own_full   = &own_valid_q;
  assign spacing_ok = answer_valid_q[1] && spacing_ok_i && own_ok_q && !own_full;

  // ===========================================================================
  // Release entry credit
  // ===========================================================================

  // A credit is a release entry that is free and not promised to a closing
  // beat already accepted. The release timer's free flag is a cycle old and
  // does not see closing beats on their way to the scheduler, so closing
  // beats are admitted on this count instead.
  logic [CreditW-1:0] credit_q;
  logic               credit_ok;
  logic               credit_take;

  assign credit_ok = credit_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) credit_q <= CreditW'(Entries);
    else credit_q <= credit_q - CreditW'(credit_take) + CreditW'(rel_freed_i);
  end

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic unpack_busy;
  logic close_ok;
  logic header_hold;
  logic close_hold;
  logic fire;
  logic evt_valid_q;

  // While a closing beat would be held or the register file is fenced, a
  // header is judged from its registered copy, which keeps the header compare
  // off the tready path. Such a header waits one extra cycle.
  logic hdr_held_q;
  logic hdr_close_q;
  logic hdr_zero_q;
  logic header_quick;
  logic header_judge_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_held_q  <= 1'b0;
      hdr_close_q <= 1'b0;
      hdr_zero_q  <= 1'b0;
    end else begin
      hdr_held_q  <= in_header && s_axis_tvalid_i && !s_axis_tready_o;
      hdr_close_q <= fixes_close;
      hdr_zero_q  <= hdr_zero && marked;
    end
  end

  assign close_ok = spacing_ok && credit_ok;
  assign header_quick = close_ok && !apb_fence_i;
  assign header_judge_hold = !header_quick && (!hdr_held_q || (hdr_close_q && !close_ok) ||
                                               (hdr_zero_q && apb_fence_i));

  assign header_hold = in_header && (unpack_busy || evt_valid_q || !rb_free_i || !win_free_i ||
                                     header_judge_hold);
  assign close_hold = !in_header && fixes_close && !close_ok;

  assign s_axis_tready_o = run_q && scrubbed_q && !header_hold && !close_hold;
  assign fire = s_axis_tvalid_i && s_axis_tready_o;
  assign credit_take = fire && fixes_close;

  // The held flag is a status bit, so it is registered to keep the beat
  // compare off a second port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) holding_o <= 1'b0;
    else holding_o <= run_q && s_axis_tvalid_i && !s_axis_tready_o;
  end

  assign active_o = active_q;

  // ===========================================================================
  // Packet decisions
  // ===========================================================================

  logic                    hdr_fire;
  logic                    stray_fire;
  logic                    bank_reject;
  logic                    pay_fire;
  logic                    drop_fire;
  logic                    hdr_accept_round;
  logic                    hdr_accept_first;
  logic                    pay_good;
  logic                    launch;
  logic                    abort;
  ingest_evt_t             stat_d;
  logic        [BeatW-1:0] first_beats_last;

  assign first_beats_last = BeatW'(payload_beats(xcfg_i.d, 1'b0) - 1'b1);

  assign hdr_fire         = fire && in_header && marked;
  assign stray_fire       = fire && in_header && !marked;
  assign pay_fire         = fire && in_payload && !bank_reject;
  assign drop_fire        = fire && (state_q == StDrop);

  assign hdr_accept_round = active_q && !hdr_zero && hdr_next && !s_axis_tlast_i;
  assign hdr_accept_first = hdr_zero && !hdr_end && cfg_ok && !s_axis_tlast_i;
  assign pay_good         = pay_fire && !length_error && s_axis_tlast_i;
  assign launch           = pay_good;

  always_comb begin
    stat_d = '0;
    abort  = 1'b0;
    if (bank_reject) stat_d.reject = 1'b1;
    if (stray_fire && !stray_q) stat_d.drop = 1'b1;
    if (hdr_fire) begin
      if (active_q) begin
        if (hdr_zero) stat_d.abort_restart = 1'b1;
        else if (!hdr_next && hdr_dup) stat_d.abort_dup = 1'b1;
        else if (!hdr_next) stat_d.abort_gap = 1'b1;
        else if (s_axis_tlast_i) stat_d.abort_length = 1'b1;
        abort = hdr_zero || !hdr_next || s_axis_tlast_i;
      end else if (!hdr_zero) begin
        stat_d.drop = 1'b1;
      end
      if (hdr_zero) begin
        if (hdr_end) stat_d.drop = 1'b1;
        else if (!cfg_ok) stat_d.reject = 1'b1;
        else if (s_axis_tlast_i) stat_d.drop = 1'b1;
      end
    end
    if (pay_fire) begin
      if (length_error && pkt_first_q) begin
        stat_d.drop = 1'b1;
      end else if (length_error) begin
        stat_d.abort_length = 1'b1;
        abort               = 1'b1;
      end else if (s_axis_tlast_i && pkt_first_q) begin
        stat_d.start = 1'b1;
      end else if (s_axis_tlast_i && pkt_closing_q) begin
        stat_d.closing = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Weight bank latch
  // ===========================================================================

  // The bank of a circuit-level round 0 is checked, latched and counted in
  // the cycle after its header, from flops only, so that no path runs from
  // the stream into the register file's error flop. An unloaded bank
  // rejects the round 0 then, and the packet is dropped from that cycle.
  // The bank is given back when the packet fails its length check, because
  // no experiment then starts.
  logic bank_pending_q;
  logic bank_loaded;
  logic bank_latch;
  logic pkt_latched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bank_pending_q <= 1'b0;
    else bank_pending_q <= hdr_fire && hdr_accept_first && (xcfg_i.graph == GraphCircuit);
  end

  assign bank_loaded = bank_loaded_i[xcfg_q.weight_bank];
  assign bank_latch = bank_pending_q && bank_loaded;
  assign bank_reject = bank_pending_q && !bank_loaded;

  assign latch_valid_o = bank_latch;
  assign latch_bank_o = xcfg_q.weight_bank;
  assign unlatch_valid_o = pay_fire && pkt_first_q && length_error && (pkt_latched_q || bank_latch);
  assign unlatch_bank_o = xcfg_q.weight_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pkt_latched_q <= 1'b0;
    else if (hdr_fire || (pay_fire && (s_axis_tlast_i || length_error))) pkt_latched_q <= 1'b0;
    else if (bank_latch) pkt_latched_q <= 1'b1;
  end

  // ===========================================================================
  // Parser and experiment state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= StHeader;
      run_q              <= 1'b0;
      scrubbed_q         <= 1'b0;
      active_q           <= 1'b0;
      stray_q            <= 1'b0;
      xcfg_q             <= '0;
      period_last_q      <= '0;
      round_beats_last_q <= '0;
      close_beats_last_q <= '0;
      prev_round_q       <= '0;
      next_round_q       <= '0;
      next_phase_q       <= '0;
      pkt_first_q        <= 1'b0;
      pkt_closing_q      <= 1'b0;
      pkt_round_q        <= '0;
      pkt_stamp_q        <= '0;
      pkt_phase_q        <= '0;
      beat_q             <= '0;
      beats_last_q       <= '0;
      close_cycle_q      <= '0;
    end else begin
      run_q <= 1'b1;
      if (engines_ready_i) scrubbed_q <= 1'b1;

      // a run of unmarked beats at a header position ends after its tlast
      if (stray_fire) stray_q <= !s_axis_tlast_i;
      else if (hdr_fire) stray_q <= 1'b0;

      // header
      if (hdr_fire) begin
        beat_q      <= '0;
        pkt_round_q <= hdr_round;
        pkt_stamp_q <= hdr_stamp;
        if (abort) active_q <= 1'b0;
        if (hdr_zero) begin
          xcfg_q             <= xcfg_i;
          period_last_q      <= PhaseW'(xcfg_i.c) + PhaseW'(xcfg_i.u) - 1'b1;
          round_beats_last_q <= first_beats_last;
          close_beats_last_q <= BeatW'(payload_beats(xcfg_i.d, 1'b1) - 1'b1);
        end
        if (hdr_accept_round) begin
          state_q       <= StPayload;
          pkt_first_q   <= 1'b0;
          pkt_closing_q <= hdr_end;
          pkt_phase_q   <= next_phase_q;
          beats_last_q  <= hdr_end ? close_beats_last_q : round_beats_last_q;
        end else if (hdr_accept_first) begin
          state_q       <= StPayload;
          pkt_first_q   <= 1'b1;
          pkt_closing_q <= 1'b0;
          pkt_phase_q   <= '0;
          beats_last_q  <= first_beats_last;
        end else if (!s_axis_tlast_i) begin
          state_q <= StDrop;
        end
      end

      // payload
      if (pay_fire) begin
        beat_q <= beat_q + 1'b1;
        if (abort) active_q <= 1'b0;
        if (s_axis_tlast_i) state_q <= StHeader;
        else if (length_error) state_q <= StDrop;
      end
      if (pay_good) begin
        close_cycle_q <= cycle_i;
        if (pkt_closing_q) begin
          active_q <= 1'b0;
        end else begin
          active_q     <= 1'b1;
          prev_round_q <= pkt_round_q;
          next_round_q <= round_after(pkt_round_q);
          next_phase_q <= epoch_close ? '0 : pkt_phase_q + 1'b1;
        end
      end

      // drop, or a round 0 rejected for its bank
      if (drop_fire && s_axis_tlast_i) state_q <= StHeader;
      if (bank_reject) state_q <= (fire && s_axis_tlast_i) ? StHeader : StDrop;
    end
  end

  // ===========================================================================
  // Spacing pipeline and own releases
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= '0;
      target_q       <= '0;
      target_now_q   <= '0;
      own_ok_q       <= 1'b0;
      own_valid_q    <= '0;
      own_start_q    <= '0;
    end else begin
      answer_valid_q <= {answer_valid_q[0], run_q};
      target_q       <= spacing_time_o;
      target_now_q   <= target_q;
      own_ok_q       <= own_clash == '0;
      for (int e = 0; e < Entries; e++) begin
        if (own_started[e]) own_valid_q[e] <= 1'b0;
      end
      if (credit_take) begin
        own_valid_q[own_free_index] <= 1'b1;
        own_start_q[own_free_index] <= target_now_q;
      end
    end
  end

  // ===========================================================================
  // Unpack
  // ===========================================================================

  logic              unpack_done;
  logic [CountW-1:0] count_x;
  logic [CountW-1:0] count_z;

  sbq_ingest_unpack #(
      .Cfg    (Cfg),
      .rb_wr_t(rb_wr_t)
  ) u_unpack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (pay_fire),
      .beat_index_i   (beat_q),
      .beat_data_i    (s_axis_tdata_i),
      .start_i        (launch),
      .first_i        (pkt_first_q),
      .closing_i      (pkt_closing_q),
      .cover3_i       (pkt_phase_q >= PhaseW'(xcfg_q.c)),
      .d_i            (xcfg_q.d),
      .init_basis_i   (xcfg_q.init_basis),
      .readout_basis_i(xcfg_q.readout_basis),
      .rb_wr_valid_o  (rb_wr_valid_o),
      .rb_wr_o        (rb_wr_o),
      .busy_o         (unpack_busy),
      .done_o         (unpack_done),
      .count_x_o      (count_x),
      .count_z_o      (count_z)
  );

  // ===========================================================================
  // Round events and status
  // ===========================================================================

  round_evt_t  evt_q;
  round_evt_t  evt_d;
  ingest_evt_t stat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q  <= 1'b0;
      stat_q       <= '0;
      good_round_q <= '0;
      good_slot_q  <= '0;
      good_stamp_q <= '0;
    end else begin
      evt_valid_q <= unpack_done || abort;
      stat_q      <= stat_d;
      if (unpack_done && !pkt_closing_q) begin
        good_round_q <= pkt_round_q;
        good_slot_q  <= rb_slot_i;
        good_stamp_q <= pkt_stamp_q;
      end
    end
  end

  always_comb begin
    evt_d      = '0;
    evt_d.xcfg = xcfg_q;
    if (unpack_done) begin
      evt_d.kind    = pkt_closing_q ? EvtClosing : EvtRound;
      evt_d.first   = pkt_first_q;
      evt_d.round   = pkt_round_q;
      evt_d.slot    = rb_slot_i;
      evt_d.cycle   = close_cycle_q;
      evt_d.stamp   = pkt_stamp_q;
      evt_d.count_x = count_x;
      evt_d.count_z = count_z;
    end else begin
      evt_d.kind  = EvtAbort;
      evt_d.round = good_round_q;
      evt_d.slot  = good_slot_q;
      evt_d.cycle = cycle_i;
      evt_d.stamp = good_stamp_q;
    end
  end

  // Event payload is qualified by evt_valid_q
  always_ff @(posedge clk_i) begin
    if (unpack_done || abort) evt_q <= evt_d;
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o       = evt_q;
  assign stat_o      = stat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The reset qualifies the checks only
  /* verilator lint_off SYNCASYNCNET */

  // Checks start at the first clock edge inside a reset, because the
  // simulator's random initial state can show a clock edge at time zero.
  /* verilator lint_off PROCASSINIT */
  bit checks_on = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) checks_on <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  logic checks_off;
  assign checks_off = !rst_ni || !checks_on;

  logic [DataW+1:0] beat;
  logic             beat_held;
  logic [      3:0] abort_stats;
  assign beat = {s_axis_tuser_i, s_axis_tlast_i, s_axis_tdata_i};
  assign beat_held = s_axis_tvalid_i && !s_axis_tready_o;
  assign abort_stats = {
    stat_q.abort_gap, stat_q.abort_dup, stat_q.abort_length, stat_q.abort_restart
  };

  // A held beat stays offered unchanged. Written with a register so that
  // the formal flow reads it as one expression.
  logic [DataW+1:0] beat_prev_q;
  logic             beat_held_q;
  always_ff @(posedge clk_i) begin
    beat_prev_q <= beat;
    beat_held_q <= beat_held && rst_ni;
  end

  a_axis_hold :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   beat_held_q |-> s_axis_tvalid_i && beat == beat_prev_q);

  a_close_spacing :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   fire && fixes_close |-> answer_valid_q[1] && spacing_ok_i && own_ok_q);

  a_close_credit :
  assert property (@(posedge clk_i) disable iff (checks_off) credit_take |-> credit_ok);

  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (checks_off) credit_q <= CreditW'(Entries));

  a_credit_return :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   rel_freed_i |-> credit_q != CreditW'(Entries));

  a_close_apart :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   fire && fixes_close |=> !(fire && fixes_close));

  a_header_idle :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   hdr_fire |-> !unpack_busy && !evt_valid_q);

  a_event_order :
  assert property (@(posedge clk_i) disable iff (checks_off) !(unpack_done && abort));

  a_event_alone :
  assert property (@(posedge clk_i) disable iff (checks_off) !(evt_valid_q && rb_wr_valid_o));

  a_one_abort :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(abort_stats));

  // the bank of a round 0 is judged in the first cycle of its payload
  a_bank_in_first_packet :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   bank_pending_q |-> in_payload && pkt_first_q && !active_q);

  a_bank_circuit_only :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   bank_pending_q |-> CircuitDecode && xcfg_q.graph == GraphCircuit);

  a_stray_alone :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   stray_fire |-> !fixes_close && !abort && !launch && stat_d.drop == !stray_q);

  a_ready_after_scrub :
  assert property (@(posedge clk_i) disable iff (checks_off) s_axis_tready_o |-> scrubbed_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
