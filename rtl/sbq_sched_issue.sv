// =============================================================================
// sbq_sched_issue.sv : dispatch issue, round-buffer read and launch
// =============================================================================

`include "sbq_assert.svh"

module sbq_sched_issue
  import sbq_pkg::*;
#(
    parameter  sbq_cfg_t    Cfg         = SbqCfgDefault,
    parameter  type         dispatch_t  = logic,
    parameter  type         win_info_t  = logic,
    parameter  type         rb_rd_req_t = logic,
    parameter  type         table_t     = logic,
    parameter  type         section_t   = logic,
    parameter  type         record_t    = logic,
    parameter  int unsigned SlabWait    = 86,
    localparam int unsigned NumEngines  = Cfg.NUM_ENGINES,
    localparam int unsigned Entries     = Cfg.WIN_ENTRIES,
    localparam int unsigned WinW        = Cfg.WIN_W,
    localparam int unsigned EngW        = Cfg.ENG_W,
    localparam int unsigned Vpl         = Cfg.VPL,
    localparam int unsigned TimeW       = LatencyW + 2
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic       [    CycleW-1:0]            cycle_i,
    // pick result
    input  logic                                   pick_issue_i,
    input  logic       [      WinW-1:0]            pick_win_i,
    input  logic       [     TimeW-1:0]            pick_deadline_i,
    input  logic                                   pick_basis_z_i,
    input  logic       [NumEngines-1:0]            pick_copies_i,
    input  logic       [      EngW-1:0]            pick_primary_i,
    input  logic       [NumEngines-1:0][      1:0] pick_rank_i,
    // table, record port and handoff
    input  table_t     [   Entries-1:0]            entry_i,
    input  logic       [   Entries-1:0][TimeW-1:0] latest_i,
    input  record_t                                record_i,
    input  logic       [       Vpl-1:0]            art_lo_i,
    input  logic       [       Vpl-1:0]            art_hi_i,
    input  win_flags_t                             carry_i,
    // engines free now
    input  logic       [NumEngines-1:0]            avail_i,
    // not-decoded launch
    input  logic                                   undecoded_i,
    input  logic       [      WinW-1:0]            undecoded_win_i,
    // round buffer
    output logic       [           1:0]            rd_req_valid_o,
    input  logic       [           1:0]            rd_req_ready_i,
    output rb_rd_req_t [           1:0]            rd_req_o,
    // slab streams and the ports they hold
    input  logic       [           1:0]            slab_busy_i,
    output logic       [           1:0]            held_o,
    output logic       [           1:0]            issue_held_o,
    output logic       [           1:0]            issue_drop_o,
    // engines
    output logic       [NumEngines-1:0]            dispatch_valid_o,
    output dispatch_t                              dispatch_o,
    output logic                                   dispatch_bank_o,
    // checker
    output logic                                   launch_valid_o,
    output win_info_t                              launch_o,
    output logic                                   not_decoded_o,
    // issue state
    output logic                                   idle_o,
    output logic                                   fire_o,
    output logic                                   cancel_o,
    output logic       [      WinW-1:0]            win_o,
    output logic       [NumEngines-1:0]            copies_o,
    output logic       [NumEngines-1:0][      1:0] rank_o,
    output logic       [    CycleW-1:0]            deadline_o
);

  localparam int unsigned LayerW = Cfg.LAYER_W;
  localparam int unsigned SlotW = Cfg.SLOT_W;

  // ===========================================================================
  // Launch fields
  // ===========================================================================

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
  // Round-buffer port
  // ===========================================================================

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
  // Slab holds
  // ===========================================================================

  // A port is held for circuit-level windows from the capture of a
  // circuit-level window of its basis until the scheduler sees the end of
  // that window's slab stream. The graph is taken from the record in the
  // capture cycle, because that is the first cycle in which the next pick
  // can start. The round-buffer ready covers the defect stream only, so a
  // phenomenological window is issued beside a running slab stream.
  logic       issue_circuit_q;
  logic       issue_circuit;
  logic [1:0] fired_circuit_q;
  logic [1:0] slab_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_circuit_q <= '0;
      slab_busy_q     <= '0;
    end else begin
      slab_busy_q <= slab_busy_i;
      for (int b = 0; b < 2; b++) begin
        fired_circuit_q[b] <= rd_req_valid_o[b] && issue_circuit;
      end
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
  logic                               dispatch_bank_q;
  logic         [     SlotW-1:0]      issue_first_slot_q;
  logic         [    CycleW-1:0]      issue_deadline_q;
  section_t                           issue_section_q;
  win_flags_t                         issue_carry_q;
  logic                               issue_ok;
  logic                               issue_cancel;
  logic                               issue_end;
  logic                               fire;
  basis_e                             issue_basis;
  logic         [    CycleW-1:0]      slack_next;
  logic         [   BudgetW-1:0]      budget_now;
  logic         [   BudgetW-1:0]      limit_next;
  logic         [      CycleW:0]      margin_next;

  assign issue_basis = dispatch_q.basis;
  assign issue_ok     = issue_state_q == IssFire && !margin_q[CycleW] &&
                        (issue_copies_q & ~avail_i) == '0;
  assign issue_cancel = issue_state_q == IssFire && !issue_ok;
  assign fire = issue_ok && rd_free[issue_basis];

  assign idle_o = issue_state_q == IssIdle;
  assign issue_circuit = (issue_state_q == IssCapture) ? record_i.graph == GraphCircuit :
      issue_circuit_q;

  // The hold of a circuit-level issue in flight is reported apart, because
  // a cancel ends it without a slab stream.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      issue_held_o[b] = issue_state_q != IssIdle && issue_circuit && issue_basis == basis_e'(b);
      issue_drop_o[b] = issue_cancel && issue_held_o[b];
      held_o[b] = fired_circuit_q[b] || slab_busy_q[b] || issue_held_o[b];
    end
  end
  assign fire_o = fire;
  assign cancel_o = issue_cancel;
  assign issue_end = fire || issue_cancel;
  assign win_o = issue_win_q;
  assign copies_o = issue_copies_q;
  assign rank_o = issue_rank_q;
  assign deadline_o = issue_deadline_q;

  // The limit and the margin over the need follow the cycle while the round
  // buffer port is busy, so the checks hold in the cycle of the dispatch.
  // The margin starts from the latest dispatch cycle, which already holds
  // the need, and the budget comes with the record in the capture cycle.
  always_comb begin
    slack_next = slack_q - 1'b1;
    budget_now = (issue_state_q == IssCapture) ? record_i.budget : issue_budget_q;
    if ($signed(slack_q) <= $signed({{(CycleW - BudgetW) {1'b0}}, budget_now})) begin
      limit_next = slack_q[BudgetW-1:0] - 1'b1;
    end else begin
      limit_next = budget_now;
    end
    if (issue_state_q == IssCapture) begin
      margin_next = {issue_room_q[CycleW-1], issue_room_q} - 1'b1 +
          ((record_i.graph == GraphCircuit) ? (CycleW + 1)'(SlabWait) : '0);
    end else begin
      margin_next = margin_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_state_q <= IssIdle;
    end else begin
      unique case (issue_state_q)
        IssIdle:    if (pick_issue_i) issue_state_q <= IssCapture;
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

  assign issue_base = record_i.a_first ? '0 : LayerW'(record_i.u);
  assign pick_slack = pick_deadline_i + ~cycle_i[TimeW-1:0];
  assign pick_room  = latest_i[pick_win_i] + ~cycle_i[TimeW-1:0];

  always_ff @(posedge clk_i) begin
    if (pick_issue_i) begin
      issue_win_q      <= pick_win_i;
      issue_copies_q   <= pick_copies_i;
      issue_primary_q  <= pick_primary_i;
      issue_rank_q     <= pick_rank_i;
      issue_art_lo_q   <= entry_i[pick_win_i].kind != WinA && !entry_i[pick_win_i].alone;
      issue_art_hi_q   <= entry_i[pick_win_i].kind == WinB;
      issue_alone_q    <= entry_i[pick_win_i].alone;
      slack_q          <= {{(CycleW - TimeW) {pick_slack[TimeW-1]}}, pick_slack};
      issue_room_q     <= {{(CycleW - TimeW) {pick_room[TimeW-1]}}, pick_room};
      issue_deadline_q <= widen(pick_deadline_i, cycle_i);

      dispatch_q       <= '0;
      dispatch_q.win   <= pick_win_i;
      dispatch_q.basis <= basis_e'(pick_basis_z_i);
      dispatch_q.kind  <= entry_i[pick_win_i].kind;
    end else if (issue_state_q != IssIdle) begin
      slack_q <= slack_next;
      limit_q <= limit_next;
      if (issue_state_q == IssCapture) begin
        issue_circuit_q <= record_i.graph == GraphCircuit;
        issue_budget_q <= record_i.budget;
        issue_first_slot_q <= record_i.first_slot;
        issue_section_q <= record_i.section;
        issue_carry_q <= carry(entry_i[issue_win_q], record_i, carry_i);

        dispatch_q.art_lo <= issue_art_lo_q ? art_lo_i : '0;
        dispatch_q.art_hi <= issue_art_hi_q ? art_hi_i : '0;
        dispatch_q.graph <= record_i.graph;
        dispatch_bank_q <= record_i.weight_bank;
        dispatch_q.d <= DistW'(record_i.section.d);
        dispatch_q.w_space <= record_i.w_space;
        dispatch_q.w_time <= record_i.w_time;
        dispatch_q.layers <= record_i.layers;
        dispatch_q.lower_open <= record_i.lower_open;
        dispatch_q.upper_open <= record_i.upper_open;
        if (dispatch_q.kind == WinA) begin
          dispatch_q.space_lo       <= issue_base;
          dispatch_q.space_hi       <= issue_base + LayerW'(record_i.c) - 1'b1;
          dispatch_q.time_lo        <= issue_base;
          dispatch_q.time_hi        <= issue_base + LayerW'(record_i.c);
          dispatch_q.cross_lo_en    <= !record_i.a_first;
          dispatch_q.cross_lo_layer <= issue_base;
          dispatch_q.cross_hi_en    <= 1'b1;
          dispatch_q.cross_hi_layer <= issue_base + LayerW'(record_i.c);
        end else begin
          dispatch_q.space_lo <= '0;
          dispatch_q.space_hi <= record_i.layers - 1'b1;
          dispatch_q.time_lo  <= issue_alone_q ? '0 : LayerW'(1);
          dispatch_q.time_hi  <= record_i.upper_open ? record_i.layers : record_i.layers - 1'b1;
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
  assign dispatch_bank_o  = dispatch_bank_q;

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

  assign undecoded_entry    = entry_i[undecoded_win_i];
  assign undecoded_carry    = carry(undecoded_entry, record_i, carry_i);
  assign undecoded_deadline = widen(undecoded_entry.deadline, cycle_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_valid_o <= 1'b0;
      not_decoded_o  <= 1'b0;
    end else begin
      launch_valid_o <= fire || undecoded_i;
      not_decoded_o  <= undecoded_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      launch_o <= launch_info(
          issue_win_q, entry_i[issue_win_q], issue_section_q, issue_carry_q, issue_deadline_q
      );
      launch_o.limit <= limit_q;
      launch_o.copies <= issue_copies_q;
      launch_o.primary <= issue_primary_q;
    end else if (undecoded_i) begin
      launch_o <= launch_info(undecoded_win_i, undecoded_entry, record_i.section, undecoded_carry,
                              undecoded_deadline);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  a_dispatch_copies :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    fire |-> issue_copies_q != '0 && issue_copies_q[issue_primary_q]);

  // the limit is the budget or the cycles left to the deadline
  a_dispatch_limit :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    fire |-> CycleW'(limit_q) == ((issue_deadline_q - cycle_i < CycleW'(issue_budget_q)) ?
                                  issue_deadline_q - cycle_i : CycleW'(issue_budget_q)) &&
      issue_deadline_q == widen(
      entry_i[issue_win_q].deadline, cycle_i
  ));

  a_rd_req_taken :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    (rd_req_valid_o & ~rd_req_ready_i) == '0);

  // A circuit-level window in issue never waits on a port that a slab stream
  // holds, so its request always finds the slab feed free.
  a_issue_port_unheld :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    issue_state_q == IssFire && issue_circuit_q |->
      !fired_circuit_q[issue_basis] && !slab_busy_q[issue_basis] && !slab_busy_i[issue_basis]);

  a_no_issue_in_flight :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    pick_issue_i |-> issue_state_q == IssIdle);

  // A not-decoded launch is chosen only while the issue stage is idle and
  // the pick leaves the record port alone, so it never meets a fire cycle.
  a_undecoded_apart :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    undecoded_i |-> issue_state_q == IssIdle);
`endif

endmodule
