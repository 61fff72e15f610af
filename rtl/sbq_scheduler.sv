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
  localparam int unsigned Vpl = Cfg.VPL;
  localparam int unsigned SizeW = $clog2(Cfg.D_MAX + 1);
  localparam int unsigned FreeCountW = $clog2(Entries + 1);
  localparam int unsigned ChunkW = 32;
  localparam int unsigned ArtBits = 2 * Vpl;
  localparam int unsigned Chunks = (ArtBits + ChunkW - 1) / ChunkW;
  localparam int unsigned ChunkCntW = $clog2(ChunkW + 1);
  localparam int unsigned ArtCountW = $clog2(ArtBits + 1);
  localparam int unsigned NeedBase = CostStart + CostFinish + DispatchSlack;
  localparam int unsigned NewWindows = 4;

  // largest load need
  localparam int unsigned NeedMax = NeedBase + CostLoad * ((1 << DefectW) - 1 + ArtBits);
  localparam int unsigned NeedW = $clog2(NeedMax + 1);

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
  localparam int unsigned ScrubDepth = (Cfg.LAYERS_MAX + 1) * Vpl;
  localparam int unsigned ScrubCycles = (ScrubDepth + ScrubDivisor - 1) / ScrubDivisor;
  localparam int unsigned WaitMargin = PickLatency + 2 * ScrubCycles + AbortCycles + 64;

  // ===========================================================================
  // Window table
  // ===========================================================================

  typedef enum logic [2:0] {
    EntFree     = 3'd0,
    EntClear    = 3'd1,
    EntWait     = 3'd2,
    EntQualify  = 3'd3,
    EntReady    = 3'd4,
    EntPicked   = 3'd5,
    EntLaunched = 3'd6,
    EntRelease  = 3'd7
  } entry_state_e;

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

  entry_state_e               state_q      [Entries];
  table_t                     entry_q      [Entries];
  logic         [  TimeW-1:0] latest_q     [Entries];
  logic         [Entries-1:0] hopeless_q;
  logic         [Entries-1:0] expired_q;

  logic         [Entries-1:0] free_mask;
  logic         [Entries-1:0] clear_mask;
  logic         [Entries-1:0] wait_mask;
  logic         [Entries-1:0] ready_mask;
  logic         [Entries-1:0] release_mask;

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      free_mask[w]    = state_q[w] == EntFree;
      clear_mask[w]   = state_q[w] == EntClear;
      wait_mask[w]    = state_q[w] == EntWait;
      ready_mask[w]   = state_q[w] == EntReady;
      release_mask[w] = state_q[w] == EntRelease;
    end
  end

  function automatic logic [WinW-1:0] lowest(logic [Entries-1:0] mask);
    lowest = '0;
    for (int w = Entries - 1; w >= 0; w--) begin
      if (mask[w]) lowest = WinW'(w);
    end
  endfunction

  // full cycle of a table time, from the current cycle
  function automatic logic [CycleW-1:0] widen(logic [TimeW-1:0] time_low, logic [CycleW-1:0] now);
    logic [TimeW-1:0] ahead;
    ahead = time_low - now[TimeW-1:0];
    widen = now + {{(CycleW - TimeW) {ahead[TimeW-1]}}, ahead};
  endfunction

  // The launch carries only some fields of the entry.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic win_info_t launch_info(logic [WinW-1:0] win, table_t entry, section_t section,
                                            win_flags_t carry, logic [CycleW-1:0] deadline);
    /* verilator lint_on UNUSEDSIGNAL */
    launch_info              = '0;
    launch_info.win          = win;
    launch_info.basis        = entry.basis;
    launch_info.kind         = entry.kind;
    launch_info.rel          = entry.rel;
    launch_info.section      = {entry.kind == WinA, entry.basis == BasisZ};
    launch_info.first_round  = section.first_round;
    launch_info.last_round   = section.last_round;
    launch_info.d            = DistW'(section.d);
    launch_info.deadline     = deadline;
    launch_info.carry        = carry;
    launch_info.lo_target_en = section.lo_target_en;
    launch_info.lo_target    = section.lo_target;
    launch_info.hi_target_en = section.hi_target_en;
    launch_info.hi_target    = section.hi_target;
  endfunction

  // Flags that a B or F window carries from its A neighbours. They are read
  // from the handoff with the record, and hold from the qualify on because
  // both neighbours have handed off by then. The carry reads only some
  // fields of the entry and the record.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic win_flags_t carry(table_t entry, record_t record, win_flags_t handed);
    /* verilator lint_on UNUSEDSIGNAL */
    carry         = (entry.kind != WinA && !entry.alone) ? handed : '0;
    carry.aborted = carry.aborted || record.aborted;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q         <= '0;
      ready_q        <= '0;
      result_valid_q <= '0;
      eligible_q     <= '0;
    end else begin
      idle_q         <= idle_i;
      ready_q        <= ready_i;
      result_valid_q <= result_valid_i;
      eligible_q     <= eng_en_i & ~retired_i;
    end
  end

  // The round buffer's port ready falls only when a request is taken, so a
  // ready seen last cycle with no request since still holds now.
  logic [1:0] rd_ready_q;
  logic [1:0] rd_taken_q;
  logic [1:0] rd_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ready_q <= '0;
      rd_taken_q <= '0;
    end else begin
      rd_ready_q <= rd_req_ready_i;
      rd_taken_q <= rd_req_valid_o;
    end
  end

  assign rd_free = rd_ready_q & ~rd_taken_q;

  // ===========================================================================
  // Window creation
  // ===========================================================================

  logic                             evt_busy;
  logic                             a_close;
  logic                             is_end;
  logic                             pending;
  logic      [       1:0][WinW-1:0] pending_win;
  logic      [       1:0][WinW-1:0] new_a_win;
  logic      [       1:0][WinW-1:0] new_b_win;
  logic      [CycleW-1:0]           deadline_a;
  logic      [  EngW-1:0]           first_engine_a;
  logic                             alone_f;
  record_t   [       1:0]           record_event;
  record_t   [       1:0]           record_late_new;
  logic      [  RelW-1:0]           pending_rel;
  logic      [CycleW-1:0]           pending_deadline;
  logic      [  EngW-1:0]           pending_first_engine;
  logic                             phantom_valid;
  rb_range_t                        phantom;
  logic                             phantom_take;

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
  // Record port
  // ===========================================================================

  // One read per cycle, data in the next. The pick comes first, then the
  // qualify read stage, a not-decoded launch and a range release.
  logic    [WinW-1:0] record_win;
  logic               record_idle;
  record_t            record;

  // ===========================================================================
  // Release of round-buffer ranges
  // ===========================================================================

  // A window's range is read from its record, so it leaves a cycle after its
  // entry is freed. A phantom range waits in that cycle.
  logic               window_release;
  logic    [WinW-1:0] release_win;
  logic               release_q;
  basis_e             release_basis_q;

  assign release_win    = lowest(release_mask);
  assign phantom_take   = phantom_valid && !release_q;
  assign window_release = !phantom_valid && |release_mask && record_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_o <= 1'b0;
      release_q   <= 1'b0;
    end else begin
      rel_valid_o <= phantom_take || release_q;
      release_q   <= window_release;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_release) begin
      release_basis_q <= entry_q[release_win].basis;
    end
    if (release_q) begin
      rel_o       <= '0;
      rel_o.basis <= release_basis_q;
      rel_o.first <= record.first_slot;
      rel_o.count <= record.layers;
    end else if (phantom_take) begin
      rel_o <= phantom;
    end
  end

  // ===========================================================================
  // Handoff slot clear
  // ===========================================================================

  assign clear_valid_o = |clear_mask;
  assign clear_win_o   = lowest(clear_mask);

  // ===========================================================================
  // Qualify pipeline
  // ===========================================================================

  // Once its dependencies are met, a window's artificial masks are read to
  // count the entries of its load. The need and the latest dispatch cycle
  // are then fixed for the life of the window.
  logic [Entries-1:0] deps_met;
  logic [Entries-1:0] qualify_mask;

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      unique case (entry_q[w].kind)
        WinA:    deps_met[w] = 1'b1;
        WinB:    deps_met[w] = lo_ok_i[w] && hi_ok_i[w];
        default: deps_met[w] = entry_q[w].alone || lo_ok_i[w];
      endcase
      qualify_mask[w] = wait_mask[w] && deps_met[w] && entry_q[w].has_epoch;
    end
  end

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

  logic                                       pick_port;
  logic                                       read_go;
  logic                                       read_load;
  logic           [  WinW-1:0]                qualify_win;
  logic                                       qualify_take;
  logic           [ TimeW-1:0]                latest_new;
  logic                                       hopeless_done_q;

  // The pick owns the handoff and record read ports in the cycle it reports
  // a window.
  assign read_go      = !pick_port;
  assign read_load    = !read_stage_q.valid || read_go;
  assign qualify_win  = lowest(qualify_mask);
  assign qualify_take = read_load && |qualify_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_stage_q  <= '0;
      count_stage_q <= '0;
      sum_stage_q   <= '0;
      need_stage_q  <= '0;
      done_stage_q  <= '0;
    end else begin
      if (read_load) begin
        read_stage_q.valid <= qualify_take;
        read_stage_q.win   <= qualify_win;
        read_stage_q.art   <= entry_q[qualify_win].kind != WinA && !entry_q[qualify_win].alone;
      end
      count_stage_q       <= read_stage_q;
      count_stage_q.valid <= read_stage_q.valid && read_go;
      sum_stage_q.valid   <= count_stage_q.valid;
      sum_stage_q.win     <= count_stage_q.win;
      need_stage_q        <= sum_stage_q;
      done_stage_q        <= need_stage_q;
    end
  end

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

  always_ff @(posedge clk_i) begin
    chunk_count_q  <= chunk_count;
    defects_sum_q  <= record.defects;
    budget_sum_q   <= record.budget;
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
    need_part_q <= NeedW'(NeedBase) + NeedW'(CostLoad) * NeedW'(art_count);
  end

  // need of the load
  logic [NeedW-1:0] need_total;

  assign need_total = need_part_q + NeedW'(CostLoad) * NeedW'(defects_need_q);

  always_ff @(posedge clk_i) begin
    need_total_q <= need_total;
    hopeless_done_q <= (BudgetW + 1)'(need_total) > (BudgetW + 1)'(budget_need_q);
  end

  // latest dispatch cycle
  assign latest_new = entry_q[done_stage_q.win].deadline - TimeW'(need_total_q);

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

  // ===========================================================================
  // Expiry and not-decoded release
  // ===========================================================================

  // A window runs out of room once the look-ahead cycle reaches its latest
  // dispatch cycle, and of patience once the wait cycle does. Both happen
  // once, as the cycle counter steps by one, so each is a flag set by
  // an equal compare. The flags start with one subtraction at the done stage,
  // against the look-ahead and wait cycles of the next cycle.
  logic [  TimeW-1:0] cycle_ahead_q;
  logic [  TimeW-1:0] cycle_urgent_q;
  logic [  TimeW-1:0] cycle_wait_q;
  logic [Entries-1:0] late_q;
  logic [Entries-1:0] urgent_q;
  logic [Entries-1:0] waited_q;
  logic [  TimeW-1:0] late_start;
  logic [  TimeW-1:0] urgent_start;
  logic [  TimeW-1:0] waited_start;
  logic [Entries-1:0] patient;

  assign late_start   = latest_new + ~cycle_ahead_q;
  assign urgent_start = latest_new + ~cycle_urgent_q;
  assign waited_start = latest_new + ~cycle_wait_q;
  assign patient      = ~waited_q;

  logic            undecoded_launch;
  logic [WinW-1:0] undecoded_win;
  logic            fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_ahead_q  <= '0;
      cycle_urgent_q <= '0;
      cycle_wait_q   <= '0;
      expired_q      <= '0;
      late_q         <= '0;
      urgent_q       <= '0;
      waited_q       <= '0;
    end else begin
      cycle_ahead_q  <= cycle_i[TimeW-1:0] + TimeW'(PickLatency + 1);
      cycle_urgent_q <= cycle_i[TimeW-1:0] + TimeW'(PickLatency + UrgentLead + 1);
      cycle_wait_q   <= cycle_i[TimeW-1:0] + TimeW'(WaitMargin + 1);
      for (int w = 0; w < Entries; w++) begin
        expired_q[w] <= ready_mask[w] && (hopeless_q[w] || late_q[w]);
        if (done_stage_q.valid && done_stage_q.win == WinW'(w)) begin
          late_q[w]   <= late_start[TimeW-1];
          urgent_q[w] <= urgent_start[TimeW-1];
          waited_q[w] <= waited_start[TimeW-1];
        end else begin
          late_q[w]   <= late_q[w] || latest_q[w] == cycle_ahead_q;
          urgent_q[w] <= urgent_q[w] || latest_q[w] == cycle_urgent_q;
          waited_q[w] <= waited_q[w] || latest_q[w] == cycle_wait_q;
        end
      end
    end
  end

  // A window that can no longer be dispatched leaves as not decoded once its
  // record has been read, a cycle after this choice. It stays ready in that
  // cycle, so its state changes with the launch, and it is kept out of the
  // next choice and the pick. A candidate of the pick in flight waits for
  // its result, because the pick started while the window still had room.
  logic               undecoded_q;
  logic [   WinW-1:0] undecoded_win_q;
  logic [Entries-1:0] undecoded_hold;
  logic [Entries-1:0] undecoded_cand;
  logic [Entries-1:0] in_pick;

  assign undecoded_hold   = undecoded_q ? Entries'(1) << undecoded_win_q : '0;
  assign undecoded_cand   = expired_q & ready_mask & ~undecoded_hold & ~in_pick;
  assign undecoded_win    = lowest(undecoded_cand);
  assign undecoded_launch = |undecoded_cand && !pick_port && !read_stage_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      undecoded_q <= 1'b0;
    end else begin
      undecoded_q <= undecoded_launch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (undecoded_launch) begin
      undecoded_win_q <= undecoded_win;
    end
  end

  // ===========================================================================
  // Pick
  // ===========================================================================

  logic                             pick_busy_q;
  logic                             pick_blind_q;
  logic                             pick_start;
  logic                             pick_wake;
  logic                             pick_restart;
  logic                             pick_go;
  logic [   Entries-1:0]            pick_cand_q;
  logic [   Entries-1:0]            pick_cand;
  logic [   Entries-1:0][TimeW-1:0] pick_deadline;
  logic [   Entries-1:0]            pick_basis_z;
  logic [   Entries-1:0][ EngW-1:0] pick_first_engine;
  logic [NumEngines-1:0]            running;
  logic [NumEngines-1:0]            avail;
  logic                             pick_done;
  logic                             pick_found;
  logic [      WinW-1:0]            pick_win;
  logic [     TimeW-1:0]            pick_win_deadline;
  logic                             pick_win_basis_z;
  logic [   Entries-1:0]            pick_onehot;
  logic [      WinW-1:0]            pick_port_win;
  logic                             pick_no_engine;
  logic                             pick_hold;
  logic [NumEngines-1:0]            soon;
  logic [NumEngines-1:0]            pick_copies;
  logic [      EngW-1:0]            pick_primary;
  logic [NumEngines-1:0][      1:0] pick_rank;
  logic                             pick_valid;
  logic                             pick_issue;
  logic                             preempt;
  logic                             issue_end;

  // Windows that qualify together, such as the X and Z windows of one close,
  // are taken into one snapshot so that they share the idle engines evenly.
  // An urgent candidate does not wait for them, so that the qualify never
  // eats into the room that PickLatency covers.
  logic                             qualify_busy;
  logic                             qualify_wait;

  always_comb begin
    qualify_busy = |qualify_mask;
    for (int w = 0; w < Entries; w++) begin
      if (state_q[w] == EntQualify) qualify_busy = 1'b1;
    end
  end

  assign qualify_wait = qualify_busy && !(|(pick_cand & urgent_q));

  assign avail        = eligible_q & ready_q & idle_q & ~running;
  assign soon         = eligible_q & ready_q & ~idle_q & ~running;
  // The expiry flags are a cycle behind a window that becomes ready, so a
  // window already hopeless or late is kept out of the share by its own flags.
  assign pick_cand    = ready_mask & ~expired_q & ~hopeless_q & ~late_q;
  assign pick_start   = !pick_busy_q && |pick_cand && !qualify_wait;

  // A pick that started with no idle engine starts again as soon as one is
  // idle. Its result could only withdraw a copy, and letting it run out
  // would cost a window up to a whole pick of its room.
  assign pick_wake    = pick_busy_q && pick_blind_q && |avail && |pick_cand;
  assign pick_restart = pick_wake && !qualify_wait;
  assign pick_go      = pick_start || pick_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_blind_q <= 1'b0;
      pick_cand_q  <= '0;
    end else if (pick_go) begin
      pick_blind_q <= avail == '0;
      pick_cand_q  <= pick_cand;
    end
  end

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      pick_deadline[w]     = entry_q[w].deadline;
      pick_basis_z[w]      = entry_q[w].basis == BasisZ;
      pick_first_engine[w] = entry_q[w].first_engine;
    end
  end

  sbq_sched_pick #(
      .Cfg(Cfg)
  ) u_pick (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (pick_go),
      .cancel_i      (pick_restart),
      .cand_i        (pick_cand),
      .deadline_i    (pick_deadline),
      .basis_z_i     (pick_basis_z),
      .first_engine_i(pick_first_engine),
      .avail_i       (avail),
      .soon_i        (soon),
      .patient_i     (patient),
      .partners_i    (partners_i),
      .done_o        (pick_done),
      .found_o       (pick_found),
      .win_o         (pick_win),
      .deadline_o    (pick_win_deadline),
      .basis_z_o     (pick_win_basis_z),
      .win_onehot_o  (pick_onehot),
      .no_engine_o   (pick_no_engine),
      .hold_o        (pick_hold),
      .copies_o      (pick_copies),
      .primary_o     (pick_primary),
      .rank_o        (pick_rank)
  );

  // The binary index selects the issue fields from the table, a load that
  // puts it far behind its register. The checks and the handoff port use the
  // one-hot copy instead, which keeps them short.
  always_comb begin
    pick_port_win = '0;
    for (int w = 0; w < Entries; w++) begin
      if (pick_onehot[w]) pick_port_win = pick_port_win | WinW'(w);
    end
  end

  // The window was a candidate when the pick started, and no not-decoded
  // launch takes a candidate of the pick in flight, so only a window that
  // left the ready state since is refused here.
  assign pick_valid = pick_done && pick_found && |(pick_onehot & ready_mask & ~undecoded_hold);
  assign pick_issue = pick_valid && !pick_no_engine && !pick_hold;
  // A withdrawal for a window that has since run out of room would free an
  // engine too late to help it, so only a window still in time preempts.
  // The wake term leaves out the qualify stage, which takes the handoff flags
  // straight from the ports, so no port reaches the aborts in one cycle.
  assign preempt = pick_valid && pick_no_engine && !pick_hold && !pick_wake &&
                   !(|(pick_onehot & late_q));
  assign pick_port = pick_done && pick_found;
  assign art_win_o = record_win;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_busy_q <= 1'b0;
    end else if (pick_go) begin
      pick_busy_q <= 1'b1;
    end else if ((pick_done && !pick_issue) || issue_end) begin
      pick_busy_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  typedef enum logic [1:0] {
    IssIdle    = 2'd0,
    IssCapture = 2'd1,
    IssFire    = 2'd2
  } issue_state_e;

  issue_state_e                       issue_state_q;
  logic         [      WinW-1:0]      issue_win_q;
  logic         [NumEngines-1:0]      issue_copies_q;
  logic         [      EngW-1:0]      issue_primary_q;
  logic         [NumEngines-1:0][1:0] issue_rank_q;
  logic                               issue_art_lo_q;
  logic                               issue_art_hi_q;
  logic                               issue_alone_q;
  logic         [   BudgetW-1:0]      issue_budget_q;
  logic         [    CycleW-1:0]      issue_room_q;
  logic         [    CycleW-1:0]      slack_q;
  logic         [      CycleW:0]      margin_q;
  logic         [   BudgetW-1:0]      limit_q;
  dispatch_t                          dispatch_q;
  logic         [     SlotW-1:0]      issue_first_slot_q;
  logic         [    CycleW-1:0]      issue_deadline_q;
  section_t                           issue_section_q;
  win_flags_t                         issue_carry_q;
  logic                               issue_ok;
  logic                               issue_cancel;
  logic         [NumEngines-1:0]      avail_now;
  basis_e                             issue_basis;
  logic         [    CycleW-1:0]      slack_next;
  logic         [   BudgetW-1:0]      budget_now;
  logic         [   BudgetW-1:0]      limit_next;
  logic         [      CycleW:0]      margin_next;

  assign in_pick = (pick_busy_q && issue_state_q == IssIdle) ? pick_cand_q : '0;
  assign avail_now = eligible_q & ready_q & idle_q & ~running;
  assign issue_basis = dispatch_q.basis;
  assign issue_ok     = issue_state_q == IssFire && !margin_q[CycleW] &&
                        (issue_copies_q & ~avail_now) == '0;
  assign issue_cancel = issue_state_q == IssFire && !issue_ok;
  assign fire = issue_ok && rd_free[issue_basis] && !undecoded_q;
  assign issue_end = fire || issue_cancel;

  // The limit and the margin over the need follow the cycle while the round
  // buffer port is busy, so the checks hold in the cycle of the dispatch.
  // The margin starts from the latest dispatch cycle, which already holds
  // the need, and the budget comes with the record in the capture cycle.
  always_comb begin
    slack_next = slack_q - 1'b1;
    budget_now = (issue_state_q == IssCapture) ? record.budget : issue_budget_q;
    if ($signed(slack_q) <= $signed({{(CycleW - BudgetW) {1'b0}}, budget_now})) begin
      limit_next = slack_q[BudgetW-1:0] - 1'b1;
    end else begin
      limit_next = budget_now;
    end
    if (issue_state_q == IssCapture) begin
      margin_next = {issue_room_q[CycleW-1], issue_room_q} - 1'b1;
    end else begin
      margin_next = margin_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_state_q <= IssIdle;
    end else begin
      unique case (issue_state_q)
        IssIdle:    if (pick_issue) issue_state_q <= IssCapture;
        IssCapture: issue_state_q <= IssFire;
        default:    if (issue_end) issue_state_q <= IssIdle;
      endcase
    end
  end

  // The pick reads the record as it reports the window, so the record and
  // the masks arrive together in the capture cycle.
  logic [LayerW-1:0] issue_base;
  logic [ TimeW-1:0] pick_slack;
  logic [ TimeW-1:0] pick_room;

  assign issue_base = record.a_first ? '0 : LayerW'(record.u);
  assign pick_slack = pick_win_deadline + ~cycle_i[TimeW-1:0];
  assign pick_room  = latest_q[pick_win] + ~cycle_i[TimeW-1:0];

  always_ff @(posedge clk_i) begin
    if (pick_issue) begin
      issue_win_q      <= pick_win;
      issue_copies_q   <= pick_copies;
      issue_primary_q  <= pick_primary;
      issue_rank_q     <= pick_rank;
      issue_art_lo_q   <= entry_q[pick_win].kind != WinA && !entry_q[pick_win].alone;
      issue_art_hi_q   <= entry_q[pick_win].kind == WinB;
      issue_alone_q    <= entry_q[pick_win].alone;
      slack_q          <= {{(CycleW - TimeW) {pick_slack[TimeW-1]}}, pick_slack};
      issue_room_q     <= {{(CycleW - TimeW) {pick_room[TimeW-1]}}, pick_room};
      issue_deadline_q <= widen(pick_win_deadline, cycle_i);

      dispatch_q       <= '0;
      dispatch_q.win   <= pick_win;
      dispatch_q.basis <= basis_e'(pick_win_basis_z);
      dispatch_q.kind  <= entry_q[pick_win].kind;
    end else if (issue_state_q != IssIdle) begin
      slack_q <= slack_next;
      limit_q <= limit_next;
      if (issue_state_q == IssCapture) begin
        issue_budget_q <= record.budget;
        issue_first_slot_q <= record.first_slot;
        issue_section_q <= record.section;
        issue_carry_q <= carry(entry_q[issue_win_q], record, carry_i);

        dispatch_q.art_lo <= issue_art_lo_q ? art_lo_i : '0;
        dispatch_q.art_hi <= issue_art_hi_q ? art_hi_i : '0;
        dispatch_q.d <= DistW'(record.section.d);
        dispatch_q.w_space <= record.w_space;
        dispatch_q.w_time <= record.w_time;
        dispatch_q.layers <= record.layers;
        dispatch_q.lower_open <= record.lower_open;
        dispatch_q.upper_open <= record.upper_open;
        if (dispatch_q.kind == WinA) begin
          dispatch_q.space_lo       <= issue_base;
          dispatch_q.space_hi       <= issue_base + LayerW'(record.c) - 1'b1;
          dispatch_q.time_lo        <= issue_base;
          dispatch_q.time_hi        <= issue_base + LayerW'(record.c);
          dispatch_q.cross_lo_en    <= !record.a_first;
          dispatch_q.cross_lo_layer <= issue_base;
          dispatch_q.cross_hi_en    <= 1'b1;
          dispatch_q.cross_hi_layer <= issue_base + LayerW'(record.c);
        end else begin
          dispatch_q.space_lo <= '0;
          dispatch_q.space_hi <= record.layers - 1'b1;
          dispatch_q.time_lo  <= issue_alone_q ? '0 : LayerW'(1);
          dispatch_q.time_hi  <= record.upper_open ? record.layers : record.layers - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    margin_q <= margin_next;
  end

  always_comb begin
    dispatch_o       = dispatch_q;
    dispatch_o.limit = limit_q;
  end

  assign dispatch_valid_o = fire ? issue_copies_q : '0;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      rd_req_valid_o[b] = fire && issue_basis == basis_e'(b);
      rd_req_o[b]       = '0;
      rd_req_o[b].basis = basis_e'(b);
      rd_req_o[b].first = issue_first_slot_q;
      rd_req_o[b].count = dispatch_q.layers;
    end
  end

  // ===========================================================================
  // Launch toward the checker
  // ===========================================================================

  // The launch leaves a cycle after the dispatch, with the copies it was
  // dispatched to. No copy finishes in that cycle, and a copy withdrawn in it
  // belongs to an engine already retired, which the checker leaves out. A
  // not-decoded launch takes the cycle after its record read, in which no
  // dispatch fires.
  table_t                  undecoded_entry;
  win_flags_t              undecoded_carry;
  logic       [CycleW-1:0] undecoded_deadline;

  assign undecoded_entry    = entry_q[undecoded_win_q];
  assign undecoded_carry    = carry(undecoded_entry, record, carry_i);
  assign undecoded_deadline = widen(undecoded_entry.deadline, cycle_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_valid_o <= 1'b0;
      not_decoded_o  <= 1'b0;
    end else begin
      launch_valid_o <= fire || undecoded_q;
      not_decoded_o  <= undecoded_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      launch_o <= launch_info(
          issue_win_q, entry_q[issue_win_q], issue_section_q, issue_carry_q, issue_deadline_q
      );
      launch_o.limit <= limit_q;
      launch_o.copies <= issue_copies_q;
      launch_o.primary <= issue_primary_q;
    end else if (undecoded_q) begin
      launch_o <= launch_info(undecoded_win_q, undecoded_entry, record.section, undecoded_carry,
                              undecoded_deadline);
    end
  end

  // ===========================================================================
  // Engine copies
  // ===========================================================================

  logic [Entries-1:0] requeue;

  // engines with a partner strike
  logic [NumEngines-1:0] struck_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      struck_q <= '0;
    end else begin
      for (int e = 0; e < NumEngines; e++) begin
        struck_q[e] <= partners_i[e*NumEngines+:NumEngines] != '0;
      end
    end
  end

  sbq_sched_engines #(
      .Cfg(Cfg)
  ) u_engines (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_i        (cycle_i[TimeW-1:0]),
      .fire_i         (fire),
      .fire_copies_i  (issue_copies_q),
      .fire_rank_i    (issue_rank_q),
      .fire_win_i     (issue_win_q),
      .fire_deadline_i(issue_deadline_q[TimeW-1:0]),
      .result_valid_i (result_valid_q),
      .retired_i      (retired_i),
      .struck_i       (struck_q),
      .running_o      (running),
      .abort_o        (abort_o),
      .preempt_i      (preempt),
      .drop_valid_o   (drop_valid_o),
      .drop_engine_o  (drop_engine_o),
      .drop_win_o     (drop_win_o),
      .requeue_o      (requeue)
  );

  // Windows the checker sends back, with every copy delivered but none it
  // could use, queue again like a window left with no copy.
  logic [Entries-1:0] sent_back;

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      sent_back[w] = requeue_valid_i && requeue_win_i == WinW'(w);
    end
  end

  // ===========================================================================
  // Table update
  // ===========================================================================

  logic [Entries-1:0] create_wait;
  logic [Entries-1:0] create_clear;

  always_comb begin
    create_wait  = '0;
    create_clear = '0;
    for (int b = 0; b < 2; b++) begin
      if (a_close) begin
        create_wait[new_a_win[b]]  = 1'b1;
        create_clear[new_b_win[b]] = 1'b1;
      end
      if (is_end && !pending) begin
        create_wait[new_a_win[b]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < Entries; w++) begin
        state_q[w] <= EntFree;
      end
    end else begin
      for (int w = 0; w < Entries; w++) begin
        unique case (state_q[w])
          EntFree: begin
            if (create_wait[w]) state_q[w] <= EntWait;
            else if (create_clear[w]) state_q[w] <= EntClear;
          end
          EntClear: begin
            if (clear_win_o == WinW'(w)) state_q[w] <= EntWait;
          end
          EntWait: begin
            if (qualify_take && qualify_win == WinW'(w)) state_q[w] <= EntQualify;
          end
          EntQualify: begin
            if (done_stage_q.valid && done_stage_q.win == WinW'(w)) state_q[w] <= EntReady;
          end
          EntReady: begin
            if (pick_issue && pick_onehot[w]) state_q[w] <= EntPicked;
            else if (undecoded_q && undecoded_win_q == WinW'(w)) state_q[w] <= EntLaunched;
          end
          EntPicked: begin
            if (fire) state_q[w] <= EntLaunched;
            else if (issue_cancel) state_q[w] <= EntReady;
          end
          EntLaunched: begin
            if (requeue[w] || sent_back[w]) state_q[w] <= EntReady;
            else if (final_valid_i && final_win_i == WinW'(w)) state_q[w] <= EntRelease;
          end
          default: begin
            if (window_release && release_win == WinW'(w)) state_q[w] <= EntFree;
          end
        endcase
      end
    end
  end

  // Write selects. An entry takes at most one record per cycle: the new A
  // and B windows of a close come from free entries, the epoch of the
  // pending B windows goes to entries in wait, and an end comes alone.
  logic [        1:0][WinW-1:0] f_win;
  logic [Entries-1:0]           write_a;
  logic [Entries-1:0]           write_b;
  logic [Entries-1:0]           write_f;
  logic [Entries-1:0]           write_epoch;
  logic [Entries-1:0]           write_z;

  always_comb begin
    write_a     = '0;
    write_b     = '0;
    write_f     = '0;
    write_epoch = '0;
    write_z     = '0;
    for (int b = 0; b < 2; b++) begin
      f_win[b] = pending ? pending_win[b] : new_a_win[b];
      if (a_close) begin
        write_a[new_a_win[b]] = 1'b1;
        write_b[new_b_win[b]] = 1'b1;
        write_z[new_a_win[b]] = write_z[new_a_win[b]] | (b == 1);
        write_z[new_b_win[b]] = write_z[new_b_win[b]] | (b == 1);
        if (pending) begin
          write_epoch[pending_win[b]] = 1'b1;
          write_z[pending_win[b]]     = write_z[pending_win[b]] | (b == 1);
        end
      end
      if (is_end) begin
        write_f[f_win[b]] = 1'b1;
        write_z[f_win[b]] = write_z[f_win[b]] | (b == 1);
      end
    end
  end

  // New table fields. The epoch fields are written with the epoch of a
  // pending B window and with every A or F window, and a new B window takes
  // them too, although it reads them only once its own epoch has been
  // written.
  table_t [Entries-1:0] entry_new;

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      entry_new[w]              = '0;
      entry_new[w].basis        = basis_e'(write_z[w]);
      entry_new[w].kind         = write_a[w] ? WinA : (write_b[w] ? WinB : WinF);
      entry_new[w].alone        = write_f[w] && alone_f;
      entry_new[w].has_epoch    = !write_b[w];
      entry_new[w].rel          = pending_rel;
      entry_new[w].deadline     = TimeW'(write_a[w] ? deadline_a : pending_deadline);
      entry_new[w].first_engine = write_a[w] ? first_engine_a : pending_first_engine;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Entries; w++) begin
      if (write_a[w] || write_b[w] || write_f[w]) begin
        entry_q[w] <= entry_new[w];
      end else if (write_epoch[w]) begin
        entry_q[w].has_epoch    <= entry_new[w].has_epoch;
        entry_q[w].rel          <= entry_new[w].rel;
        entry_q[w].deadline     <= entry_new[w].deadline;
        entry_q[w].first_engine <= entry_new[w].first_engine;
      end
    end
  end

  // ===========================================================================
  // Record RAMs
  // ===========================================================================

  // Each basis has its own RAM, so the A and F records of a close or an end
  // are written at once. The B record of a close follows a cycle later, from
  // the state that the close left in the window unit.
  logic                 record_late_q;
  logic [1:0]           record_write;
  logic [1:0][WinW-1:0] record_write_win;
  logic [1:0]           record_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_late_q <= 1'b0;
    end else begin
      record_late_q <= a_close;
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      record_write[b]     = a_close || is_end;
      record_write_win[b] = a_close ? new_a_win[b] : f_win[b];
      record_late[b]      = record_late_q;
    end
  end

  assign record_idle = !pick_port && !read_stage_q.valid && !undecoded_launch;

  always_comb begin
    if (pick_port) begin
      record_win = pick_port_win;
    end else if (read_stage_q.valid) begin
      record_win = read_stage_q.win;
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
      .read_basis_i (entry_q[record_win].basis),
      .read_o       (record)
  );

  // ===========================================================================
  // Free entries toward ingest
  // ===========================================================================

  // Events still on their way to the table may take four entries each.
  logic [FreeCountW+1:0] need_free;

  assign need_free = (FreeCountW + 2)'(NewWindows) +
                     (evt_busy ? (FreeCountW + 2)'(NewWindows) : '0) +
                     (evt_valid_i ? (FreeCountW + 2)'(NewWindows) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_free_o <= 1'b0;
    end else begin
      win_free_o <= (FreeCountW + 2)'($countones(free_mask)) >= need_free;
    end
  end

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
  logic                  order_pick_held;
  logic                  order_undecoded_held;
  logic                  order_b_launch;
  logic                  order_f_launch;

  // B and F entries past their wait keep the flags they qualified on
  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      order_deps_held[w] = 1'b1;
      if (state_q[w] inside {EntQualify, EntReady, EntPicked, EntLaunched}) begin
        if (entry_q[w].kind == WinB) order_deps_held[w] = lo_ok_i[w] && hi_ok_i[w];
        if (entry_q[w].kind == WinF && !entry_q[w].alone) order_deps_held[w] = lo_ok_i[w];
      end
    end
  end

  // pending B entries wait for their epoch
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      order_pending_held[b] = !pending ||
          (state_q[pending_win[b]] inside {EntClear, EntWait} &&
           entry_q[pending_win[b]].kind == WinB && !entry_q[pending_win[b]].has_epoch);
    end
  end

  // free entries promised to ingest
  assign order_free_count = (FreeCountW + 2)'($countones(free_mask));
  assign order_room_busy = !evt_busy || order_free_count >= (FreeCountW + 2)'(NewWindows);
  assign order_room_offered = !win_free_o || order_free_count >= (FreeCountW + 2)'(NewWindows) +
      (evt_busy ? (FreeCountW + 2)'(NewWindows) : '0);

  // the launched and the issued window
  assign order_launch_held = !launch_valid_o ||
      (state_q[launch_o.win] == EntLaunched && launch_o.kind == entry_q[launch_o.win].kind);
  assign order_issue_held = issue_state_q == IssIdle || state_q[issue_win_q] == EntPicked;

  // the one-hot and the binary pick result name the same entry
  assign order_pick_held = !pick_done || pick_onehot == Entries'(1) << pick_win;

  // a window chosen for a not-decoded launch is still ready in the launch cycle
  assign order_undecoded_held = !undecoded_q || state_q[undecoded_win_q] == EntReady;

  assign order_b_launch = !(launch_valid_o && entry_q[launch_o.win].kind == WinB) ||
      (lo_ok_i[launch_o.win] && hi_ok_i[launch_o.win]);
  assign order_f_launch = !(launch_valid_o && entry_q[launch_o.win].kind == WinF &&
                            !entry_q[launch_o.win].alone) || lo_ok_i[launch_o.win];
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
      f_pick_held : assert (order_pick_held);
      f_undecoded_held : assert (order_undecoded_held);
    end
  end
`endif

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  a_final_launched :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    final_valid_i |-> state_q[final_win_i] == EntLaunched);

  a_final_not_requeued :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    final_valid_i |-> !requeue[final_win_i]);

  // the checker sends back a window whose copies all delivered
  a_checker_requeue_launched :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    requeue_valid_i |-> state_q[requeue_win_i] == EntLaunched && !requeue[requeue_win_i] &&
      !final_valid_i);

  for (genvar w = 0; w < Entries; w++) begin : gen_entry_assert
    a_requeue_launched :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      requeue[w] |-> state_q[w] == EntLaunched);
  end

  a_release_once :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    window_release |-> state_q[release_win] == EntRelease);

  // B waits for both A neighbours, F for the lower one
  a_b_after_both :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_b_launch);

  a_f_after_lower :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_f_launch);

  // Table times in full. Only entries with an epoch are checked, because a B
  // window takes its deadline with its epoch.
  logic [CycleW-1:0] deadline_full_q[Entries];
  logic [CycleW-1:0] latest_full_q  [Entries];
  logic [CycleW-1:0] need_full;

  assign need_full = deadline_full_q[issue_win_q] - latest_full_q[issue_win_q];

  // dispatch within its limit before the deadline
  a_dispatch_limit :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) fire |-> $signed(
      issue_deadline_q - cycle_i
  ) >= $signed(
      need_full
  ) && CycleW'(limit_q) == ((issue_deadline_q - cycle_i < CycleW'(issue_budget_q)) ?
                            issue_deadline_q - cycle_i : CycleW'(issue_budget_q)) &&
      CycleW'(limit_q) >= need_full && issue_deadline_q == widen(
      entry_q[issue_win_q].deadline, cycle_i
  ) && issue_deadline_q == deadline_full_q[issue_win_q]);

  // Every candidate lies ahead of the cycle by less than a quarter of the
  // key range, which the deadline order in the tree needs.
  for (genvar w = 0; w < Entries; w++) begin : gen_key_assert
    logic [TimeW-1:0] distance;

    assign distance = pick_deadline[w] - cycle_i[TimeW-1:0];

    a_key_in_range :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
                     pick_go && pick_cand[w] |-> distance < TimeW'(1 << (TimeW - 2)));
  end

  // the deadline and basis that the tree carried are those of the entry
  a_pick_key :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    pick_valid |-> pick_win_deadline == entry_q[pick_win].deadline &&
      pick_win_basis_z == (entry_q[pick_win].basis == BasisZ));

  a_dispatch_copies :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    fire |-> issue_copies_q != '0 && issue_copies_q[issue_primary_q]);

  // Expiry flags against the subtraction they stand for. The flags of a
  // ready window are checked, because they start at its done stage.
  logic [Entries-1:0][TimeW-1:0] room;
  logic [Entries-1:0][TimeW-1:0] urgent_room;
  logic [Entries-1:0][TimeW-1:0] wait_room;

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      room[w]        = latest_q[w] - cycle_ahead_q;
      urgent_room[w] = latest_q[w] - cycle_urgent_q;
      wait_room[w]   = latest_q[w] - cycle_wait_q;
    end
  end

  for (genvar w = 0; w < Entries; w++) begin : gen_expiry_assert
    a_late_flag :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      state_q[w] == EntReady |-> late_q[w] == room[w][TimeW-1] &&
        urgent_q[w] == urgent_room[w][TimeW-1] && waited_q[w] == wait_room[w][TimeW-1]);
  end

  // a window waiting for scrubbing engines is still far from its expiry
  a_hold_in_time :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    pick_valid && pick_hold |-> !room[pick_win][TimeW-1]);

  for (genvar e = 0; e < NumEngines; e++) begin : gen_engine_assert
    a_dispatch_enabled :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      dispatch_valid_o[e] |-> eligible_q[e] && idle_i[e] && ready_i[e]);
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Entries; w++) begin
      if (write_a[w] || write_b[w] || write_f[w] || write_epoch[w]) begin
        deadline_full_q[w] <= write_a[w] ? deadline_a : pending_deadline;
      end
    end
    if (done_stage_q.valid) begin
      latest_full_q[done_stage_q.win] <= deadline_full_q[done_stage_q.win] - CycleW'(need_total_q);
    end
  end

  for (genvar w = 0; w < Entries; w++) begin : gen_time_assert
    a_deadline_low :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      state_q[w] inside {EntQualify, EntReady, EntPicked, EntLaunched} |->
        widen(
        entry_q[w].deadline, cycle_i
    ) == deadline_full_q[w]);

    a_latest_low :
    assert property (@(posedge clk_i) disable iff (!sbq_checking) state_q[w] == EntReady |-> widen(
        latest_q[w], cycle_i
    ) == latest_full_q[w]);
  end

  // no record is read in the cycle it is written
  logic record_used;

  assign record_used = pick_port || read_stage_q.valid || undecoded_launch || window_release;

  for (genvar b = 0; b < 2; b++) begin : gen_record_assert
    a_record_unread :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      record_used && entry_q[record_win].basis == basis_e'(b) |->
        !(record_write[b] && record_win == record_write_win[b]) &&
        !(record_late[b] && record_win == pending_win[b]));
  end

  a_rd_req_taken :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    (rd_req_valid_o & ~rd_req_ready_i) == '0);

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

  a_pick_held :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_pick_held);

  a_undecoded_held :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_undecoded_held);
`endif
  `undef SBQ_SCHED_ORDER_CHECKS

endmodule
