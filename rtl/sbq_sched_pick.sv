// =============================================================================
// sbq_sched_pick.sv : pick start, earliest deadline and engine choice
// =============================================================================

`include "sbq_assert.svh"

module sbq_sched_pick
  import sbq_pkg::*;
#(
    parameter  sbq_cfg_t    Cfg        = SbqCfgDefault,
    localparam int unsigned NumEngines = Cfg.NUM_ENGINES,
    localparam int unsigned Entries    = Cfg.WIN_ENTRIES,
    localparam int unsigned WinW       = Cfg.WIN_W,
    localparam int unsigned EngW       = Cfg.ENG_W,
    localparam int unsigned TimeW      = LatencyW + 2,
    localparam int unsigned PartnerW   = NumEngines * NumEngines
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [     TimeW-1:0]            cycle_i,
    // candidates
    input  logic [   Entries-1:0]            ready_i,
    input  logic [   Entries-1:0]            expired_i,
    input  logic [   Entries-1:0]            hopeless_i,
    input  logic [   Entries-1:0]            late_i,
    input  logic [   Entries-1:0]            urgent_i,
    input  logic [   Entries-1:0]            patient_i,
    input  logic                             qualify_busy_i,
    input  logic                             undecoded_i,
    input  logic [      WinW-1:0]            undecoded_win_i,
    input  logic [   Entries-1:0][TimeW-1:0] deadline_i,
    input  logic [   Entries-1:0]            basis_z_i,
    // ports held by slab streams
    input  logic [           1:0]            held_i,
    input  logic [   Entries-1:0]            circuit_i,
    input  logic [   Entries-1:0]            behind_i,
    input  logic [   Entries-1:0][ EngW-1:0] first_engine_i,
    // engines
    input  logic [NumEngines-1:0]            avail_i,
    input  logic [NumEngines-1:0]            soon_i,
    input  logic [  PartnerW-1:0]            partners_i,
    // issue
    input  logic                             issue_idle_i,
    input  logic                             issue_cancel_i,
    // result
    output logic                             port_o,
    output logic [      WinW-1:0]            port_win_o,
    output logic                             issue_o,
    output logic                             preempt_o,
    output logic [   Entries-1:0]            in_pick_o,
    output logic [   Entries-1:0]            blind_o,
    output logic [   Entries-1:0]            onehot_o,
    output logic [      WinW-1:0]            win_o,
    output logic [     TimeW-1:0]            deadline_o,
    output logic                             basis_z_o,
    output logic [NumEngines-1:0]            copies_o,
    output logic [      EngW-1:0]            primary_o,
    output logic [NumEngines-1:0][      1:0] rank_o
);

  // deadline, then the basis as tie-break (X first)
  localparam int unsigned KeyW = TimeW + 1;
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned EngCountW = $clog2(NumEngines + 1);
  localparam int unsigned MaxCopies = 3;

  // ===========================================================================
  // Keys
  // ===========================================================================

  // Deadlines come as their low TimeW bits. Every candidate lies less than L
  // ahead of the cycle, because a window that has run out of room is not a
  // candidate, so the tree orders candidates by the sign of the difference
  // of their deadlines.
  logic [Entries-1:0][KeyW-1:0] key;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      key[e] = {deadline_i[e], basis_z_i[e]};
    end
  end

  // ===========================================================================
  // Start
  // ===========================================================================

  logic               pick_busy_q;
  logic               pick_blind_q;
  logic [Entries-1:0] pick_cand_q;
  logic [Entries-1:0] pick_cand;
  logic               qualify_wait;
  logic               pick_start;
  logic               pick_wake;
  logic               pick_restart;
  logic               pick_go;
  logic               done_q;
  logic               found_q;
  logic               no_engine_q;
  logic               hold_q;
  logic               pick_valid;
  logic [Entries-1:0] held;

  // A circuit-level window whose port a slab stream holds is passed over,
  // so that it never keeps a window of the other basis out of the issue
  // stage. It is also passed over while a window of its basis that a hold
  // passed over before it still waits. A phenomenological window needs only
  // the defect stream of its port, which runs beside the slab stream.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      held[e] = (held_i[basis_z_i[e]] && circuit_i[e]) || behind_i[e];
    end
  end

  // The expiry flags are a cycle behind a window that becomes ready, so a
  // window already hopeless or late is kept out of the share by its own flags.
  assign pick_cand    = ready_i & ~expired_i & ~hopeless_i & ~late_i & ~held;

  // Windows in qualify are waited for, so that they share the idle engines
  // with the ready ones. An urgent candidate does not wait, so that the
  // qualify never eats into the room that PickLatency covers.
  assign qualify_wait = qualify_busy_i && !(|(pick_cand & urgent_i));
  assign pick_start   = !pick_busy_q && |pick_cand && !qualify_wait;

  // A pick that started with no idle engine starts again as soon as one is
  // idle. Its result could only withdraw a copy, and letting it run out
  // would cost a window up to a whole pick of its room.
  assign pick_wake    = pick_busy_q && pick_blind_q && |avail_i && |pick_cand;

  // A pick that started while the issue ran saw neither the window in issue
  // nor its engines. It starts again when that issue is cancelled, so the
  // returned window keeps its place in the deadline order.
  logic cancelled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancelled_q <= 1'b0;
    end else begin
      cancelled_q <= issue_cancel_i;
    end
  end

  assign pick_restart = (pick_wake && !qualify_wait) || (pick_busy_q && cancelled_q && |pick_cand);
  assign pick_go      = pick_start || pick_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_blind_q <= 1'b0;
      pick_cand_q  <= '0;
    end else if (pick_go) begin
      pick_blind_q <= avail_i == '0;
      pick_cand_q  <= pick_cand;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_busy_q <= 1'b0;
    end else if (pick_go) begin
      pick_busy_q <= 1'b1;
    end else if (done_q) begin
      pick_busy_q <= 1'b0;
    end
  end

  // The engines send a withdrawal in the cycle after a preempting result,
  // and the candidates of that pick still wait in that cycle, so none of
  // them is released not decoded before the withdrawal leaves. The next pick
  // can start in that cycle, because PickLatency counts from its start.
  logic preempt_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preempt_hold_q <= 1'b0;
    end else begin
      preempt_hold_q <= preempt_o;
    end
  end

  assign in_pick_o = (pick_busy_q || preempt_hold_q) ? pick_cand_q : '0;
  assign blind_o   = (pick_go && avail_i == '0) ? pick_cand : '0;

  // ===========================================================================
  // Tree
  // ===========================================================================

  logic            tree_done;
  logic            tree_found;
  logic [WinW-1:0] tree_index;
  logic [KeyW-1:0] tree_key;

  sbq_sched_edf #(
      .Entries(Entries),
      .KeyW   (KeyW)
  ) u_edf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (pick_go),
      .cancel_i(pick_restart),
      .valid_i (pick_cand),
      .key_i   (key),
      .done_o  (tree_done),
      .found_o (tree_found),
      .index_o (tree_index),
      .key_o   (tree_key)
  );

  // ===========================================================================
  // Snapshot of counts and engines
  // ===========================================================================

  logic [    CountW-1:0]                 ready_count_q;
  logic [ EngCountW-1:0]                 free_count_q;
  logic [ EngCountW-1:0]                 soon_count_q;
  logic [NumEngines-1:0]                 avail_q;
  logic [   Entries-1:0]                 patient_q;
  logic [NumEngines-1:0][NumEngines-1:0] partners_q;
  logic [NumEngines-1:0]                 struck_q;

  always_ff @(posedge clk_i) begin
    if (pick_go) begin
      ready_count_q <= CountW'($countones(pick_cand));
      free_count_q  <= EngCountW'($countones(avail_i));
      soon_count_q  <= EngCountW'($countones(soon_i));
      avail_q       <= avail_i;
      patient_q     <= patient_i;
      partners_q    <= partners_i;
      for (int e = 0; e < NumEngines; e++) begin
        struck_q[e] <= avail_i[e] && (partners_i[e*NumEngines+:NumEngines] != '0);
      end
    end
  end

  // ===========================================================================
  // Copies
  // ===========================================================================

  // Idle engines are shared evenly among the ready windows, up to three each,
  // and the earliest window takes the remainder. The share is found by
  // comparison because the counts are small.
  function automatic logic [1:0] share(logic [EngCountW-1:0] engines, logic [CountW-1:0] windows);
    logic [CountW+1:0] ready_wide;
    logic [CountW+1:0] free_wide;
    logic [CountW+1:0] rest;
    ready_wide = (CountW + 2)'(windows);
    free_wide  = (CountW + 2)'(engines);
    if (free_wide >= 3 * ready_wide) begin
      rest = (CountW + 2)'(MaxCopies);
    end else if (free_wide >= 2 * ready_wide) begin
      rest = free_wide - 2 * (ready_wide - 1);
    end else if (free_wide >= ready_wide) begin
      rest = free_wide - (ready_wide - 1);
    end else begin
      rest = 1;
    end
    share = (rest > (CountW + 2)'(MaxCopies)) ? 2'(MaxCopies) : rest[1:0];
  endfunction

  // Engines that have delivered their result and still scrub count toward
  // the share of a patient window. It waits for them rather than run alone
  // or withdraw another window's copy, but never for a third copy, because
  // that engine would then be missing from the next window's pair.
  logic [1:0] share_free_q;
  logic [1:0] share_coming_q;
  logic [1:0] pair_coming;
  logic       patient;
  logic [1:0] copies_count;
  logic       hold_d;

  // The counts settle in the cycle after the snapshot, well ahead of the tree.
  always_ff @(posedge clk_i) begin
    share_free_q   <= share(free_count_q, ready_count_q);
    share_coming_q <= share(free_count_q + soon_count_q, ready_count_q);
  end

  assign patient      = patient_q[tree_index] && soon_count_q != '0;
  assign copies_count = patient ? share_coming_q : share_free_q;
  assign pair_coming  = (share_coming_q > 2'd2) ? 2'd2 : share_coming_q;
  assign hold_d       = patient && EngCountW'(pair_coming) > free_count_q;

  // ===========================================================================
  // Engine choice
  // ===========================================================================

  // Free engines are taken in order from the window's first engine, so the
  // pairing follows the epoch schedule set at window creation. A free engine
  // with a partner strike goes first in a window of two or more copies, and
  // its second copy skips the partners it has mismatched while another free
  // engine remains, so that a repeated fault meets a new partner. A window of
  // one copy goes to a free engine without a partner strike where one exists,
  // because its result is not checked.
  logic [EngW-1:0] first_engine;

  assign first_engine = first_engine_i[tree_index];

  // first engine of a mask in rotation order from the window's first engine
  function automatic logic [EngW:0] first_in_rotation(logic [NumEngines-1:0] engines,
                                                      logic [EngW-1:0] start);
    logic [EngW:0] found;
    int unsigned engine;
    found = '0;
    for (int position = NumEngines - 1; position >= 0; position--) begin
      engine = 32'(start) + 32'(position);
      if (engine >= NumEngines) begin
        engine = engine - NumEngines;
      end
      if (engines[engine]) begin
        found = {1'b1, EngW'(engine)};
      end
    end
    return found;
  endfunction

  logic [        EngW:0]      lead_struck;
  logic [        EngW:0]      lead_clean;
  logic [        EngW:0]      lead_any;
  logic [        EngW:0]      lead_pick;
  logic [      EngW-1:0]      lead;
  logic [NumEngines-1:0]      rest;
  logic [NumEngines-1:0]      fresh;
  logic [        EngW:0]      second_fresh;
  logic [        EngW:0]      second_any;
  logic [        EngW:0]      second;
  logic [NumEngines-1:0]      last_rest;
  logic [        EngW:0]      third;
  logic [NumEngines-1:0]      copies_d;
  logic [      EngW-1:0]      primary_d;
  logic [NumEngines-1:0][1:0] rank_d;

  assign lead_struck  = first_in_rotation(struck_q, first_engine);
  assign lead_clean   = first_in_rotation(avail_q & ~struck_q, first_engine);
  assign lead_any     = first_in_rotation(avail_q, first_engine);
  assign lead_pick    = (copies_count >= 2'd2) ? lead_struck : lead_clean;
  assign lead         = lead_pick[EngW] ? lead_pick[EngW-1:0] : lead_any[EngW-1:0];
  assign rest         = avail_q & ~(NumEngines'(1) << lead);
  assign fresh        = rest & ~partners_q[lead];
  assign second_fresh = first_in_rotation(fresh, first_engine);
  assign second_any   = first_in_rotation(rest, first_engine);
  assign second       = second_fresh[EngW] ? second_fresh : second_any;
  assign last_rest    = rest & ~(NumEngines'(1) << second[EngW-1:0]);
  assign third        = first_in_rotation(last_rest, first_engine);

  always_comb begin
    copies_d  = '0;
    primary_d = first_engine;
    rank_d    = '0;
    if (lead_any[EngW] && copies_count != 2'd0) begin
      copies_d[lead] = 1'b1;
      primary_d      = lead;
    end
    if (second[EngW] && copies_count >= 2'd2) begin
      copies_d[second[EngW-1:0]] = 1'b1;
      rank_d[second[EngW-1:0]]   = 2'd1;
    end
    if (third[EngW] && copies_count == 2'd3) begin
      copies_d[third[EngW-1:0]] = 1'b1;
      rank_d[third[EngW-1:0]]   = 2'd2;
    end
  end

  // ===========================================================================
  // Result register
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= tree_done && !pick_restart;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tree_done) begin
      found_q     <= tree_found;
      win_o       <= tree_index;
      deadline_o  <= tree_key[KeyW-1:1];
      basis_z_o   <= tree_key[0];
      onehot_o    <= Entries'(1) << tree_index;
      no_engine_q <= (free_count_q == '0);
      hold_q      <= hold_d;
      copies_o    <= copies_d;
      primary_o   <= primary_d;
      rank_o      <= rank_d;
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  // The binary index selects the issue fields from the table, a load that
  // puts it far behind its register. The checks and the handoff port use the
  // one-hot copy instead, which keeps them short.
  always_comb begin
    port_win_o = '0;
    for (int w = 0; w < Entries; w++) begin
      if (onehot_o[w]) port_win_o = port_win_o | WinW'(w);
    end
  end

  // The window was a candidate when the pick started, and no not-decoded
  // launch takes a candidate of the pick in flight, so only a window that
  // left the ready state since is refused here.
  logic [Entries-1:0] undecoded_hold;

  assign undecoded_hold = undecoded_i ? Entries'(1) << undecoded_win_i : '0;
  assign pick_valid = done_q && found_q && |(onehot_o & ready_i & ~undecoded_hold & ~held);
  // The next pick starts while the issue of this one runs, so that a window
  // ready in that time loses no room. The issue ends within the pick unless
  // a round-buffer port stalls it, and a result that finds it busy is
  // dropped and picked again.
  assign issue_o = pick_valid && !no_engine_q && !hold_q && issue_idle_i;
  assign port_o = done_q && found_q;

  // A withdrawal for a window that has since run out of room would free an
  // engine too late to help it, so only a window still in time preempts.
  assign preempt_o = pick_valid && no_engine_q && !hold_q && !pick_wake && !(|(onehot_o & late_i));

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The one-hot and the binary result name the same entry. The proof of the
  // window order reads this invariant with SBQ_FORMAL.
`ifndef SYNTHESIS
  `define SBQ_PICK_ORDER_CHECK
`elsif SBQ_FORMAL
  `define SBQ_PICK_ORDER_CHECK
`endif

`ifdef SBQ_PICK_ORDER_CHECK
  logic order_pick_held;

  assign order_pick_held = !done_q || onehot_o == Entries'(1) << win_o;
`endif

`ifdef SBQ_FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_pick_held : assert (order_pick_held);
    end
  end
`endif

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  a_pick_held :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_pick_held);

  // Every candidate lies ahead of the cycle by less than a quarter of the
  // key range, which the deadline order in the tree needs.
  for (genvar w = 0; w < Entries; w++) begin : gen_key_assert
    logic [TimeW-1:0] distance;

    assign distance = deadline_i[w] - cycle_i;

    a_key_in_range :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
                     pick_go && pick_cand[w] |-> distance < TimeW'(1 << (TimeW - 2)));
  end

  // the deadline and basis that the tree carried are those of the entry
  a_pick_key :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    pick_valid |-> deadline_o == deadline_i[win_o] && basis_z_o == basis_z_i[win_o]);

  // a window waiting for scrubbing engines is still far from its expiry
  a_hold_in_time :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    pick_valid && hold_q |-> !late_i[win_o]);

  a_copies_free :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   done_q |-> (copies_o & ~avail_q) == '0);

  // a second copy meets a partner that the first has mismatched only when
  // no other free engine remains
  a_fresh_partner :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   tree_done && second[EngW] && copies_count >= 2'd2 && fresh != '0 |->
                   !partners_q[lead][second[EngW-1:0]]);

  // a lone copy goes to an engine with a partner strike only when every
  // free engine has one
  a_lone_clean :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   tree_done && copies_count == 2'd1 && (avail_q & ~struck_q) != '0 |->
                   !struck_q[lead]);

  a_copies_count :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    done_q && found_q && !no_engine_q && !hold_q |->
      $countones(
      copies_o
  ) >= 1 && $countones(
      copies_o
  ) <= MaxCopies);
`endif
  `undef SBQ_PICK_ORDER_CHECK

endmodule
