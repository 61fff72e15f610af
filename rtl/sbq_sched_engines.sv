// =============================================================================
// sbq_sched_engines.sv : engine copies, deadline aborts and withdrawals
// =============================================================================

`include "sbq_assert.svh"

module sbq_sched_engines
  import sbq_pkg::*;
#(
    parameter  sbq_cfg_t    Cfg        = SbqCfgDefault,
    localparam int unsigned NumEngines = Cfg.NUM_ENGINES,
    localparam int unsigned Entries    = Cfg.WIN_ENTRIES,
    localparam int unsigned WinW       = Cfg.WIN_W,
    localparam int unsigned EngW       = Cfg.ENG_W,
    localparam int unsigned TimeW      = LatencyW + 2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [     TimeW-1:0]      cycle_i,
    // dispatch of one window
    input  logic                       fire_i,
    input  logic [NumEngines-1:0]      fire_copies_i,
    input  logic [NumEngines-1:0][1:0] fire_rank_i,
    input  logic [      WinW-1:0]      fire_win_i,
    input  logic [     TimeW-1:0]      fire_deadline_i,
    // engine results, registered by the scheduler
    input  logic [NumEngines-1:0]      result_valid_i,
    input  logic [NumEngines-1:0]      retired_i,
    input  logic [NumEngines-1:0]      struck_i,
    output logic [NumEngines-1:0]      running_o,
    output logic [NumEngines-1:0]      abort_o,
    // preemption request of the pick, and an engine free for the next pick
    input  logic                       preempt_i,
    input  logic                       engine_free_i,
    // withdrawn copies
    output logic                       drop_valid_o,
    output logic [      EngW-1:0]      drop_engine_o,
    output logic [      WinW-1:0]      drop_win_o,
    output logic [   Entries-1:0]      requeue_o
);

  // ===========================================================================
  // Copy state per engine
  // ===========================================================================

  // Deadlines are kept as their low TimeW bits. A copy is dispatched within L
  // of its deadline and aborted as it passes, so the sign of its difference
  // to the cycle counter is exact in those bits.

  // Results arrive one cycle after the checker has taken them. A copy is live
  // from its dispatch until it is withdrawn or its result is seen here.
  logic [NumEngines-1:0]                 running_q;
  logic [NumEngines-1:0]                 dropped_q;
  logic [NumEngines-1:0]                 drop_last_q;
  logic [NumEngines-1:0]                 abort_sent_q;
  logic [NumEngines-1:0]                 deadline_hit_q;
  logic [NumEngines-1:0]                 retired_q;
  logic [NumEngines-1:0][      WinW-1:0] win_q;
  logic [NumEngines-1:0][     TimeW-1:0] deadline_m1_q;
  logic [NumEngines-1:0][NumEngines-1:0] younger_q;
  logic [   Entries-1:0]                 has_result_q;

  logic [NumEngines-1:0]                 live;
  logic [NumEngines-1:0]                 deadline_abort;
  logic [NumEngines-1:0]                 drop_onehot;
  logic                                  drop_fire;

  assign live           = running_q & ~dropped_q & ~result_valid_i;
  assign deadline_abort = live & deadline_hit_q & ~abort_sent_q;
  assign running_o      = running_q;
  assign abort_o        = deadline_abort | drop_onehot;

  // ===========================================================================
  // Victim for preemption
  // ===========================================================================

  // A victim is a live copy whose window has another live copy. Among them
  // the newest dispatch loses. Within one window a copy on an engine with a
  // partner strike goes before a clean one, and then the highest rank, so
  // that a window is never left with only a struck copy, whose result would
  // go out unchecked. Live copies of one window always come from one
  // dispatch.
  logic [NumEngines-1:0] shared;
  logic [NumEngines-1:0] struck_sibling;
  logic [NumEngines-1:0] victim_cand;
  logic [NumEngines-1:0] newest;
  logic                  victim_valid_q;
  logic [      EngW-1:0] victim_q;
  logic                  freeing;

  always_comb begin
    shared         = '0;
    struck_sibling = '0;
    for (int e = 0; e < NumEngines; e++) begin
      for (int j = 0; j < NumEngines; j++) begin
        if (j != e && live[j] && win_q[j] == win_q[e]) begin
          shared[e] = 1'b1;
          if (struck_i[j]) struck_sibling[e] = 1'b1;
        end
      end
    end
    victim_cand = live & shared & ~abort_sent_q;
    for (int e = 0; e < NumEngines; e++) begin
      newest[e] = victim_cand[e];
      for (int j = 0; j < NumEngines; j++) begin
        if (j != e && victim_cand[j]) begin
          if (win_q[j] == win_q[e] && struck_i[j] != struck_i[e]) begin
            if (!struck_i[e]) newest[e] = 1'b0;
          end else if (!younger_q[e][j]) begin
            newest[e] = 1'b0;
          end
        end
      end
    end
  end

  assign freeing = |(running_q & (dropped_q | abort_sent_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_valid_q <= 1'b0;
      victim_q       <= '0;
    end else begin
      victim_valid_q <= |newest;
      victim_q       <= '0;
      for (int e = NumEngines - 1; e >= 0; e--) begin
        if (newest[e]) begin
          victim_q <= EngW'(e);
        end
      end
    end
  end

  // ===========================================================================
  // Withdrawal
  // ===========================================================================

  // Retired engines go first, then one preemption while nothing else is
  // being freed. The victim is checked again against this cycle's copies and
  // strikes, because its partner may have delivered, or a verdict may have
  // struck a sibling, since it was chosen. A result in the cycle of the
  // withdrawal is taken by the checker and counts.
  //
  // The preemption request is registered, so the withdrawal leaves a cycle
  // after the pick result and the aborts come from flops only. It is dropped
  // when an engine has become free in that cycle, because the next pick
  // takes that engine instead.
  logic                  preempt_q;
  logic [NumEngines-1:0] retire_cand;
  logic [      EngW-1:0] retire_engine;
  logic                  drop_request;
  logic [      EngW-1:0] drop_engine;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preempt_q <= 1'b0;
    end else begin
      preempt_q <= preempt_i;
    end
  end

  assign retire_cand = live & retired_q;

  always_comb begin
    retire_engine = '0;
    for (int e = NumEngines - 1; e >= 0; e--) begin
      if (retire_cand[e]) begin
        retire_engine = EngW'(e);
      end
    end
  end

  always_comb begin
    if (|retire_cand) begin
      drop_request = 1'b1;
      drop_engine  = retire_engine;
    end else begin
      drop_request = preempt_q && !engine_free_i && victim_valid_q && !freeing && live[victim_q] &&
                     shared[victim_q] && !abort_sent_q[victim_q] &&
                     (struck_i[victim_q] || !struck_sibling[victim_q]);
      drop_engine = victim_q;
    end
    drop_fire   = drop_request;
    drop_onehot = '0;
    if (drop_fire) begin
      drop_onehot[drop_engine] = 1'b1;
    end
  end

  assign drop_valid_o  = drop_fire;
  assign drop_engine_o = drop_engine;
  assign drop_win_o    = win_q[drop_engine];

  // ===========================================================================
  // Copy outcomes and requeue
  // ===========================================================================

  // A copy counts when the checker took its result: not withdrawn before the
  // result cycle and not retired in it. A copy ends without a result when
  // its withdrawal met no counted result, or when a retired engine delivers
  // before its withdrawal. A window whose last copy ends so, with no counted
  // result, goes back to the queue.
  logic [NumEngines-1:0] counted;
  logic [NumEngines-1:0] ended;
  logic [   Entries-1:0] requeue;

  assign counted = result_valid_i & running_q & (~dropped_q | drop_last_q) & ~retired_q;
  assign ended   = (drop_last_q & ~(result_valid_i & ~retired_q)) |
                   (result_valid_i & running_q & ~dropped_q & retired_q);

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      logic end_here;
      logic open_here;
      logic count_here;
      end_here   = 1'b0;
      open_here  = 1'b0;
      count_here = 1'b0;
      for (int e = 0; e < NumEngines; e++) begin
        if (win_q[e] == WinW'(w)) begin
          end_here   = end_here | ended[e];
          open_here  = open_here | live[e];
          count_here = count_here | counted[e];
        end
      end
      requeue[w] = end_here && !open_here && !count_here && !has_result_q[w];
    end
  end

  assign requeue_o = requeue;

  // ===========================================================================
  // State update
  // ===========================================================================

  logic [NumEngines-1:0][TimeW-1:0] past_deadline;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      past_deadline[e] = cycle_i - deadline_m1_q[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= '0;
      dropped_q      <= '0;
      drop_last_q    <= '0;
      abort_sent_q   <= '0;
      deadline_hit_q <= '0;
      retired_q      <= '0;
      younger_q      <= '0;
      has_result_q   <= '0;
    end else begin
      retired_q   <= retired_i;
      drop_last_q <= drop_onehot;

      // results
      for (int e = 0; e < NumEngines; e++) begin
        if (result_valid_i[e]) begin
          running_q[e] <= 1'b0;
        end
        if (counted[e]) begin
          has_result_q[win_q[e]] <= 1'b1;
        end
      end

      // aborts and drops
      abort_sent_q <= abort_sent_q | deadline_abort;
      dropped_q    <= dropped_q | drop_onehot;

      // deadline compare
      for (int e = 0; e < NumEngines; e++) begin
        deadline_hit_q[e] <= !past_deadline[e][TimeW-1];
      end

      // new copies
      if (fire_i) begin
        has_result_q[fire_win_i] <= 1'b0;
        for (int e = 0; e < NumEngines; e++) begin
          if (fire_copies_i[e]) begin
            running_q[e]      <= 1'b1;
            dropped_q[e]      <= 1'b0;
            abort_sent_q[e]   <= 1'b0;
            deadline_hit_q[e] <= 1'b0;
          end
          for (int j = 0; j < NumEngines; j++) begin
            if (fire_copies_i[e] && fire_copies_i[j]) begin
              younger_q[e][j] <= fire_rank_i[e] > fire_rank_i[j];
            end else if (fire_copies_i[e]) begin
              younger_q[e][j] <= 1'b1;
            end else if (fire_copies_i[j]) begin
              younger_q[e][j] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < NumEngines; e++) begin
      if (fire_i && fire_copies_i[e]) begin
        win_q[e]         <= fire_win_i;
        deadline_m1_q[e] <= fire_deadline_i - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  for (genvar e = 0; e < NumEngines; e++) begin : gen_assert
    a_fire_idle :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      fire_i && fire_copies_i[e] |-> !running_q[e]);

    a_result_running :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
                     result_valid_i[e] |-> running_q[e]);

    // a live copy past its deadline has been aborted
    a_deadline_abort :
    assert property (@(posedge clk_i) disable iff (!sbq_checking) live[e] && $signed(
        past_deadline[e]
    ) >= 2 && !$past(
        fire_i && fire_copies_i[e]
    ) |-> abort_sent_q[e]);
  end

  a_drop_live :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    drop_valid_o |-> live[drop_engine_o] && !result_valid_i[drop_engine_o]);

  // a preemption never leaves a window with only struck copies while it
  // withdraws a clean one
  a_drop_struck_first :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    drop_valid_o && !retired_q[drop_engine_o] && !struck_i[drop_engine_o] |->
      !struck_sibling[drop_engine_o]);

  a_drop_retired_served :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    |retire_cand && !(|(retire_cand & result_valid_i)) |-> drop_valid_o);

  // a window goes out again only once every earlier copy has been withdrawn
  // or has delivered
  logic [NumEngines-1:0] live_on_fire;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      live_on_fire[e] = live[e] && win_q[e] == fire_win_i;
    end
  end

  a_fire_no_live :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) fire_i |-> live_on_fire == '0);

  // a copy either counts or ends without a result, once
  a_outcome_once :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    (counted & ended) == '0 && (ended & ~running_q) == '0);
`endif

endmodule
