// =============================================================================
// sbq_checker_verdict.sv : copy verdict, strike histories and retirement
// =============================================================================

module sbq_checker_verdict #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    localparam int unsigned NumEngines = Cfg.NUM_ENGINES,
    localparam int unsigned NumSlots = 3,
    localparam int unsigned NumPairs = 3,
    localparam int unsigned LastErrW = 17,
    localparam int unsigned PartnerW = NumEngines * NumEngines
) (
    input logic clk_i,
    input logic rst_ni,

    // Compared copies of one window
    input logic                        valid_i,
    input logic [       Cfg.ENG_W-1:0] slot_engine_i  [NumSlots],
    input logic [        NumSlots-1:0] slot_valid_i,
    input logic [        NumSlots-1:0] slot_reported_i,
    input logic [        NumSlots-1:0] slot_aborted_i,
    input logic [sbq_pkg::ErrBufW-1:0] pair_diff_i    [NumPairs],
    input logic [       Cfg.ENG_W-1:0] primary_i,

    // Registers
    input logic [NumEngines-1:0] eng_en_i,
    input logic [NumEngines-1:0] retire_i,

    // Retirement state, and a retirement taking effect at this edge
    output logic [NumEngines-1:0] retired_o,
    output logic [  PartnerW-1:0] partners_o,
    output logic                  retire_event_o,

    // Verdict
    output logic                 decoded_o,
    output logic                 duplicated_o,
    output logic                 voted_o,
    output logic                 mismatch_o,
    output logic                 requeue_o,
    output logic [Cfg.ENG_W-1:0] chosen_o,
    output logic [ LastErrW-1:0] last_err_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned EngW = Cfg.ENG_W;
  localparam int unsigned ErrEngW = 4;
  localparam int unsigned NumStages = sbq_pkg::ErrBufW;
  localparam int unsigned SlotW = 2;
  localparam int unsigned PairW = 2;

  // slots compared by each pair
  localparam int unsigned PairFirst[NumPairs] = '{0, 0, 1};
  localparam int unsigned PairSecond[NumPairs] = '{1, 2, 2};

  localparam int unsigned StrikeW = sbq_pkg::sbq_clog2(NumEngines + 2);
  localparam int unsigned LoneW = 2;
  localparam logic [LoneW-1:0] LoneLimit = 2'd2;
  localparam int unsigned PartnerLimit = 2;
  localparam int unsigned CheckerMinActive = 3;

  typedef struct packed {
    logic                        three;
    logic [ErrEngW-1:0]          engine2;
    logic [ErrEngW-1:0]          engine1;
    logic [ErrEngW-1:0]          engine0;
    logic                        valid;
    logic [sbq_pkg::ErrBufW-1:0] err;
  } last_err_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [StrikeW-1:0] count_ones(logic [NumEngines-1:0] bits);
    logic [StrikeW-1:0] total;
    total = '0;
    for (int unsigned e = 0; e < NumEngines; e++) begin
      total = total + StrikeW'(bits[e]);
    end
    return total;
  endfunction

  function automatic logic [NumEngines-1:0] engine_bit(logic [EngW-1:0] engine);
    return NumEngines'(1) << engine;
  endfunction

  // ===========================================================================
  // Strike histories
  // ===========================================================================

  // Each engine keeps the set of partners it has mismatched, a count of
  // lone strikes (outvoted, or its copy aborted at the deadline) and
  // whether it has been outvoted.
  logic [NumEngines-1:0] retired_q;
  logic [NumEngines-1:0] sw_retire_q;
  logic [NumEngines-1:0] eng_en_q;
  logic [NumEngines-1:0] partners_q         [NumEngines];
  logic [     LoneW-1:0] lone_q             [NumEngines];
  logic [NumEngines-1:0] outvoted_q;

  // Software retirement, refused for the last enabled engine. It is applied
  // ahead of a verdict in the same cycle. The enables are registered on entry
  // with the retirement requests, to keep the port off the verdict path.
  logic [NumEngines-1:0] active;
  logic [NumEngines-1:0] sw_request;
  logic [NumEngines-1:0] sw_spared;
  logic [NumEngines-1:0] sw_retire;
  logic [NumEngines-1:0] retired_pre;
  logic [NumEngines-1:0] active_pre;
  logic                  checker_may_retire;

  always_comb begin
    active     = eng_en_q & ~retired_q;
    sw_request = sw_retire_q & ~retired_q;
    sw_spared  = '0;
    if ((active & ~sw_request) == '0) begin
      sw_spared = active & (~active + NumEngines'(1));
    end
    sw_retire          = sw_request & ~sw_spared;
    retired_pre        = retired_q | sw_retire;
    active_pre         = eng_en_q & ~retired_pre;
    checker_may_retire = count_ones(active_pre) >= StrikeW'(CheckerMinActive);
  end

  // strikes of every engine before this window
  logic [StrikeW-1:0] strikes_pre[NumEngines];

  always_comb begin
    for (int unsigned e = 0; e < NumEngines; e++) begin
      strikes_pre[e] = count_ones(partners_q[e] & ~sw_retire) + StrikeW'(lone_q[e]);
    end
  end

  // slot classes
  logic [NumSlots-1:0] usable;
  logic [NumSlots-1:0] lost;
  logic [NumSlots-1:0] primary_slot;
  logic [   SlotW-1:0] usable_count;

  always_comb begin
    usable_count = '0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      usable[k] = valid_i && slot_reported_i[k] && !slot_aborted_i[k] &&
          !retired_pre[slot_engine_i[k]];
      lost[k] = valid_i && slot_reported_i[k] && slot_aborted_i[k] &&
          !retired_pre[slot_engine_i[k]];
      primary_slot[k] = slot_valid_i[k] && (slot_engine_i[k] == primary_i);
      usable_count = usable_count + SlotW'(usable[k]);
    end
  end

  // comparison of the usable copies
  logic [    PairW-1:0] pair;
  logic [ NumSlots-1:0] minority;
  logic                 split;
  logic [NumStages-1:0] err;
  logic [ NumSlots-1:0] outvoted;
  logic [ NumSlots-1:0] candidate;
  logic                 pair_mismatch;

  always_comb begin
    pair = '0;
    unique case (usable)
      3'b101:  pair = PairW'(1);
      3'b110:  pair = PairW'(2);
      default: pair = PairW'(0);
    endcase

    minority = '0;
    split    = 1'b0;
    for (int unsigned s = 0; s < NumStages; s++) begin
      if (!pair_diff_i[0][s] && pair_diff_i[1][s]) minority[2] = 1'b1;
      if (!pair_diff_i[1][s] && pair_diff_i[0][s]) minority[1] = 1'b1;
      if (!pair_diff_i[2][s] && pair_diff_i[0][s]) minority[0] = 1'b1;
      if (pair_diff_i[0][s] && pair_diff_i[1][s] && pair_diff_i[2][s]) split = 1'b1;
    end

    err           = '0;
    outvoted      = '0;
    candidate     = usable;
    pair_mismatch = 1'b0;
    unique case (usable_count)
      SlotW'(2): begin
        err           = pair_diff_i[pair];
        pair_mismatch = (err != '0);
      end
      SlotW'(3): begin
        err = pair_diff_i[0] | pair_diff_i[1] | pair_diff_i[2];
        if (!split) begin
          outvoted = minority;
          if ((usable & ~minority) != '0) candidate = usable & ~minority;
        end
      end
      default: ;
    endcase
  end

  // strike histories after this window
  logic [NumEngines-1:0] partners_upd [NumEngines];
  logic [     LoneW-1:0] lone_upd     [NumEngines];
  logic [NumEngines-1:0] outvoted_upd;

  always_comb begin
    logic [NumEngines-1:0] lone_hit;
    logic [NumEngines-1:0] vote_hit;
    logic [EngW-1:0] first_engine;
    logic [EngW-1:0] second_engine;

    first_engine = slot_engine_i[PairFirst[pair]];
    second_engine = slot_engine_i[PairSecond[pair]];

    lone_hit = '0;
    vote_hit = '0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      if (outvoted[k] || lost[k]) lone_hit = lone_hit | engine_bit(slot_engine_i[k]);
      if (outvoted[k]) vote_hit = vote_hit | engine_bit(slot_engine_i[k]);
    end
    outvoted_upd = outvoted_q | vote_hit;

    for (int unsigned e = 0; e < NumEngines; e++) begin
      partners_upd[e] = partners_q[e];
      lone_upd[e]     = lone_q[e];
      if (pair_mismatch && (first_engine == EngW'(e))) begin
        partners_upd[e] = partners_upd[e] | engine_bit(second_engine);
      end
      if (pair_mismatch && (second_engine == EngW'(e))) begin
        partners_upd[e] = partners_upd[e] | engine_bit(first_engine);
      end
      if (lone_hit[e] && (lone_q[e] < LoneLimit)) lone_upd[e] = lone_q[e] + LoneW'(1);
    end
  end

  // Copy ranking: fewer strikes before this window, then the primary, then
  // the lower slot.
  logic [ StrikeW-1:0] slot_strikes_pre [NumSlots];
  logic [ StrikeW-1:0] slot_strikes_post[NumSlots];
  logic [NumSlots-1:0] qualifies;
  logic [NumSlots-1:0] preferred;
  logic [NumSlots-1:0] retire_slot;
  logic [NumSlots-1:0] chosen;

  function automatic logic ranks_before(logic [StrikeW-1:0] strikes_a, logic primary_a,
                                        logic [StrikeW-1:0] strikes_b, logic primary_b,
                                        logic lower_a);
    if (strikes_a != strikes_b) return strikes_a < strikes_b;
    if (primary_a != primary_b) return primary_a;
    return lower_a;
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      logic [EngW-1:0] engine;
      logic [StrikeW-1:0] partner_count;
      engine = slot_engine_i[k];
      partner_count = count_ones(partners_upd[engine] & ~sw_retire);
      slot_strikes_pre[k] = strikes_pre[engine];
      slot_strikes_post[k] = partner_count + StrikeW'(lone_upd[engine]);

      // An outvoted copy differs from both majority copies, so one partner
      // and an outvote are mismatches with two engines in two windows.
      qualifies[k] = (usable[k] || lost[k]) && checker_may_retire &&
          ((partner_count >= StrikeW'(PartnerLimit)) || (lone_upd[engine] >= LoneLimit) ||
           ((partner_count != '0) && outvoted_upd[engine]));
    end

    // preferred copy among the candidates
    for (int unsigned k = 0; k < NumSlots; k++) begin
      preferred[k] = candidate[k];
      for (int unsigned j = 0; j < NumSlots; j++) begin
        if (j != k && candidate[j] && !ranks_before(
                slot_strikes_pre[k], primary_slot[k], slot_strikes_pre[j], primary_slot[j], k < j
            )) begin
          preferred[k] = 1'b0;
        end
      end
    end

    // At most one retirement per window: most strikes after this window,
    // then the copy that is not preferred, then the lower slot.
    for (int unsigned k = 0; k < NumSlots; k++) begin
      retire_slot[k] = qualifies[k];
      for (int unsigned j = 0; j < NumSlots; j++) begin
        if (j != k && qualifies[j]) begin
          if (slot_strikes_post[j] > slot_strikes_post[k]) retire_slot[k] = 1'b0;
          if (slot_strikes_post[j] == slot_strikes_post[k]) begin
            if (preferred[k] && !preferred[j]) retire_slot[k] = 1'b0;
            if ((preferred[k] == preferred[j]) && (j < k)) retire_slot[k] = 1'b0;
          end
        end
      end
    end

    // chosen copy, never one retired now
    for (int unsigned k = 0; k < NumSlots; k++) begin
      chosen[k] = candidate[k] && !retire_slot[k];
      for (int unsigned j = 0; j < NumSlots; j++) begin
        if (j != k && candidate[j] && !retire_slot[j] && !ranks_before(
                slot_strikes_pre[k], primary_slot[k], slot_strikes_pre[j], primary_slot[j], k < j
            )) begin
          chosen[k] = 1'b0;
        end
      end
    end
  end

  logic      [NumEngines-1:0] checker_retire;
  logic      [NumEngines-1:0] retire_all;
  logic      [NumEngines-1:0] retired_d;
  logic      [      EngW-1:0] chosen_engine;
  last_err_t                  last_err;

  always_comb begin
    checker_retire = '0;
    chosen_engine  = '0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      if (retire_slot[k]) checker_retire = engine_bit(slot_engine_i[k]);
      if (chosen[k]) chosen_engine = slot_engine_i[k];
    end
    retire_all = sw_retire | checker_retire;
    retired_d = retired_q | retire_all;


    last_err = '0;
    last_err.err = err;
    last_err.three = usable_count == SlotW'(3);
    if (usable_count == SlotW'(3)) begin
      last_err.engine0 = ErrEngW'(slot_engine_i[0]);
      last_err.engine1 = ErrEngW'(slot_engine_i[1]);
      last_err.engine2 = ErrEngW'(slot_engine_i[2]);
    end else begin
      last_err.engine0 = ErrEngW'(slot_engine_i[PairFirst[pair]]);
      last_err.engine1 = ErrEngW'(slot_engine_i[PairSecond[pair]]);
    end
  end

  // strike histories and retirement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q   <= '0;
      sw_retire_q <= '0;
      eng_en_q    <= '0;
      outvoted_q  <= '0;
      for (int unsigned e = 0; e < NumEngines; e++) begin
        partners_q[e] <= '0;
        lone_q[e]     <= '0;
      end
    end else begin
      retired_q   <= retired_d;
      sw_retire_q <= retire_i;
      eng_en_q    <= eng_en_i;
      outvoted_q  <= outvoted_upd & ~retire_all;
      for (int unsigned e = 0; e < NumEngines; e++) begin
        if (retire_all[e]) begin
          partners_q[e] <= '0;
          lone_q[e]     <= '0;
        end else begin
          partners_q[e] <= partners_upd[e] & ~retire_all;
          lone_q[e]     <= lone_upd[e];
        end
      end
    end
  end

  // A window with no copy to use, where a finished copy was left out only
  // because its engine is retired, goes back to the scheduler to run again.
  // Its result was taken before the retirement reached this stage.
  logic [NumSlots-1:0] stranded;

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      stranded[k] = valid_i && slot_reported_i[k] && !slot_aborted_i[k] &&
          retired_d[slot_engine_i[k]];
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign retired_o      = retired_q;
  assign retire_event_o = retire_all != '0;
  assign decoded_o      = chosen != '0;
  assign duplicated_o   = usable_count >= SlotW'(2);
  assign voted_o        = usable_count == SlotW'(3);
  assign mismatch_o     = err != '0;
  assign requeue_o      = (chosen == '0) && (stranded != '0);
  assign chosen_o       = chosen_engine;
  assign last_err_o     = last_err;

  always_comb begin
    for (int unsigned e = 0; e < NumEngines; e++) begin
      partners_o[e*NumEngines+:NumEngines] = partners_q[e];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The reset qualifies the assertions only.
  /* verilator lint_off SYNCASYNCNET */

  // State before the first reset is random, and a clock edge can come
  // before it, so checks start once the reset has been seen low.
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  logic checking;

  assign checking = rst_ni && reset_seen;

  logic [NumEngines-1:0] partners_symmetric;
  logic [NumEngines-1:0] history_clean;

  always_comb begin
    for (int unsigned e = 0; e < NumEngines; e++) begin
      partners_symmetric[e] = 1'b1;
      for (int unsigned x = 0; x < NumEngines; x++) begin
        if (partners_q[e][x] != partners_q[x][e]) partners_symmetric[e] = 1'b0;
      end
      history_clean[e] = ((partners_q[e] & retired_q) == '0) && !partners_q[e][e] &&
          (!retired_q[e] || ((partners_q[e] == '0) && (lone_q[e] == '0) && !outvoted_q[e]));
    end
  end

  a_checker_retire_pool :
  assert property (@(posedge clk_i) disable iff (!checking) checker_retire != '0 |-> count_ones(
      active_pre
  ) >= StrikeW'(CheckerMinActive));
  a_checker_retire_one :
  assert property (@(posedge clk_i) disable iff (!checking) $onehot0(
      checker_retire
  ) && (checker_retire & retired_pre) == '0);
  a_last_engine_kept :
  assert property (@(posedge clk_i) disable iff (!checking)
      active != '0 |-> (eng_en_q & ~retired_d) != '0);
  a_retired_monotonic :
  assert property (@(posedge clk_i) disable iff (!checking) (retired_d & retired_q) == retired_q);
  a_history_clean :
  assert property (@(posedge clk_i) disable iff (!checking)
      history_clean == '1 && partners_symmetric == '1);

  a_slots_unique :
  assert property (@(posedge clk_i) disable iff (!checking) valid_i |-> $onehot0(
      chosen
  ) && (chosen & ~usable) == '0);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
