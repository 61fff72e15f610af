// =============================================================================
// sbq_sched_table.sv : window table entries, states and record writes
// =============================================================================

`include "sbq_assert.svh"

module sbq_sched_table
  import sbq_pkg::*;
#(
    parameter  sbq_cfg_t    Cfg        = SbqCfgDefault,
    parameter  type         table_t    = logic,
    parameter  type         rb_range_t = logic,
    localparam int unsigned Entries    = Cfg.WIN_ENTRIES,
    localparam int unsigned WinW       = Cfg.WIN_W,
    localparam int unsigned EngW       = Cfg.ENG_W,
    localparam int unsigned RelW       = Cfg.REL_W,
    localparam int unsigned SlotW      = Cfg.SLOT_W,
    localparam int unsigned LayerW     = Cfg.LAYER_W,
    localparam int unsigned TimeW      = LatencyW + 2
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // window unit
    input  logic                              evt_valid_i,
    input  logic                              evt_busy_i,
    input  logic                              create_i,
    input  logic                              end_i,
    input  logic                              pending_i,
    input  logic      [        1:0][WinW-1:0] new_a_win_i,
    input  logic      [        1:0][WinW-1:0] new_b_win_i,
    input  logic      [        1:0][WinW-1:0] pending_win_i,
    input  logic                              alone_i,
    input  logic      [   RelW-1:0]           pending_rel_i,
    input  logic      [ CycleW-1:0]           deadline_a_i,
    input  logic      [ CycleW-1:0]           pending_deadline_i,
    input  logic      [   EngW-1:0]           first_engine_a_i,
    input  logic      [   EngW-1:0]           pending_first_engine_i,
    input  logic                              phantom_valid_i,
    input  rb_range_t                         phantom_i,
    output logic                              phantom_take_o,
    output logic                              win_free_o,
    // entry moves
    input  logic                              qualify_take_i,
    input  logic      [   WinW-1:0]           qualify_win_i,
    input  logic                              done_valid_i,
    input  logic      [   WinW-1:0]           done_win_i,
    input  logic                              pick_issue_i,
    input  logic      [Entries-1:0]           pick_onehot_i,
    input  logic                              undecoded_i,
    input  logic      [   WinW-1:0]           undecoded_win_i,
    input  logic                              fire_i,
    input  logic                              issue_cancel_i,
    input  logic      [Entries-1:0]           requeue_i,
    input  logic                              final_valid_i,
    input  logic      [   WinW-1:0]           final_win_i,
    // entries
    output table_t    [Entries-1:0]           entry_o,
    output logic      [Entries-1:0]           clear_o,
    output logic      [Entries-1:0]           wait_o,
    output logic      [Entries-1:0]           qualify_o,
    output logic      [Entries-1:0]           ready_o,
    output logic      [Entries-1:0]           picked_o,
    output logic      [Entries-1:0]           launched_o,
    output logic      [Entries-1:0]           held_o,
    output logic      [Entries-1:0]           free_o,
    // record writes and the record port
    output logic      [        1:0]           record_write_o,
    output logic      [        1:0][WinW-1:0] record_write_win_o,
    output logic      [        1:0]           record_late_o,
    input  logic                              record_idle_i,
    input  logic      [  SlotW-1:0]           range_first_i,
    input  logic      [ LayerW-1:0]           range_count_i,
    output logic                              release_o,
    output logic      [   WinW-1:0]           release_win_o,
    // round buffer ranges
    output logic                              rel_valid_o,
    output rb_range_t                         rel_o,
    // handoff slot clear
    output logic                              clear_valid_o,
    output logic      [   WinW-1:0]           clear_win_o
);

  localparam int unsigned FreeCountW = $clog2(Entries + 1);
  localparam int unsigned NewWindows = 4;

  // ===========================================================================
  // Entry states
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

  entry_state_e               state_q      [Entries];
  table_t       [Entries-1:0] entry_q;

  logic         [Entries-1:0] free_mask;
  logic         [Entries-1:0] clear_mask;
  logic         [Entries-1:0] release_mask;

  always_comb begin
    for (int w = 0; w < Entries; w++) begin
      free_mask[w]    = state_q[w] == EntFree;
      clear_mask[w]   = state_q[w] == EntClear;
      release_mask[w] = state_q[w] == EntRelease;
      clear_o[w]      = state_q[w] == EntClear;
      wait_o[w]       = state_q[w] == EntWait;
      qualify_o[w]    = state_q[w] == EntQualify;
      ready_o[w]      = state_q[w] == EntReady;
      picked_o[w]     = state_q[w] == EntPicked;
      launched_o[w]   = state_q[w] == EntLaunched;
      held_o[w]       = state_q[w] inside {EntQualify, EntReady, EntPicked, EntLaunched};
    end
  end

  assign entry_o = entry_q;
  assign free_o  = free_mask;

  function automatic logic [WinW-1:0] lowest(logic [Entries-1:0] mask);
    lowest = '0;
    for (int w = Entries - 1; w >= 0; w--) begin
      if (mask[w]) lowest = WinW'(w);
    end
  endfunction

  // ===========================================================================
  // Release of round-buffer ranges
  // ===========================================================================

  // A window's range is read from its record, so it leaves a cycle after its
  // entry is freed. A phantom range waits in that cycle.
  logic   release_q;
  basis_e release_basis_q;

  assign release_win_o  = lowest(release_mask);
  assign phantom_take_o = phantom_valid_i && !release_q;
  assign release_o      = !phantom_valid_i && |release_mask && record_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_o <= 1'b0;
      release_q   <= 1'b0;
    end else begin
      rel_valid_o <= phantom_take_o || release_q;
      release_q   <= release_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_o) begin
      release_basis_q <= entry_q[release_win_o].basis;
    end
    if (release_q) begin
      rel_o       <= '0;
      rel_o.basis <= release_basis_q;
      rel_o.first <= range_first_i;
      rel_o.count <= range_count_i;
    end else if (phantom_take_o) begin
      rel_o <= phantom_i;
    end
  end

  // ===========================================================================
  // Handoff slot clear
  // ===========================================================================

  assign clear_valid_o = |clear_mask;
  assign clear_win_o   = lowest(clear_mask);

  // ===========================================================================
  // State update
  // ===========================================================================

  logic [Entries-1:0] create_wait;
  logic [Entries-1:0] create_clear;

  always_comb begin
    create_wait  = '0;
    create_clear = '0;
    for (int b = 0; b < 2; b++) begin
      if (create_i) begin
        create_wait[new_a_win_i[b]]  = 1'b1;
        create_clear[new_b_win_i[b]] = 1'b1;
      end
      if (end_i && !pending_i) begin
        create_wait[new_a_win_i[b]] = 1'b1;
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
            if (qualify_take_i && qualify_win_i == WinW'(w)) state_q[w] <= EntQualify;
          end
          EntQualify: begin
            if (done_valid_i && done_win_i == WinW'(w)) state_q[w] <= EntReady;
          end
          EntReady: begin
            if (pick_issue_i && pick_onehot_i[w]) state_q[w] <= EntPicked;
            else if (undecoded_i && undecoded_win_i == WinW'(w)) state_q[w] <= EntLaunched;
          end
          EntPicked: begin
            if (fire_i) state_q[w] <= EntLaunched;
            else if (issue_cancel_i) state_q[w] <= EntReady;
          end
          EntLaunched: begin
            if (requeue_i[w]) state_q[w] <= EntReady;
            else if (final_valid_i && final_win_i == WinW'(w)) state_q[w] <= EntRelease;
          end
          default: begin
            if (release_o && release_win_o == WinW'(w)) state_q[w] <= EntFree;
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Entry fields
  // ===========================================================================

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
      f_win[b] = pending_i ? pending_win_i[b] : new_a_win_i[b];
      if (create_i) begin
        write_a[new_a_win_i[b]] = 1'b1;
        write_b[new_b_win_i[b]] = 1'b1;
        write_z[new_a_win_i[b]] = write_z[new_a_win_i[b]] | (b == 1);
        write_z[new_b_win_i[b]] = write_z[new_b_win_i[b]] | (b == 1);
        if (pending_i) begin
          write_epoch[pending_win_i[b]] = 1'b1;
          write_z[pending_win_i[b]]     = write_z[pending_win_i[b]] | (b == 1);
        end
      end
      if (end_i) begin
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
      entry_new[w].alone        = write_f[w] && alone_i;
      entry_new[w].has_epoch    = !write_b[w];
      entry_new[w].rel          = pending_rel_i;
      entry_new[w].deadline     = TimeW'(write_a[w] ? deadline_a_i : pending_deadline_i);
      entry_new[w].first_engine = write_a[w] ? first_engine_a_i : pending_first_engine_i;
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
  // Record writes
  // ===========================================================================

  // Each basis has its own RAM, so the A and F records of a close or an end
  // are written at once. The B record of a close follows a cycle later, from
  // the state that the close left in the window unit.
  logic record_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_late_q <= 1'b0;
    end else begin
      record_late_q <= create_i;
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      record_write_o[b]     = create_i || end_i;
      record_write_win_o[b] = create_i ? new_a_win_i[b] : f_win[b];
      record_late_o[b]      = record_late_q;
    end
  end

  // ===========================================================================
  // Free entries toward ingest
  // ===========================================================================

  // Events still on their way to the table may take four entries each.
  logic [FreeCountW+1:0] need_free;

  assign need_free = (FreeCountW + 2)'(NewWindows) +
                     (evt_busy_i ? (FreeCountW + 2)'(NewWindows) : '0) +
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

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  a_final_launched :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    final_valid_i |-> state_q[final_win_i] == EntLaunched);

  for (genvar w = 0; w < Entries; w++) begin : gen_entry_assert
    a_requeue_launched :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      requeue_i[w] |-> state_q[w] == EntLaunched);
  end

  a_release_once :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    release_o |-> state_q[release_win_o] == EntRelease);

  // an issued pick names a ready entry
  a_pick_ready :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    pick_issue_i |-> (pick_onehot_i & ready_o) == pick_onehot_i);
`endif

endmodule
