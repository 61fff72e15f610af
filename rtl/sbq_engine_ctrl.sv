// =============================================================================
// sbq_engine_ctrl.sv : engine window control and step count
// =============================================================================

`include "sbq_assert.svh"

module sbq_engine_ctrl #(
    parameter sbq_pkg::sbq_cfg_t Cfg        = sbq_pkg::SbqCfgDefault,
    parameter type               vtx_t      = logic,
    parameter type               dispatch_t = logic,
    parameter type               result_t   = logic,
    parameter int unsigned       AccW       = 16,
    parameter int unsigned       HeightW    = 4,
    parameter int unsigned       PopW       = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // engine ports
    output logic ready_o,
    output logic idle_o,

    input logic      dispatch_valid_i,
    input dispatch_t dispatch_i,
    input logic      abort_i,

    output logic    result_valid_o,
    output result_t result_o,

    // window to the units
    output logic                          start_o,
    output dispatch_t                     desc_o,
    output logic      [sbq_pkg::TagW-1:0] tag_o,
    output logic                          clear_next_o,

    // memory scrub
    output logic                 scrub_valid_o,
    output vtx_t                 scrub_vtx_o,
    output logic [Cfg.VTX_W-1:0] scrub_addr_o,

    // loader
    output logic            count_o,
    input  logic            count_last_i,
    input  logic [PopW-1:0] art_pop_i,
    output logic            load_o,
    output logic            drop_o,
    input  logic            load_valid_i,
    input  logic            load_end_i,
    input  logic            load_taken_i,
    input  logic            stream_last_i,

    // slab words, circuit mode
    input logic slab_valid_i,

    // growth
    output logic                            pass_start_o,
    output logic [                AccW-1:0] pass_base_o,
    output logic [        Cfg.DEFECT_W-1:0] tree_count_o,
    output logic [             HeightW-1:0] height_o,
    input  logic                            pass_done_i,
    input  logic [        Cfg.DEFECT_W-1:0] pass_visits_i,
    // The links of a pass are charged within the limit, so they stay below the
    // accumulator's range and its bits above it are never set.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [Cfg.DEFECT_W+HeightW-1:0] pass_links_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [        Cfg.DEFECT_W+3:0] pass_queued_i,
    input  logic                            pass_overflow_i,
    input  logic                            front_empty_i,
    input  logic [     sbq_pkg::CheckW-1:0] grow_sig_i,
    input  logic                            grow_busy_i,

    // fusion
    input logic                       fuse_valid_i,
    input logic                       fuse_idle_i,
    input logic                       entry_valid_i,
    input logic [          HeightW:0] entry_links_i,
    input logic [        HeightW-1:0] entry_height_i,
    input logic                       tree_valid_i,
    input logic [   Cfg.DEFECT_W-1:0] odd_i,
    input logic [sbq_pkg::CheckW-1:0] fuse_check_i,

    // peeling and the lookup port
    output logic peel_start_o,
    input  logic peel_done_i,
    output logic peel_open_o,
    output logic find_to_peel_o,

    // corrections
    input logic                       corr_busy_i,
    input logic [    Cfg.DQ_BITS-1:0] data_mask_i,
    input logic [        Cfg.VPL-1:0] cross_lo_i,
    input logic [        Cfg.VPL-1:0] cross_hi_i,
    input logic [sbq_pkg::CheckW-1:0] peel_sig_i
);

  import sbq_pkg::*;

  // ===========================================================================
  // Sizes and states
  // ===========================================================================

  localparam int unsigned LayerW = Cfg.LAYER_W;
  localparam int unsigned RowW = Cfg.ROW_W;
  localparam int unsigned ColW = Cfg.COL_W;
  localparam int unsigned Half = Cfg.HALF;
  localparam int unsigned Vpl = Cfg.VPL;
  localparam int unsigned DMax = Cfg.D_MAX;
  localparam int unsigned CycW = BudgetW + 1;
  localparam int unsigned OddW = Cfg.DEFECT_W;
  localparam int unsigned FusW = Cfg.DEFECT_W + 4;
  localparam int unsigned TreeW = Cfg.DEFECT_W;
  localparam int unsigned LinkMax = sbq_link_max(DMax);
  localparam int unsigned SlabMax = (DMax + 1) * Half;
  localparam int unsigned SlabW = sbq_clog2(SlabMax + 1);

  // memory scrub
  localparam int unsigned ScrubDepth = (Cfg.LAYERS_MAX + 1) * Vpl;
  localparam int unsigned ScrubChunk = (ScrubDepth + ScrubDivisor - 1) / ScrubDivisor;
  localparam int unsigned ChunkW = sbq_clog2(2 * ScrubChunk + 1);
  localparam int unsigned LapW = sbq_clog2(ScrubDivisor + 2);

  typedef enum logic [3:0] {
    StScrubAll = 4'd0,
    StIdle     = 4'd1,
    StStart    = 4'd2,
    StLoad     = 4'd3,
    StDecide   = 4'd4,
    StPass     = 4'd5,
    StFuseWait = 4'd6,
    StPeel     = 4'd7,
    StFinish   = 4'd8,
    StDrain    = 4'd9,
    StScrub    = 4'd10
  } state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                  state_q;
  dispatch_t               desc_q;
  dispatch_t               desc_in;
  logic      [   TagW-1:0] tag_q;
  logic                    clear_q;
  logic                    clear_d;
  logic      [   AccW-1:0] used_q;
  logic      [  TreeW-1:0] tree_count_q;
  logic      [HeightW-1:0] height_q;
  logic      [   AccW-1:0] peel_q;
  logic      [   CycW-1:0] cycles_q;
  logic                    overflow_q;
  logic                    stream_open_q;
  logic                    result_sent_q;
  logic                    aborted_q;
  logic      [   OddW-1:0] defects_q;
  logic      [  SlabW-1:0] slab_need_q;
  logic      [  SlabW-1:0] slab_count_q;
  logic                    stream_done_q;
  logic                    slab_take;
  logic                    slab_done;
  logic                    load_done;
  logic                    find_to_peel_q;
  logic                    dispatch;
  logic                    running;
  logic                    backstop_hit;
  logic                    backstop_fire;
  logic                    abort_fire;
  logic                    corr_busy;

  assign desc_in = dispatch_i;
  assign dispatch = dispatch_valid_i && state_q == StIdle;
  assign running  = !result_sent_q && (state_q inside {StStart, StLoad, StDecide, StPass,
                                                       StFuseWait, StPeel, StFinish});
  assign corr_busy = corr_busy_i;

  // window to the units
  assign start_o = dispatch;
  assign desc_o = desc_q;
  assign tag_o = tag_q;
  assign clear_next_o = clear_d;
  assign tree_count_o = tree_count_q;
  assign height_o = height_q;
  assign find_to_peel_o = find_to_peel_q;

  // loader phases
  assign count_o = state_q == StStart;
  assign load_o = state_q == StLoad;
  assign drop_o = stream_open_q && aborted_q;

  // corrected edges are taken while peeling runs
  assign peel_open_o = !result_sent_q && state_q == StPeel;

  // ===========================================================================
  // Scrub pointer
  // ===========================================================================

  logic                 scrub_valid;
  logic [   LayerW-1:0] scrub_layer_q;
  logic [     RowW-1:0] scrub_row_q;
  logic [     ColW-1:0] scrub_col_q;
  logic [Cfg.VTX_W-1:0] scrub_lin_q;
  logic [   ChunkW-1:0] scrub_left_q;
  logic                 scrub_wrap;
  logic [     LapW-1:0] laps_q;

  assign scrub_valid = state_q == StScrubAll || state_q == StScrub;
  assign scrub_valid_o = scrub_valid;
  assign scrub_vtx_o = '{layer: scrub_layer_q, plaq: '{i: scrub_row_q, jh: scrub_col_q}};
  assign scrub_addr_o = scrub_lin_q;
  assign scrub_wrap  = scrub_layer_q == LayerW'(Cfg.LAYERS_MAX) &&
      scrub_row_q == RowW'(DMax) && scrub_col_q == ColW'(Half - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_layer_q <= '0;
      scrub_row_q   <= '0;
      scrub_col_q   <= '0;
      scrub_lin_q   <= '0;
    end else if (scrub_valid) begin
      if (scrub_wrap) begin
        scrub_layer_q <= '0;
        scrub_row_q   <= '0;
        scrub_col_q   <= '0;
        scrub_lin_q   <= '0;
      end else begin
        scrub_lin_q <= scrub_lin_q + Cfg.VTX_W'(1);
        if (scrub_col_q == ColW'(Half - 1)) begin
          scrub_col_q <= '0;
          if (scrub_row_q == RowW'(DMax)) begin
            scrub_row_q   <= '0;
            scrub_layer_q <= scrub_layer_q + LayerW'(1);
          end else begin
            scrub_row_q <= scrub_row_q + RowW'(1);
          end
        end else begin
          scrub_col_q <= scrub_col_q + ColW'(1);
        end
      end
    end
  end

  // windows since the pointer last wrapped, for the alias check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      laps_q <= '0;
    end else if (scrub_valid && scrub_wrap) begin
      laps_q <= '0;
    end else if (dispatch) begin
      laps_q <= laps_q + LapW'(1);
    end
  end

  // ===========================================================================
  // Slab words
  // ===========================================================================

  // A circuit-level window loads (d + 1) * HALF slab words beside its defect
  // stream, from the dispatch cycle on. The load ends once both are in.
  assign slab_take = slab_valid_i && (dispatch || state_q inside {StStart, StLoad});
  assign slab_done = slab_count_q == slab_need_q;
  assign load_done = (stream_done_q || load_end_i) && slab_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slab_need_q  <= '0;
      slab_count_q <= '0;
    end else if (dispatch) begin
      slab_need_q  <= '0;
      slab_count_q <= SlabW'(slab_take);
      if (desc_in.graph == GraphCircuit)
        slab_need_q <= SlabW'(desc_in.d + DistW'(1)) * SlabW'(Half);
    end else if (slab_take) begin
      slab_count_q <= slab_count_q + SlabW'(1);
    end
  end

  // ===========================================================================
  // Step accumulator and window control
  // ===========================================================================

  logic            pass_start;
  logic            peel_start;
  logic [AccW-1:0] pass_cost;
  logic [AccW-1:0] fuse_charge_q;
  logic [FusW-1:0] pass_fusions;
  logic            height_raise;
  logic            decide_grow;
  logic            first_pass_q;

  assign abort_fire = abort_i && running;
  // The result register adds a cycle, so the backstop fires one cycle before
  // the limit and its result still comes within the limit.
  assign backstop_hit = cycles_q + CycW'(1) == CycW'(desc_q.limit);
  assign backstop_fire = running && !abort_i && backstop_hit;
  assign pass_base_o = used_q + peel_q + AccW'(CostFinish);
  assign pass_cost     = ((pass_visits_i != '0) ? AccW'(CostGrowPass) : '0) +
      (pass_overflow_i ? AccW'(CostStop) : '0) + AccW'(pass_visits_i) * AccW'(CostVisit) +
      AccW'(pass_links_i) * AccW'(CostLink) + fuse_charge_q;

  // Entry charges of the running pass, the first carrying the pass start. The
  // peel charge of every tree edge at the largest height is kept as tree
  // edges and heights grow.
  assign height_raise = entry_valid_i && entry_height_i > height_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fuse_charge_q <= '0;
      pass_fusions  <= '0;
      height_q      <= '0;
      peel_q        <= '0;
    end else if (dispatch) begin
      height_q <= '0;
      peel_q   <= '0;
    end else begin
      if (pass_start) begin
        fuse_charge_q <= '0;
        pass_fusions  <= '0;
      end else if (entry_valid_i) begin
        fuse_charge_q <= fuse_charge_q + AccW'(CostFuse) + AccW'(CostLink) * AccW'(entry_links_i) +
            ((pass_fusions == '0) ? AccW'(CostFusePass) : '0);
        pass_fusions <= pass_fusions + FusW'(1);
      end
      if (height_raise) height_q <= entry_height_i;
      peel_q <= peel_q + (tree_valid_i ? AccW'(CostTree) + AccW'(CostLink) * AccW'(height_q) : '0) +
          (height_raise ? AccW'(CostLink) * (AccW'(tree_count_q) + AccW'(tree_valid_i)) : '0);
    end
  end

  assign pass_start = state_q == StDecide && decide_grow;
  assign peel_start = state_q == StDecide && !decide_grow;
  assign pass_start_o = pass_start;
  assign peel_start_o = peel_start;

  // growth goes on while an odd cluster and a frontier remain
  assign decide_grow = !overflow_q && !front_empty_i &&
      (first_pass_q ? defects_q != '0 : odd_i != '0);

  // A dispatch or an abort clears every unit at once, peeling included. The
  // units take clear_d and keep their own copy of clear_q, so that no unit
  // input reaches a RAM address without a flop. Because clear_d leaves the
  // unit, the abort port enters it at its last two gates.
  assign clear_d = dispatch || running && (abort_i || backstop_hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StScrubAll;
      desc_q         <= '0;
      tag_q          <= '0;
      used_q         <= '0;
      tree_count_q   <= '0;
      cycles_q       <= '0;
      overflow_q     <= 1'b0;
      stream_open_q  <= 1'b0;
      result_sent_q  <= 1'b0;
      aborted_q      <= 1'b0;
      defects_q      <= '0;
      stream_done_q  <= 1'b0;
      first_pass_q   <= 1'b0;
      find_to_peel_q <= 1'b0;
      scrub_left_q   <= '0;
      ready_o        <= 1'b0;
    end else begin
      if (running) cycles_q <= cycles_q + CycW'(1);
      if (tree_valid_i) tree_count_q <= tree_count_q + TreeW'(1);

      unique case (state_q)
        StScrubAll: begin
          if (scrub_wrap) begin
            state_q <= StIdle;
            ready_o <= 1'b1;
          end
        end

        StIdle: begin
          if (dispatch) begin
            state_q <= StStart;
            desc_q <= desc_in;
            // the loader keeps the only copy of the masks
            desc_q.art_lo <= '0;
            desc_q.art_hi <= '0;
            tag_q <= tag_q + TagW'(1);
            used_q <= AccW'(CostStart);
            tree_count_q <= '0;
            cycles_q <= CycW'(1);
            overflow_q <= 1'b0;
            stream_open_q <= 1'b1;
            result_sent_q <= 1'b0;
            aborted_q <= 1'b0;
            defects_q <= '0;
            stream_done_q <= 1'b0;
            first_pass_q <= 1'b1;
            find_to_peel_q <= 1'b0;
          end
        end

        StStart: begin
          if (count_last_i) state_q <= StLoad;
        end

        // The slab is charged with the masks once the load is complete.
        StLoad: begin
          if (load_taken_i) used_q <= used_q + AccW'(CostLoad);
          if (load_valid_i) defects_q <= defects_q + OddW'(1);
          if (load_end_i) begin
            stream_done_q <= 1'b1;
            stream_open_q <= 1'b0;
          end
          if (load_done) begin
            state_q <= StDecide;
            used_q  <= used_q + AccW'(art_pop_i) * AccW'(CostLoad) +
                AccW'(slab_need_q) * AccW'(CostSlab);
          end
        end

        StDecide: begin
          first_pass_q <= 1'b0;
          if (decide_grow) begin
            state_q <= StPass;
          end else begin
            state_q        <= StPeel;
            find_to_peel_q <= 1'b1;
            used_q         <= used_q + peel_q;
          end
        end

        StPass: begin
          if (pass_done_i) state_q <= StFuseWait;
        end

        StFuseWait: begin
          if (fuse_idle_i) begin
            state_q    <= StDecide;
            used_q     <= used_q + pass_cost;
            overflow_q <= pass_overflow_i;
          end
        end

        StPeel: begin
          if (peel_done_i) state_q <= StFinish;
        end

        // corrections still in the two register stages
        StFinish: begin
          if (!corr_busy) begin
            state_q       <= StDrain;
            result_sent_q <= 1'b1;
            used_q        <= used_q + AccW'(CostFinish);
          end
        end

        // the units are idle, or cleared after an abort
        StDrain: begin
          if (!clear_q && !grow_busy_i && fuse_idle_i && !fuse_valid_i && !corr_busy) begin
            state_q      <= StScrub;
            scrub_left_q <= ChunkW'(ScrubChunk);
          end
        end

        StScrub: begin
          scrub_left_q <= scrub_left_q - ChunkW'(1);
          if (scrub_left_q == ChunkW'(1)) state_q <= StIdle;
        end

        default: state_q <= StScrubAll;
      endcase

      // the stream of an aborted window is taken to its end
      if (stream_last_i) stream_open_q <= 1'b0;

      if (abort_fire || backstop_fire) begin
        state_q       <= StDrain;
        result_sent_q <= 1'b1;
        aborted_q     <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  logic result_pulse;
  logic result_aborted;
  logic result_backstop;

  assign result_pulse    = state_q == StFinish && !corr_busy && !result_sent_q ||
      abort_fire || backstop_fire;
  // A backstop result is unpeeled, so it carries the aborted bit and the
  // checker treats the copy as lost.
  assign result_aborted = abort_fire || backstop_fire;
  assign result_backstop = backstop_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
      result_o       <= '0;
    end else begin
      result_valid_o <= result_pulse;
      if (result_pulse) begin
        result_o.win <= desc_q.win;
        result_o.overflow <= overflow_q;
        result_o.backstop <= result_backstop;
        result_o.aborted <= result_aborted;
        result_o.steps <= StepW'(used_q + ((abort_fire || backstop_fire) ? '0 : AccW'(CostFinish)));
        result_o.grow_sig <= grow_sig_i;
        result_o.fuse_check <= fuse_check_i;
        result_o.peel_sig <= peel_sig_i;
        result_o.data_mask <= data_mask_i;
        result_o.cross_lo <= cross_lo_i;
        result_o.cross_hi <= cross_hi_i;
      end
    end
  end

  assign idle_o = state_q == StIdle;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
  default disable iff (!sbq_checking);

  // every entry is rewritten before the window tag comes round again
  initial begin
    assert (ScrubDivisor * ScrubChunk >= ScrubDepth);
    assert (ScrubDivisor < (1 << TagW));
  end

  scrub_within_tag_lap :
  assert property (@(posedge clk_i) laps_q <= LapW'(ScrubDivisor));

  dispatch_when_idle :
  assert property (@(posedge clk_i) dispatch_valid_i |-> idle_o);

  one_cycle_result :
  assert property (@(posedge clk_i) result_valid_o |=> !result_valid_o);

  scrub_units_idle :
  assert property (@(posedge clk_i) scrub_valid |-> !grow_busy_i && fuse_idle_i);

  // Cycles of each step kind against its cost: a growth pass with at least
  // one visit or stopped by the reservation, peeling with the result, and the
  // whole window.
  logic [CycW-1:0] pass_cycles_q;
  logic [CycW-1:0] peel_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_cycles_q <= '0;
      peel_cycles_q <= '0;
    end else begin
      pass_cycles_q <= pass_start ? CycW'(1) : pass_cycles_q + CycW'(1);
      peel_cycles_q <= peel_start ? CycW'(1) : peel_cycles_q + CycW'(1);
    end
  end

  pass_within_cost :
  assert property (@(posedge clk_i)
      state_q == StFuseWait && fuse_idle_i && (pass_visits_i != '0 || pass_overflow_i) |->
      32'(pass_cycles_q) + 32'(1) <= 32'(pass_cost))
  else $error("pass of %0d cycles, cost %0d", pass_cycles_q + 1, pass_cost);

  peel_within_cost :
  assert property (@(posedge clk_i)
      result_pulse && !abort_fire && !backstop_fire |->
      32'(peel_cycles_q) + 32'(2) <= 32'(peel_q) + CostFinish)
  else
    $error(
        "peeling of %0d cycles, %0d tree edges at height %0d",
        peel_cycles_q + 2,
        tree_count_q,
        height_q
    );

  window_within_steps :
  assert property (@(posedge clk_i)
      result_pulse && !abort_fire |->
      !backstop_fire && 32'(cycles_q) + 32'(1) <= 32'(used_q) + CostFinish)
  else
    $error(
        "result %0d cycles after the dispatch, %0d steps",
        32'(cycles_q) + 1,
        32'(used_q) + CostFinish
    );

  // The checks keep the steps within the limit once the load fits with the
  // stop and the finish.
  logic [AccW-1:0] load_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_used_q <= '0;
    end else if (state_q == StLoad && load_done) begin
      load_used_q <= used_q + AccW'(art_pop_i) * AccW'(CostLoad) +
          AccW'(slab_need_q) * AccW'(CostSlab);
    end
  end

  steps_within_limit :
  assert property (@(posedge clk_i)
      result_pulse && !abort_fire && !backstop_fire &&
      32'(load_used_q) + CostStop + CostFinish <= 32'(desc_q.limit) |->
      32'(used_q) + CostFinish <= 32'(desc_q.limit))
  else $error("%0d steps past the limit %0d", 32'(used_q) + CostFinish, desc_q.limit);

  // the largest height grows by one at most, and the peel charge follows it
  height_step :
  assert property (@(posedge clk_i) height_raise |-> 32'(entry_height_i) == 32'(height_q) + 1);

  peel_charge :
  assert property (@(posedge clk_i)
      32'(peel_q) == 32'(tree_count_q) * (CostTree + CostLink * 32'(height_q)));

  entries_from_queue :
  assert property (@(posedge clk_i)
      state_q == StFuseWait && fuse_idle_i |-> 32'(pass_fusions) <= 32'(pass_queued_i));

  // the neighbour logic is as wide as D_MAX
  distance_within_build :
  assert property (@(posedge clk_i) dispatch |-> desc_in.d <= DistW'(DMax));

  // the accumulator and the reservation are sized to hold every sum
  work_within_width :
  assert property (@(posedge clk_i)
      state_q == StFuseWait && fuse_idle_i |-> 33'(used_q) + 33'(pass_cost) < 33'(1) << AccW);

  check_within_width :
  assert property (@(posedge clk_i)
      pass_start |-> 33'(used_q) + 33'(peel_q) + 33'(CostFinish) +
      33'(CostGrowPass + CostVisit + CostLink * LinkMax + CostStop) < 33'(1) << AccW);

  // slab words of a circuit-level window only, each counted once
  slab_in_circuit_load :
  assert property (@(posedge clk_i)
      slab_take && !dispatch |-> desc_q.graph == GraphCircuit && slab_count_q < slab_need_q);

  slab_in_dispatch_circuit :
  assert property (@(posedge clk_i) slab_take && dispatch |-> desc_in.graph == GraphCircuit);

  slab_none_outside_load :
  assert property (@(posedge clk_i)
      slab_valid_i && !aborted_q |-> dispatch || state_q inside {StStart, StLoad});

  // The load charge covers the slab only while the slab stream has begun by
  // the first cycle in which a defect beat can be taken and runs without a
  // gap.
  slab_by_first_load_cycle :
  assert property (@(posedge clk_i)
      state_q == StStart && count_last_i |=>
      state_q != StLoad || aborted_q || desc_q.graph != GraphCircuit ||
      slab_count_q != '0 || slab_take)
  else $error("first slab word later than the first defect beat could be taken");

  slab_without_gap :
  assert property (@(posedge clk_i)
      state_q inside {StStart, StLoad} && !aborted_q && slab_count_q != '0 &&
      slab_count_q != slab_need_q |-> slab_valid_i)
  else $error("gap in the slab stream after %0d words", slab_count_q);

  // the clear follows every dispatch, abort and backstop
  clear_on_every_stop :
  assert property (@(posedge clk_i) clear_d == (dispatch || abort_fire || backstop_fire));

  aborted_result_at_once :
  assert property (@(posedge clk_i) abort_fire |=> result_valid_o && result_o.aborted);
`endif

endmodule
