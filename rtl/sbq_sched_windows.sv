// =============================================================================
// sbq_sched_windows.sv : A, B and F window creation and epochs
// =============================================================================

`include "sbq_assert.svh"

module sbq_sched_windows
  import sbq_pkg::*;
#(
    parameter  sbq_cfg_t    Cfg         = SbqCfgDefault,
    parameter  type         round_evt_t = logic,
    parameter  type         epoch_t     = logic,
    parameter  type         rb_range_t  = logic,
    parameter  type         record_t    = logic,
    localparam int unsigned NumEngines  = Cfg.NUM_ENGINES,
    localparam int unsigned Entries     = Cfg.WIN_ENTRIES,
    localparam int unsigned WinW        = Cfg.WIN_W,
    localparam int unsigned EngW        = Cfg.ENG_W
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // ingest
    input  logic                                  evt_valid_i,
    input  round_evt_t                            evt_i,
    // table state
    input  logic       [   Entries-1:0]           free_i,
    input  logic       [NumEngines-1:0]           eligible_i,
    output logic                                  busy_o,
    // release timer
    output logic                                  epoch_valid_o,
    output epoch_t                                epoch_o,
    input  logic                                  rel_free_i,
    input  logic       [ Cfg.REL_W-1:0]           rel_free_id_i,
    // new windows at an A close
    output logic                                  create_o,
    output logic       [           1:0][WinW-1:0] new_a_win_o,
    output logic       [           1:0][WinW-1:0] new_b_win_o,
    output logic       [    CycleW-1:0]           deadline_a_o,
    output logic       [      EngW-1:0]           first_engine_a_o,
    // pending B windows
    output logic                                  pending_o,
    output logic       [           1:0][WinW-1:0] pending_win_o,
    output logic       [ Cfg.REL_W-1:0]           pending_rel_o,
    output logic       [    CycleW-1:0]           pending_deadline_o,
    output logic       [      EngW-1:0]           pending_first_eng_o,
    // F windows at a closing packet or an abort
    output logic                                  end_o,
    output logic                                  alone_o,
    // records of the A or F windows of an event, and of the B windows in the
    // cycle after their close
    output record_t    [           1:0]           record_o,
    output record_t    [           1:0]           record_late_o,
    // ranges of windows that will never exist
    output logic                                  phantom_valid_o,
    output rb_range_t                             phantom_o,
    input  logic                                  phantom_take_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SlotW = Cfg.SLOT_W;
  localparam int unsigned LayerW = Cfg.LAYER_W;
  localparam int unsigned DefectW = Cfg.DEFECT_W;
  localparam int unsigned PhaseW = DistW + 1;
  localparam int unsigned SizeW = $clog2(Cfg.D_MAX + 1);
  localparam int unsigned NewWindows = 4;
  localparam int unsigned Phantoms = 6;

  function automatic logic [WinW-1:0] lowest(logic [Entries-1:0] mask);
    lowest = '0;
    for (int w = Entries - 1; w >= 0; w--) begin
      if (mask[w]) lowest = WinW'(w);
    end
  endfunction

  function automatic logic [WinW-1:0] highest(logic [Entries-1:0] mask);
    highest = '0;
    for (int w = 0; w < Entries; w++) begin
      if (mask[w]) highest = WinW'(w);
    end
  endfunction

  function automatic logic [EngW-1:0] next_engine(logic [EngW-1:0] from,
                                                  logic [NumEngines-1:0] mask);
    logic found;
    next_engine = from;
    found       = 1'b0;
    for (int step = 1; step <= NumEngines; step++) begin
      int unsigned engine;
      engine = 32'(from) + 32'(step);
      if (engine >= NumEngines) engine = engine - NumEngines;
      if (!found && mask[engine]) begin
        next_engine = EngW'(engine);
        found       = 1'b1;
      end
    end
  endfunction

  // ===========================================================================
  // Event input register
  // ===========================================================================

  logic       evt_valid_q;
  round_evt_t evt_q;

  // The event is reset too, because the epoch built from it reaches the
  // release timer's spacing compare before the first event arrives.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q       <= '0;
    end else begin
      evt_valid_q <= evt_valid_i;
      if (evt_valid_i) evt_q <= evt_i;
    end
  end

  // ===========================================================================
  // Experiment state
  // ===========================================================================

  logic                                exp_active_q;
  xcfg_t                               xcfg_q;
  logic  [    PhaseW-1:0]              phase_last_q;
  logic  [    PhaseW-1:0]              phase_q;
  logic  [    CycleW-1:0]              b_offset_q;
  logic  [    CycleW-1:0]              a_offset_q;
  logic  [     SlotW-1:0]              slot_old_q;
  logic  [     SlotW-1:0]              slot_new_q;
  logic  [     SlotW-1:0]              last_slot_q;
  logic  [    RoundW-1:0]              round_commit_first_q;
  logic  [    RoundW-1:0]              round_commit_last_q;
  logic  [    RoundW-1:0]              round_new_q;
  logic  [    RoundW-1:0]              round_old_q;
  logic  [    RoundW-1:0]              last_round_q;
  logic  [           1:0][DefectW-1:0] defects_old_q;
  logic  [           1:0][DefectW-1:0] defects_new_q;
  logic  [    LayerW-1:0]              layers_old_q;
  logic  [    LayerW-1:0]              layers_new_q;
  logic                                new_open_q;
  logic                                pending_q;
  logic  [           1:0][   WinW-1:0] pending_win_q;
  logic  [    EpochW-1:0]              epoch_count_q;
  logic  [      EngW-1:0]              rotation_q;
  logic  [NumEngines-1:0]              eligible_q;
  logic                                double_step_q;

  // ===========================================================================
  // Event decode
  // ===========================================================================

  logic                                is_round;
  logic                                is_first;
  logic                                is_next;
  logic                                is_end;
  logic                                is_closing;
  logic  [    PhaseW-1:0]              phase_cur;
  logic                                at_upper;
  logic                                a_close;
  logic  [           1:0][DefectW-1:0] count;
  logic  [           1:0]              readout_layer;

  assign is_round   = evt_valid_q && evt_q.kind == EvtRound;
  assign is_first   = is_round && evt_q.first;
  assign is_next    = is_round && !evt_q.first && exp_active_q;
  assign is_closing = evt_q.kind == EvtClosing;
  assign is_end     = evt_valid_q && (is_closing || evt_q.kind == EvtAbort) && exp_active_q;
  assign phase_cur  = (phase_q == phase_last_q) ? '0 : phase_q + 1'b1;
  assign at_upper   = is_next && phase_cur == PhaseW'(xcfg_q.c);
  assign a_close    = is_next && phase_cur == phase_last_q;
  assign count[0]   = DefectW'(evt_q.count_x);
  assign count[1]   = DefectW'(evt_q.count_z);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      readout_layer[b] = is_closing && (basis_e'(b) == xcfg_q.readout_basis);
    end
  end

  // Values of this round's upper buffer start, seen through the round that
  // starts it: with U = 1 the upper buffer starts at the A close itself.
  logic [ SlotW-1:0]              slot_new_eff;
  logic [RoundW-1:0]              round_new_eff;
  logic [LayerW-1:0]              layers_new_eff;
  logic [LayerW-1:0]              layers_old_eff;
  logic [       1:0][DefectW-1:0] defects_new_eff;
  logic [       1:0][DefectW-1:0] defects_old_eff;

  always_comb begin
    slot_new_eff   = at_upper ? evt_q.slot : slot_new_q;
    round_new_eff  = at_upper ? evt_q.round : round_new_q;
    layers_new_eff = at_upper ? LayerW'(1) : layers_new_q + 1'b1;
    layers_old_eff = layers_old_q + 1'b1;
    for (int b = 0; b < 2; b++) begin
      defects_new_eff[b] = (at_upper ? '0 : defects_new_q[b]) + count[b];
      defects_old_eff[b] = defects_old_q[b] + count[b];
    end
  end

  // ===========================================================================
  // Entry allocation
  // ===========================================================================

  // X windows take the two lowest free entries and Z windows the two highest,
  // which keeps the search two levels deep. Four free entries are promised by
  // win_free_o, so the two sets never meet.
  logic [WinW-1:0] alloc_low0;
  logic [WinW-1:0] alloc_low1;
  logic [WinW-1:0] alloc_high0;
  logic [WinW-1:0] alloc_high1;
  logic [1:0][WinW-1:0] new_a_win;
  logic [1:0][WinW-1:0] new_b_win;

  always_comb begin
    logic [Entries-1:0] low_rest;
    logic [Entries-1:0] high_rest;
    alloc_low0  = lowest(free_i);
    alloc_high0 = highest(free_i);
    low_rest    = free_i;
    high_rest   = free_i;
    low_rest[alloc_low0]   = 1'b0;
    high_rest[alloc_high0] = 1'b0;
    alloc_low1  = lowest(low_rest);
    alloc_high1 = highest(high_rest);
  end

  assign new_a_win[0] = alloc_low0;
  assign new_b_win[0] = alloc_low1;
  assign new_a_win[1] = alloc_high0;
  assign new_b_win[1] = alloc_high1;

  // ===========================================================================
  // Window records
  // ===========================================================================

  logic    [  EngW-1:0] engine_next1;
  logic    [  EngW-1:0] engine_next2;
  logic    [CycleW-1:0] deadline_a;
  logic    [CycleW-1:0] deadline_b;
  logic                 alone;
  record_t [       1:0] rec_a;
  record_t [       1:0] rec_f;
  record_t [       1:0] rec_p;

  // Fields that every window record of the experiment fills the same way.
  // Only the configuration fields that a record holds are read from cfg.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_t window_record(
      xcfg_t cfg, logic [LayerW-1:0] layers, logic [SlotW-1:0] first_slot,
      logic [RoundW-1:0] first_round, logic [RoundW-1:0] last_round, logic [DefectW-1:0] defects);
    record_t record;
    record                     = '0;
    record.graph               = cfg.graph;
    record.weight_bank         = cfg.weight_bank;
    record.layers              = layers;
    record.first_slot          = first_slot;
    record.section.first_round = first_round;
    record.section.last_round  = last_round;
    record.section.d           = SizeW'(cfg.d);
    record.c                   = SizeW'(cfg.c);
    record.u                   = SizeW'(cfg.u);
    record.w_space             = cfg.w_space;
    record.w_time              = cfg.w_time;
    record.budget              = cfg.budget;
    record.defects             = defects;
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign engine_next1 = next_engine(rotation_q, eligible_q);
  assign engine_next2 = next_engine(engine_next1, eligible_q);
  assign deadline_a   = evt_q.cycle + a_offset_q;
  assign deadline_b   = evt_q.cycle + b_offset_q;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      // A_k
      rec_a[b] = window_record(
        xcfg_q,
        layers_old_eff,
        slot_old_q,
        round_commit_first_q,
        round_commit_last_q,
        defects_old_eff[b]
      );
      rec_a[b].a_first = !pending_q;
      rec_a[b].lower_open = pending_q || (basis_e'(b) != xcfg_q.init_basis);
      rec_a[b].upper_open = 1'b1;
      rec_a[b].section.lo_target_en = pending_q;
      rec_a[b].section.lo_target = pending_win_q[b];
      rec_a[b].section.hi_target_en = 1'b1;
      rec_a[b].section.hi_target = new_b_win[b];

      // F, either taking over B_k or alone
      rec_f[b] = window_record(
        xcfg_q,
        layers_old_q + LayerW'(readout_layer[b]),
        slot_old_q,
        round_old_q,
        readout_layer[b] ? evt_q.round : last_round_q,
        defects_old_q[b] + (readout_layer[b] ? count[b] : '0)
      );
      rec_f[b].lower_open = !pending_q && (basis_e'(b) != xcfg_q.init_basis);
      rec_f[b].upper_open = !readout_layer[b];
      rec_f[b].aborted = !is_closing;

      // B_k in the cycle after its close, from the state that the close left
      rec_p[b] = window_record(xcfg_q, layers_old_q, slot_old_q, round_old_q, last_round_q,
                               defects_old_q[b]);
    end
  end

  assign alone = !pending_q;

  // ===========================================================================
  // Epoch allocation
  // ===========================================================================

  always_comb begin
    epoch_valid_o         = a_close || is_end;
    epoch_o               = '0;
    epoch_o.rel           = rel_free_id_i;
    epoch_o.release_cycle = evt_q.cycle + CycleW'(xcfg_q.latency);
    epoch_o.stamp         = evt_q.stamp;
    epoch_o.round         = evt_q.round;
    epoch_o.final_epoch   = is_end;
    epoch_o.aborted       = is_end && !is_closing;
    epoch_o.d             = xcfg_q.d;
    epoch_o.graph         = xcfg_q.graph;
    epoch_o.weight_bank   = xcfg_q.weight_bank;
    epoch_o.epoch         = epoch_count_q;
    epoch_o.sections      = (a_close && pending_q) ? 3'd4 : 3'd2;
  end

  // ===========================================================================
  // Experiment state update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_active_q         <= 1'b0;
      xcfg_q               <= '0;
      phase_last_q         <= '0;
      phase_q              <= '0;
      b_offset_q           <= '0;
      a_offset_q           <= '0;
      slot_old_q           <= '0;
      slot_new_q           <= '0;
      last_slot_q          <= '0;
      round_commit_first_q <= '0;
      round_commit_last_q  <= '0;
      round_new_q          <= '0;
      round_old_q          <= '0;
      last_round_q         <= '0;
      defects_old_q        <= '0;
      defects_new_q        <= '0;
      layers_old_q         <= '0;
      layers_new_q         <= '0;
      new_open_q           <= 1'b0;
      pending_q            <= 1'b0;
      pending_win_q        <= '0;
      epoch_count_q        <= '0;
      rotation_q           <= '0;
      eligible_q           <= '0;
      double_step_q        <= 1'b0;
    end else begin
      eligible_q    <= eligible_i;
      double_step_q <= $countones(eligible_q) > 7;
      // The A offset trails the B offset by a cycle. An A close is at least one
      // round after round 0, so it always sees the value of this experiment.
      a_offset_q    <= b_offset_q - CycleW'(xcfg_q.budget);

      if (is_first) begin
        exp_active_q         <= 1'b1;
        xcfg_q               <= evt_q.xcfg;
        phase_last_q         <= PhaseW'(evt_q.xcfg.c) + PhaseW'(evt_q.xcfg.u) - 1'b1;
        phase_q              <= '0;
        b_offset_q           <= CycleW'(evt_q.xcfg.latency) - CycleW'(Tail);
        slot_old_q           <= evt_q.slot;
        last_slot_q          <= evt_q.slot;
        round_commit_first_q <= evt_q.round;
        round_commit_last_q  <= evt_q.round;
        round_old_q          <= evt_q.round;
        last_round_q         <= evt_q.round;
        defects_old_q        <= count;
        layers_old_q         <= LayerW'(1);
        new_open_q           <= 1'b0;
        pending_q            <= 1'b0;
        epoch_count_q        <= '0;
      end else if (is_next) begin
        phase_q       <= phase_cur;
        last_slot_q   <= evt_q.slot;
        last_round_q  <= evt_q.round;
        slot_new_q    <= slot_new_eff;
        round_new_q   <= round_new_eff;
        layers_new_q  <= layers_new_eff;
        defects_new_q <= defects_new_eff;
        new_open_q    <= new_open_q || at_upper;
        if (phase_cur == '0) begin
          round_commit_first_q <= evt_q.round;
        end
        if (phase_cur == PhaseW'(xcfg_q.c) - 1'b1) begin
          round_commit_last_q <= evt_q.round;
        end
        if (a_close) begin
          slot_old_q    <= slot_new_eff;
          round_old_q   <= round_new_eff;
          defects_old_q <= defects_new_eff;
          layers_old_q  <= layers_new_eff;
          new_open_q    <= 1'b0;
          pending_q     <= 1'b1;
          pending_win_q <= new_b_win;
          epoch_count_q <= epoch_count_q + 1'b1;
          rotation_q    <= double_step_q ? engine_next2 : engine_next1;
        end else begin
          defects_old_q <= defects_old_eff;
          layers_old_q  <= layers_old_eff;
        end
      end else if (is_end) begin
        exp_active_q <= 1'b0;
        pending_q    <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Phantom releases
  // ===========================================================================

  // Windows that will now never exist still hold covers on slots already
  // written: the lower buffer of A_(k+1) once, and rounds past the next
  // upper buffer start twice (B_(k+1) and A_(k+2)).

  logic        [Phantoms-1:0] phantom_valid_q;
  rb_range_t   [Phantoms-1:0] phantom_q;
  logic        [Phantoms-1:0] phantom_load;
  rb_range_t   [Phantoms-1:0] phantom_d;
  int unsigned                phantom_index;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      phantom_load[3*b]    = is_end && pending_q;
      phantom_d[3*b]       = '0;
      phantom_d[3*b].basis = basis_e'(b);
      phantom_d[3*b].first = slot_old_q;
      phantom_d[3*b].count = LayerW'(xcfg_q.u);
      for (int copy = 1; copy <= 2; copy++) begin
        phantom_load[3*b+copy]    = is_end && new_open_q;
        phantom_d[3*b+copy]       = '0;
        phantom_d[3*b+copy].basis = basis_e'(b);
        phantom_d[3*b+copy].first = slot_new_q;
        phantom_d[3*b+copy].count = layers_new_q;
      end
    end
  end

  always_comb begin
    phantom_index = 0;
    for (int p = Phantoms - 1; p >= 0; p--) begin
      if (phantom_valid_q[p]) phantom_index = p;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phantom_valid_q <= '0;
    end else begin
      if (phantom_take_i) begin
        phantom_valid_q[phantom_index] <= 1'b0;
      end
      for (int p = 0; p < Phantoms; p++) begin
        if (phantom_load[p]) phantom_valid_q[p] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Phantoms; p++) begin
      if (phantom_load[p]) phantom_q[p] <= phantom_d[p];
    end
  end

  assign phantom_valid_o     = |phantom_valid_q;
  assign phantom_o           = phantom_q[phantom_index];

  // ===========================================================================
  // Outputs toward the table
  // ===========================================================================

  assign busy_o              = evt_valid_q;
  assign create_o            = a_close;
  assign end_o               = is_end;
  assign pending_o           = pending_q;
  assign pending_win_o       = pending_win_q;
  assign new_a_win_o         = new_a_win;
  assign new_b_win_o         = new_b_win;
  assign deadline_a_o        = deadline_a;
  assign first_engine_a_o    = rotation_q;
  assign alone_o             = alone;
  assign record_o            = a_close ? rec_a : rec_f;
  assign record_late_o       = rec_p;
  assign pending_rel_o       = rel_free_id_i;
  assign pending_deadline_o  = deadline_b;
  assign pending_first_eng_o = engine_next1;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  a_room_for_windows :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) a_close |-> $countones(
      free_i
  ) >= NewWindows);

  a_room_for_f :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) is_end && !pending_q |-> $countones(
      free_i
  ) >= 2);

  a_phantom_room :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) is_end |-> phantom_valid_q == '0);

  a_epoch_entry :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) epoch_valid_o |-> rel_free_i);

  // one epoch per closing event, released L after its closing beat
  a_epoch_at_close :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    epoch_valid_o |-> evt_valid_q && !(a_close && is_end) &&
      epoch_o.release_cycle == evt_q.cycle + CycleW'(xcfg_q.latency));

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) is_first |-> !exp_active_q);

  // the late B record is the one that its close would have written
  record_t [1:0] rec_b;
  record_t [1:0] rec_b_q;
  logic          a_close_q;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      rec_b[b] = window_record(xcfg_q, layers_new_eff, slot_new_eff, round_new_eff, evt_q.round,
                               defects_new_eff[b]);
    end
  end

  always_ff @(posedge clk_i) begin
    rec_b_q   <= rec_b;
    a_close_q <= a_close;
  end

  a_late_record :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) a_close_q |-> rec_p == rec_b_q);

  a_closing_slot :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    is_end && is_closing |->
      evt_q.slot == ((last_slot_q == SlotW'(Cfg.RING_SLOTS - 1)) ? '0 : last_slot_q + 1'b1));
`endif

endmodule
