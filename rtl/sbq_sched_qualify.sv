// =============================================================================
// sbq_sched_qualify.sv : window readiness, dispatch need and expiry
// =============================================================================

`include "sbq_assert.svh"

module sbq_sched_qualify
  import sbq_pkg::*;
#(
    parameter  sbq_cfg_t    Cfg         = SbqCfgDefault,
    parameter  type         table_t     = logic,
    parameter  int unsigned PickLatency = 12,
    parameter  int unsigned UrgentLead  = 8,
    parameter  int unsigned WaitMargin  = 250,
    parameter  int unsigned SlabWait    = 86,
    localparam int unsigned Entries     = Cfg.WIN_ENTRIES,
    localparam int unsigned WinW        = Cfg.WIN_W,
    localparam int unsigned Vpl         = Cfg.VPL,
    localparam int unsigned DefectW     = Cfg.DEFECT_W,
    localparam int unsigned TimeW       = LatencyW + 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic   [  TimeW-1:0]            cycle_i,
    // table
    input  table_t [Entries-1:0]            entry_i,
    input  logic   [Entries-1:0]            wait_i,
    input  logic   [Entries-1:0]            qualify_i,
    input  logic   [Entries-1:0]            ready_i,
    input  logic   [Entries-1:0]            picked_i,
    // handoff
    input  logic   [Entries-1:0]            lo_ok_i,
    input  logic   [Entries-1:0]            hi_ok_i,
    input  logic   [    Vpl-1:0]            art_lo_i,
    input  logic   [    Vpl-1:0]            art_hi_i,
    // record port
    input  logic                            pick_port_i,
    input  logic   [Entries-1:0]            pick_onehot_i,
    input  logic   [DefectW-1:0]            defects_i,
    input  logic   [BudgetW-1:0]            budget_i,
    input  graph_e                          graph_i,
    input  logic   [  DistW-1:0]            d_i,
    // candidates of the pick in flight
    input  logic   [Entries-1:0]            in_pick_i,
    input  logic   [Entries-1:0]            blind_i,
    // issue stage idle
    input  logic                            issue_idle_i,
    // ports held by slab streams, by the issue alone, and issues cancelled
    input  logic   [        1:0]            held_i,
    input  logic   [        1:0]            issue_held_i,
    input  logic   [        1:0]            issue_drop_i,
    // qualify
    output logic                            busy_o,
    output logic                            take_o,
    output logic   [   WinW-1:0]            win_o,
    output logic                            read_valid_o,
    output logic   [   WinW-1:0]            read_win_o,
    output logic                            done_valid_o,
    output logic   [   WinW-1:0]            done_win_o,
    output logic   [ CycleW-1:0]            need_o,
    output logic   [ CycleW-1:0]            wait_o,
    // latest dispatch cycles and expiry
    output logic   [Entries-1:0][TimeW-1:0] latest_o,
    output logic   [Entries-1:0]            hopeless_o,
    output logic   [Entries-1:0]            late_o,
    output logic   [Entries-1:0]            circuit_o,
    output logic   [Entries-1:0]            behind_o,
    output logic   [Entries-1:0]            urgent_o,
    output logic   [Entries-1:0]            patient_o,
    output logic   [Entries-1:0]            expired_o,
    // not-decoded launch
    output logic                            undecoded_launch_o,
    output logic   [   WinW-1:0]            undecoded_choice_o,
    output logic                            undecoded_o,
    output logic   [   WinW-1:0]            undecoded_win_o
);

  localparam int unsigned ChunkW = 32;
  localparam int unsigned ArtBits = 2 * Vpl;
  localparam int unsigned Chunks = (ArtBits + ChunkW - 1) / ChunkW;
  localparam int unsigned ChunkCntW = $clog2(ChunkW + 1);
  localparam int unsigned ArtCountW = $clog2(ArtBits + 1);
  localparam int unsigned NeedBase = CostStart + CostFinish + DispatchSlack;

  // largest load need, slab included
  localparam int unsigned NeedMax = NeedBase + CostLoad * ((1 << DefectW) - 1 + ArtBits) +
      CostSlab * Vpl;
  localparam int unsigned NeedW = $clog2(NeedMax + 1);

  function automatic logic [WinW-1:0] lowest(logic [Entries-1:0] mask);
    lowest = '0;
    for (int w = Entries - 1; w >= 0; w--) begin
      if (mask[w]) lowest = WinW'(w);
    end
  endfunction

  // ===========================================================================
  // Dependencies
  // ===========================================================================

  // Once its dependencies are met, a window's artificial masks are read to
  // count the entries of its load. The need and the latest dispatch cycle
  // are then fixed for the life of the window.
  logic [Entries-1:0] deps_met;
  logic [Entries-1:0] qualify_mask;

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      unique case (entry_i[w].kind)
        WinA:    deps_met[w] = 1'b1;
        WinB:    deps_met[w] = lo_ok_i[w] && hi_ok_i[w];
        default: deps_met[w] = entry_i[w].alone || lo_ok_i[w];
      endcase
      qualify_mask[w] = wait_i[w] && deps_met[w] && entry_i[w].has_epoch;
    end
  end

  // ===========================================================================
  // Qualify pipeline
  // ===========================================================================

  typedef struct packed {
    logic            valid;
    logic [WinW-1:0] win;
    logic            art;
  } qualify_stage_t;

  typedef struct packed {
    logic            valid;
    logic [WinW-1:0] win;
  } qualify_tail_t;

  qualify_stage_t                             read_stage_q;
  qualify_stage_t                             count_stage_q;
  qualify_tail_t                              sum_stage_q;
  qualify_tail_t                              need_stage_q;
  qualify_tail_t                              done_stage_q;
  logic           [Chunks-1:0][ChunkCntW-1:0] chunk_count_q;
  logic           [ NeedW-1:0]                need_part_q;
  logic           [ NeedW-1:0]                need_total_q;

  logic                                       read_go;
  logic                                       read_load;
  logic           [ TimeW-1:0]                latest_new;
  logic                                       hopeless_done_q;

  // The pick owns the handoff and record read ports in the cycle it reports
  // a window.
  assign read_go   = !pick_port_i;
  assign read_load = !read_stage_q.valid || read_go;
  assign win_o     = lowest(qualify_mask);
  assign take_o    = read_load && |qualify_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_stage_q  <= '0;
      count_stage_q <= '0;
      sum_stage_q   <= '0;
      need_stage_q  <= '0;
      done_stage_q  <= '0;
    end else begin
      if (read_load) begin
        read_stage_q.valid <= take_o;
        read_stage_q.win   <= win_o;
        read_stage_q.art   <= entry_i[win_o].kind != WinA && !entry_i[win_o].alone;
      end
      count_stage_q       <= read_stage_q;
      count_stage_q.valid <= read_stage_q.valid && read_go;
      sum_stage_q.valid   <= count_stage_q.valid;
      sum_stage_q.win     <= count_stage_q.win;
      need_stage_q        <= sum_stage_q;
      done_stage_q        <= need_stage_q;
    end
  end

  // Windows that qualify together, such as the X and Z windows of one close,
  // are picked together.
  assign busy_o       = |qualify_mask || |qualify_i;
  assign read_valid_o = read_stage_q.valid;
  assign read_win_o   = read_stage_q.win;
  assign done_valid_o = done_stage_q.valid;
  assign done_win_o   = done_stage_q.win;
  assign need_o       = CycleW'(need_total_q);

  // mask popcount by chunk
  logic [ArtBits-1:0] art_both;

  assign art_both = {art_hi_i, art_lo_i};

  logic [   Chunks-1:0][ChunkCntW-1:0] chunk_count;
  logic [ArtCountW-1:0]                art_count;

  always_comb begin
    for (int k = 0; k < Chunks; k++) begin
      logic [ChunkW-1:0] chunk;
      chunk = '0;
      for (int i = 0; i < ChunkW; i++) begin
        if (k * ChunkW + i < ArtBits) chunk[i] = art_both[k*ChunkW+i];
      end
      chunk_count[k] = count_stage_q.art ? ChunkCntW'($countones(chunk)) : '0;
    end
  end

  // record fields of the load, read with the masks
  logic [DefectW-1:0] defects_sum_q;
  logic [DefectW-1:0] defects_need_q;
  logic [BudgetW-1:0] budget_sum_q;
  logic [BudgetW-1:0] budget_need_q;
  logic [  NeedW-1:0] slab_need;
  logic [  NeedW-1:0] slab_sum_q;
  logic               circuit_sum_q;
  logic               circuit_need_q;
  logic               circuit_done_q;

  // A circuit-level window loads one slab word per plaquette index of the
  // rows 0 .. d, which is (d + 1) * HALF.
  assign slab_need = (graph_i == GraphCircuit) ?
      NeedW'(CostSlab * Cfg.HALF) * (NeedW'(d_i) + 1'b1) : '0;

  always_ff @(posedge clk_i) begin
    chunk_count_q  <= chunk_count;
    defects_sum_q  <= defects_i;
    budget_sum_q   <= budget_i;
    slab_sum_q     <= slab_need;
    circuit_sum_q  <= graph_i == GraphCircuit;
    circuit_need_q <= circuit_sum_q;
    circuit_done_q <= circuit_need_q;
    defects_need_q <= defects_sum_q;
    budget_need_q  <= budget_sum_q;
  end

  // chunk sum
  always_comb begin
    art_count = '0;
    for (int k = 0; k < Chunks; k++) begin
      art_count = art_count + ArtCountW'(chunk_count_q[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    need_part_q <= NeedW'(NeedBase) + NeedW'(CostLoad) * NeedW'(art_count) + slab_sum_q;
  end

  // need of the load
  logic [NeedW-1:0] need_total;

  assign need_total = need_part_q + NeedW'(CostLoad) * NeedW'(defects_need_q);

  always_ff @(posedge clk_i) begin
    need_total_q    <= need_total;
    hopeless_done_q <= (BudgetW + 1)'(need_total) > (BudgetW + 1)'(budget_need_q);
  end

  // latest dispatch cycle
  logic [Entries-1:0][TimeW-1:0] latest_q;
  logic [Entries-1:0]            hopeless_q;

  // A circuit-level window's latest dispatch cycle also leaves room for a
  // wait on a port that another slab stream holds.
  assign latest_new = entry_i[done_stage_q.win].deadline - TimeW'(need_total_q) -
      (circuit_done_q ? TimeW'(SlabWait) : '0);
  assign wait_o = circuit_done_q ? CycleW'(SlabWait) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hopeless_q <= '0;
    end else if (done_stage_q.valid) begin
      hopeless_q[done_stage_q.win] <= hopeless_done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_stage_q.valid) begin
      latest_q[done_stage_q.win] <= latest_new;
    end
  end

  assign latest_o   = latest_q;
  assign hopeless_o = hopeless_q;

  // ===========================================================================
  // Expiry
  // ===========================================================================

  // A window runs out of room once the look-ahead cycle reaches its latest
  // dispatch cycle, turns urgent UrgentLead cycles before that, and runs out
  // of patience once the wait cycle reaches it. Each happens once, as the
  // cycle counter steps by one, so each is a flag set by an equal compare.
  // The flags start with one subtraction at the done stage, against the
  // cycles of the next cycle.
  logic [  TimeW-1:0] cycle_ahead_q;
  logic [  TimeW-1:0] cycle_urgent_q;
  logic [  TimeW-1:0] cycle_wait_q;
  logic [Entries-1:0] expired_q;
  logic [Entries-1:0] late_q;
  logic [Entries-1:0] urgent_q;
  logic [Entries-1:0] waited_q;
  logic [  TimeW-1:0] cycle_held_q;
  logic [Entries-1:0] circuit_q;
  logic [Entries-1:0] late_held_q;
  logic [Entries-1:0] passed_q;
  logic [Entries-1:0] pass_new;
  logic [Entries-1:0] pass_keep;
  logic [Entries-1:0] late_now;
  logic [  TimeW-1:0] held_start;
  logic [  TimeW-1:0] late_start;
  logic [  TimeW-1:0] urgent_start;
  logic [  TimeW-1:0] waited_start;

  assign late_start   = latest_new + ~cycle_ahead_q;
  assign urgent_start = latest_new + ~cycle_urgent_q;
  assign waited_start = latest_new + ~cycle_wait_q;
  assign held_start   = latest_new + ~cycle_held_q;

  // A circuit-level window that a slab hold has passed over while it had
  // room keeps SlabWait cycles more, to the latest cycle at which its load
  // still fits. Every other window runs out of room at its latest dispatch
  // cycle.
  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      late_now[w] = late_held_q[w] || (late_q[w] && !passed_q[w]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_ahead_q  <= '0;
      cycle_urgent_q <= '0;
      cycle_wait_q   <= '0;
      cycle_held_q   <= '0;
      circuit_q      <= '0;
      late_held_q    <= '0;
      passed_q       <= '0;
      expired_q      <= '0;
      late_q         <= '0;
      urgent_q       <= '0;
      waited_q       <= '0;
    end else begin
      cycle_ahead_q  <= cycle_i + TimeW'(PickLatency + 1);
      cycle_urgent_q <= cycle_i + TimeW'(PickLatency + UrgentLead + 1);
      cycle_wait_q   <= cycle_i + TimeW'(WaitMargin + 1);
      cycle_held_q   <= cycle_i + TimeW'(PickLatency + 1) - TimeW'(SlabWait);
      for (int w = 0; w < Entries; w++) begin
        expired_q[w] <= ready_i[w] && (hopeless_q[w] || late_now[w]);
        if (done_stage_q.valid && done_stage_q.win == WinW'(w)) begin
          circuit_q[w]   <= circuit_done_q;
          late_q[w]      <= late_start[TimeW-1];
          late_held_q[w] <= circuit_done_q ? held_start[TimeW-1] : late_start[TimeW-1];
          urgent_q[w]    <= urgent_start[TimeW-1];
          waited_q[w]    <= waited_start[TimeW-1];
          passed_q[w]    <= 1'b0;
        end else begin
          late_q[w] <= late_q[w] || latest_q[w] == cycle_ahead_q;
          late_held_q[w] <= late_held_q[w] ||
              latest_q[w] == (circuit_q[w] ? cycle_held_q : cycle_ahead_q);
          urgent_q[w] <= urgent_q[w] || latest_q[w] == cycle_urgent_q;
          waited_q[w] <= waited_q[w] || latest_q[w] == cycle_wait_q;
          passed_q[w] <= passed_q[w] ? pass_keep[w] : pass_new[w] && !issue_drop_i[entry_i[w].basis];
        end
      end
    end
  end

  // ===========================================================================
  // Pass order
  // ===========================================================================

  // Windows that a hold has passed over go out on their port in the order
  // they were passed over, and ahead of every circuit-level window of their
  // basis that no hold has passed over. A window that joins while another
  // one waits would otherwise start a second stream in front of it, which
  // SlabWait does not cover. Windows passed over in one cycle go in deadline
  // order. A waiting window leaves the order once it is dispatched or runs
  // out of room.
  logic [Entries-1:0]              pass_wait;
  logic [Entries-1:0]              pass_issue_q;
  logic [Entries-1:0]              demoted_q;
  logic [Entries-1:0]              ordered;
  logic [        1:0][Entries-1:0] pass_wait_basis;
  logic [Entries-1:0][Entries-1:0] ahead_q;

  // A window keeps its place while its own issue runs, so that a cancelled
  // issue returns it to the order where it was. A hold whose issue is
  // cancelled starts no slab stream, so the windows that it alone passed
  // over leave the order again, and none of them stays ahead of the
  // cancelled window.
  always_comb begin
    pass_wait_basis = '0;
    for (int w = 0; w < Entries; w++) begin
      pass_new[w] = !passed_q[w] && ready_i[w] && circuit_q[w] && !late_q[w] &&
          held_i[entry_i[w].basis];
      pass_keep[w] = (ready_i[w] || picked_i[w]) &&
          !(pass_issue_q[w] && issue_drop_i[entry_i[w].basis]);
      ordered[w] = passed_q[w] && !demoted_q[w];
      pass_wait[w] = ordered[w] && (ready_i[w] || picked_i[w]) && !late_held_q[w] && !hopeless_q[w];
      pass_wait_basis[entry_i[w].basis][w] = pass_wait[w];
    end
  end

  // A window that a pick finds with no idle engine waits for an engine, not
  // for a slab stream, so it leaves the order and goes by deadline from then
  // on. It keeps its SlabWait room. Left in the order, it would keep every
  // window of its basis that joined later out of the pick for as long as
  // the engines stay away.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_issue_q <= '0;
      demoted_q    <= '0;
    end else begin
      for (int w = 0; w < Entries; w++) begin
        pass_issue_q[w] <= issue_held_i[entry_i[w].basis] && (pass_issue_q[w] || pass_new[w]);
        demoted_q[w]    <= passed_q[w] && (demoted_q[w] || blind_i[w]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else begin
      for (int w = 0; w < Entries; w++) begin
        if (pass_new[w]) begin
          ahead_q[w] <= pass_wait_basis[entry_i[w].basis];
        end else begin
          ahead_q[w] <= ahead_q[w] & pass_wait;
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      behind_o[w] = circuit_q[w] && (ordered[w] ? |(ahead_q[w] & pass_wait) :
          |pass_wait_basis[entry_i[w].basis]);
    end
  end

  assign late_o    = late_now;
  assign circuit_o = circuit_q;
  assign urgent_o  = urgent_q;
  assign patient_o = ~waited_q;
  assign expired_o = expired_q;

  // ===========================================================================
  // Not-decoded launch
  // ===========================================================================

  // A window that can no longer be dispatched leaves as not decoded once its
  // record has been read, a cycle after its launch. It stays ready in that
  // cycle, so its state changes with the launch, and it is kept out of the
  // next choice and the pick. A candidate of the pick in flight waits for
  // its result, because the pick started while the window still had room.
  // A launch shares the checker port with the dispatch, so it waits while
  // an issue runs rather than push the dispatch past PickLatency.
  //
  // The choice is registered, so the record port select comes from flops.
  // A chosen window stays a candidate into the next cycle: its expiry flags
  // only rise while it is ready, an expired window never joins a pick, and
  // the windows that can leave the ready state in this cycle (the one being
  // launched and the pick result) are left out of the choice.
  logic [Entries-1:0] undecoded_hold;
  logic [Entries-1:0] undecoded_cand;
  logic [Entries-1:0] launch_hold;
  logic [Entries-1:0] result_hold;
  logic               choice_valid_q;
  logic [   WinW-1:0] choice_q;

  assign undecoded_hold = undecoded_o ? Entries'(1) << undecoded_win_o : '0;
  assign undecoded_cand = expired_q & ready_i & ~undecoded_hold & ~in_pick_i;
  assign launch_hold    = undecoded_launch_o ? Entries'(1) << choice_q : '0;
  assign result_hold    = pick_port_i ? pick_onehot_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choice_valid_q <= 1'b0;
      choice_q       <= '0;
    end else begin
      choice_valid_q <= |(undecoded_cand & ~launch_hold & ~result_hold);
      choice_q       <= lowest(undecoded_cand & ~launch_hold & ~result_hold);
    end
  end

  assign undecoded_choice_o = choice_q;
  assign undecoded_launch_o = choice_valid_q && !pick_port_i && !read_stage_q.valid && issue_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      undecoded_o <= 1'b0;
    end else begin
      undecoded_o <= undecoded_launch_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (undecoded_launch_o) begin
      undecoded_win_o <= undecoded_choice_o;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The registered choice is still a candidate in the cycle it can be used.
  // The proof of the window order reads the part that concerns the table
  // with SBQ_FORMAL.
`ifndef SYNTHESIS
  `define SBQ_CHOICE_CHECK
`elsif SBQ_FORMAL
  `define SBQ_CHOICE_CHECK
`endif

`ifdef SBQ_CHOICE_CHECK
  logic order_choice_held;

  assign order_choice_held = !choice_valid_q || (ready_i[choice_q] && !undecoded_hold[choice_q]);
`endif

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  a_choice_held :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    order_choice_held && (!choice_valid_q || (expired_q[choice_q] && !in_pick_i[choice_q])));

  // Expiry flags against the subtraction they stand for. The flags of a
  // ready window are checked, because they start at its done stage.
  logic [Entries-1:0][TimeW-1:0] room;
  logic [Entries-1:0][TimeW-1:0] urgent_room;
  logic [Entries-1:0][TimeW-1:0] wait_room;
  logic [Entries-1:0][TimeW-1:0] held_room;

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      held_room[w]   = latest_q[w] - (circuit_q[w] ? cycle_held_q : cycle_ahead_q);
      room[w]        = latest_q[w] - cycle_ahead_q;
      urgent_room[w] = latest_q[w] - cycle_urgent_q;
      wait_room[w]   = latest_q[w] - cycle_wait_q;
    end
  end

  for (genvar w = 0; w < Entries; w++) begin : gen_expiry_assert
    a_late_flag :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      ready_i[w] |-> late_q[w] == room[w][TimeW-1] &&
        urgent_q[w] == urgent_room[w][TimeW-1] && waited_q[w] == wait_room[w][TimeW-1] &&
        late_held_q[w] == held_room[w][TimeW-1]);
  end

  // a window leaves the pipeline in the state it entered
  a_done_in_qualify :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    done_stage_q.valid |-> qualify_i[done_stage_q.win]);
`endif
  `undef SBQ_CHOICE_CHECK

endmodule
