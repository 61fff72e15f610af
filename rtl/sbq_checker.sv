// =============================================================================
// sbq_checker.sv : copy comparison, majority vote and engine retirement
// =============================================================================

module sbq_checker #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    parameter type result_t = logic,
    parameter type win_info_t = logic,
    parameter type final_t = logic,
    localparam int unsigned NumEngines = Cfg.NUM_ENGINES,
    localparam int unsigned LastErrW = 17,
    localparam int unsigned PartnerW = NumEngines * NumEngines
) (
    input logic clk_i,
    input logic rst_ni,

    // Engine results
    input logic    result_valid_i[NumEngines],
    input result_t result_i      [NumEngines],

    // Scheduler
    input  logic                       launch_valid_i,
    input  win_info_t                  launch_i,
    input  logic                       drop_valid_i,
    input  logic      [ Cfg.ENG_W-1:0] drop_engine_i,
    input  logic      [ Cfg.WIN_W-1:0] drop_win_i,
    output logic                       final_valid_o,
    output logic      [ Cfg.WIN_W-1:0] final_win_o,
    output final_t                     final_o,
    output logic                       requeue_valid_o,
    output logic      [ Cfg.WIN_W-1:0] requeue_win_o,
    output logic      [NumEngines-1:0] retired_o,
    output logic      [  PartnerW-1:0] partners_o,

    // Registers
    input  logic [NumEngines-1:0] eng_en_i,
    input  logic [NumEngines-1:0] retire_i,
    output logic                  stat_window_o,
    output logic                  stat_duplicated_o,
    output logic                  stat_voted_o,
    output logic                  stat_overflow_o,
    output logic                  stat_not_decoded_o,
    output logic                  stat_mismatch_o,
    output logic                  stat_retired_o,
    output logic                  last_err_valid_o,
    output logic [  LastErrW-1:0] last_err_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Entries = Cfg.WIN_ENTRIES;
  localparam int unsigned WinW = Cfg.WIN_W;
  localparam int unsigned EngW = Cfg.ENG_W;

  localparam int unsigned NumSlots = 3;
  localparam int unsigned NumPairs = 3;
  localparam int unsigned NumStages = sbq_pkg::ErrBufW;

  // stage order in the error buffer
  localparam int unsigned StageGrow = 0;
  localparam int unsigned StageFuse = 1;
  localparam int unsigned StagePeel = 2;

  // slots compared by each pair
  localparam int unsigned PairFirst[NumPairs] = '{0, 0, 1};
  localparam int unsigned PairSecond[NumPairs] = '{1, 2, 2};

  // With two engines the third slot is never filled, so only the first pair
  // is compared.
  localparam int unsigned LivePairs = (NumEngines < NumSlots) ? 1 : NumPairs;

  // Wide compares are split in 8-bit chunks, ORed in the next stage.
  localparam int unsigned ChunkW = 8;
  localparam int unsigned PeelW = sbq_pkg::CheckW + Cfg.DQ_BITS + 2 * Cfg.VPL;
  localparam int unsigned GrowChunks = (sbq_pkg::CheckW + ChunkW - 1) / ChunkW;
  localparam int unsigned FuseChunks = (sbq_pkg::CheckW + ChunkW - 1) / ChunkW;
  localparam int unsigned PeelChunks = (PeelW + ChunkW - 1) / ChunkW;

  // ===========================================================================
  // Types
  // ===========================================================================

  // stored copy of one engine result
  typedef struct packed {
    logic                       overflow;
    logic [sbq_pkg::CheckW-1:0] grow_sig;
    logic [sbq_pkg::CheckW-1:0] fuse_check;
    logic [sbq_pkg::CheckW-1:0] peel_sig;
    logic [Cfg.DQ_BITS-1:0]     data_mask;
    logic [Cfg.VPL-1:0]         cross_lo;
    logic [Cfg.VPL-1:0]         cross_hi;
  } copy_t;

  localparam int unsigned CopyW = $bits(copy_t);

  typedef enum logic [1:0] {
    WinIdle  = 2'd0,
    WinWait  = 2'd1,
    WinFinal = 2'd2
  } win_state_e;

  // flags decided before the chosen copy is read back
  typedef struct packed {
    logic decoded;
    logic duplicated;
    logic voted;
    logic mismatch;
  } verdict_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [NumEngines-1:0] engine_bit(logic [EngW-1:0] engine);
    return NumEngines'(1) << engine;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  win_state_e                  state_q   [   Entries];
  win_info_t                   info_q    [   Entries];
  logic       [NumEngines-1:0] pending_q [   Entries];
  logic       [NumEngines-1:0] reported_q[   Entries];
  logic       [NumEngines-1:0] aborted_q [   Entries];


  logic       [NumEngines-1:0] retired;

  // ===========================================================================
  // Result intake
  // ===========================================================================

  logic       [NumEngines-1:0] accept;
  copy_t                       copy_wdata[NumEngines];

  always_comb begin
    for (int unsigned e = 0; e < NumEngines; e++) begin
      accept[e] = result_valid_i[e] &&
          (state_q[result_i[e].win] == WinWait) &&
          pending_q[result_i[e].win][e] &&
          !retired[e];
      copy_wdata[e] = '{
          overflow: result_i[e].overflow,
          grow_sig: result_i[e].grow_sig,
          fuse_check: result_i[e].fuse_check,
          peel_sig: result_i[e].peel_sig,
          data_mask: result_i[e].data_mask,
          cross_lo: result_i[e].cross_lo,
          cross_hi: result_i[e].cross_hi
      };
    end
  end

  // ===========================================================================
  // Copy storage, one bank per engine
  // ===========================================================================

  logic                   pick_valid;
  logic  [      WinW-1:0] pick_win;
  logic                   reread_valid;
  logic  [      WinW-1:0] read_addr;
  logic  [NumEngines-1:0] read_en;
  copy_t                  copy_rdata   [NumEngines];

  for (genvar e = 0; e < NumEngines; e++) begin : g_bank
    logic [CopyW-1:0] rdata;

    sbq_ram_1r1w #(
        .Depth(Entries),
        .Width(CopyW)
    ) u_copy_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (read_en[e]),
        .raddr_i(read_addr),
        .rdata_o(rdata),
        .we_i   (accept[e]),
        .waddr_i(result_i[e].win),
        .wdata_i(copy_wdata[e])
    );

    assign copy_rdata[e] = copy_t'(rdata);
  end

  // ===========================================================================
  // Stage P: pick a complete window
  // ===========================================================================

  logic [Entries-1:0] complete;

  always_comb begin
    for (int unsigned w = 0; w < Entries; w++) begin
      complete[w] = (state_q[w] == WinWait) &&
          ((pending_q[w] & ~retired) == '0) &&
          ((reported_q[w] != '0) || (info_q[w].copies == '0));
    end
  end

  // lowest window first
  always_comb begin
    pick_win = '0;
    for (int w = Entries - 1; w >= 0; w--) begin
      if (complete[w]) pick_win = WinW'(w);
    end
  end

  // The read-back of a chosen copy owns the bank read ports for one cycle.
  assign pick_valid = (complete != '0) && !reread_valid;

  logic                       p_valid_q;
  logic      [      WinW-1:0] p_win_q;
  win_info_t                  p_info_q;
  logic      [NumEngines-1:0] p_reported_q;
  logic      [NumEngines-1:0] p_aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
    end else begin
      p_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_valid) begin
      p_win_q      <= pick_win;
      p_info_q     <= info_q[pick_win];
      p_reported_q <= reported_q[pick_win];
      p_aborted_q  <= aborted_q[pick_win];
    end
  end

  // ===========================================================================
  // Stage R: copies to slots, chunked differences
  // ===========================================================================

  logic  [    EngW-1:0] slot_engine   [NumSlots];
  logic  [NumSlots-1:0] slot_valid;
  logic  [NumSlots-1:0] slot_reported;
  logic  [NumSlots-1:0] slot_aborted;
  copy_t                slot_copy     [NumSlots];

  // slots hold the first three engines of the copy mask in ascending order
  always_comb begin
    int unsigned rank;
    rank = 0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      slot_engine[k] = '0;
      slot_valid[k]  = 1'b0;
    end
    for (int unsigned e = 0; e < NumEngines; e++) begin
      if (p_info_q.copies[e]) begin
        for (int unsigned k = 0; k < NumSlots; k++) begin
          if (rank == k) begin
            slot_engine[k] = EngW'(e);
            slot_valid[k]  = 1'b1;
          end
        end
        rank = rank + 1;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      slot_copy[k]     = copy_rdata[slot_engine[k]];
      slot_reported[k] = slot_valid[k] && p_reported_q[slot_engine[k]];
      slot_aborted[k]  = slot_valid[k] && p_aborted_q[slot_engine[k]];
    end
  end

  logic [GrowChunks-1:0] grow_chunk[NumPairs];
  logic [FuseChunks-1:0] fuse_chunk[NumPairs];
  logic [PeelChunks-1:0] peel_chunk[NumPairs];

  for (genvar p = LivePairs; p < NumPairs; p++) begin : g_pair_unused
    assign grow_chunk[p] = '0;
    assign fuse_chunk[p] = '0;
    assign peel_chunk[p] = '0;
  end

  for (genvar p = 0; p < LivePairs; p++) begin : g_pair
    logic [GrowChunks*ChunkW-1:0] grow_diff;
    logic [FuseChunks*ChunkW-1:0] fuse_diff;
    logic [PeelChunks*ChunkW-1:0] peel_diff;

    assign grow_diff = (GrowChunks * ChunkW)'(
        slot_copy[PairFirst[p]].grow_sig ^ slot_copy[PairSecond[p]].grow_sig);
    assign fuse_diff = (FuseChunks * ChunkW)'(
        slot_copy[PairFirst[p]].fuse_check ^ slot_copy[PairSecond[p]].fuse_check);
    assign peel_diff = (PeelChunks * ChunkW)'(
        {slot_copy[PairFirst[p]].peel_sig, slot_copy[PairFirst[p]].data_mask,
         slot_copy[PairFirst[p]].cross_lo, slot_copy[PairFirst[p]].cross_hi} ^
        {slot_copy[PairSecond[p]].peel_sig, slot_copy[PairSecond[p]].data_mask,
         slot_copy[PairSecond[p]].cross_lo, slot_copy[PairSecond[p]].cross_hi});

    for (genvar c = 0; c < GrowChunks; c++) begin : g_grow
      assign grow_chunk[p][c] = |grow_diff[c*ChunkW+:ChunkW];
    end
    for (genvar c = 0; c < FuseChunks; c++) begin : g_fuse
      assign fuse_chunk[p][c] = |fuse_diff[c*ChunkW+:ChunkW];
    end
    for (genvar c = 0; c < PeelChunks; c++) begin : g_peel
      assign peel_chunk[p][c] = |peel_diff[c*ChunkW+:ChunkW];
    end
  end

  logic                       r_valid_q;
  logic      [      WinW-1:0] r_win_q;
  win_info_t                  r_info_q;
  logic      [      EngW-1:0] r_slot_engine_q   [NumSlots];
  logic      [  NumSlots-1:0] r_slot_valid_q;
  logic      [  NumSlots-1:0] r_slot_reported_q;
  logic      [  NumSlots-1:0] r_slot_aborted_q;
  logic      [GrowChunks-1:0] r_grow_chunk_q    [NumPairs];
  logic      [FuseChunks-1:0] r_fuse_chunk_q    [NumPairs];
  logic      [PeelChunks-1:0] r_peel_chunk_q    [NumPairs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= p_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p_valid_q) begin
      r_win_q           <= p_win_q;
      r_info_q          <= p_info_q;
      r_slot_engine_q   <= slot_engine;
      r_slot_valid_q    <= slot_valid;
      r_slot_reported_q <= slot_reported;
      r_slot_aborted_q  <= slot_aborted;
      r_grow_chunk_q    <= grow_chunk;
      r_fuse_chunk_q    <= fuse_chunk;
      r_peel_chunk_q    <= peel_chunk;
    end
  end

  // ===========================================================================
  // Stage C: per-pair, per-stage difference bits
  // ===========================================================================

  logic [NumStages-1:0] pair_diff[NumPairs];

  always_comb begin
    for (int unsigned p = 0; p < NumPairs; p++) begin
      pair_diff[p][StageGrow] = |r_grow_chunk_q[p];
      pair_diff[p][StageFuse] = |r_fuse_chunk_q[p];
      pair_diff[p][StagePeel] = |r_peel_chunk_q[p];
    end
  end

  logic                      c_valid_q;
  logic      [     WinW-1:0] c_win_q;
  win_info_t                 c_info_q;
  logic      [     EngW-1:0] c_slot_engine_q   [NumSlots];
  logic      [ NumSlots-1:0] c_slot_valid_q;
  logic      [ NumSlots-1:0] c_slot_reported_q;
  logic      [ NumSlots-1:0] c_slot_aborted_q;
  logic      [NumStages-1:0] c_pair_diff_q     [NumPairs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      c_win_q           <= r_win_q;
      c_info_q          <= r_info_q;
      c_slot_engine_q   <= r_slot_engine_q;
      c_slot_valid_q    <= r_slot_valid_q;
      c_slot_reported_q <= r_slot_reported_q;
      c_slot_aborted_q  <= r_slot_aborted_q;
      c_pair_diff_q     <= pair_diff;
    end
  end

  // ===========================================================================
  // Stage D: verdict, strikes and retirement
  // ===========================================================================

  logic                    decoded;
  logic                    duplicated;
  logic                    voted;
  logic                    mismatch;
  logic                    requeue;
  logic     [    EngW-1:0] chosen_engine;
  logic     [LastErrW-1:0] last_err;
  logic                    retire_event;
  verdict_t                verdict;

  sbq_checker_verdict #(
      .Cfg(Cfg)
  ) u_verdict (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (c_valid_q),
      .slot_engine_i  (c_slot_engine_q),
      .slot_valid_i   (c_slot_valid_q),
      .slot_reported_i(c_slot_reported_q),
      .slot_aborted_i (c_slot_aborted_q),
      .pair_diff_i    (c_pair_diff_q),
      .primary_i      (c_info_q.primary),
      .eng_en_i       (eng_en_i),
      .retire_i       (retire_i),
      .retired_o      (retired),
      .partners_o     (partners_o),
      .retire_event_o (retire_event),
      .decoded_o      (decoded),
      .duplicated_o   (duplicated),
      .voted_o        (voted),
      .mismatch_o     (mismatch),
      .requeue_o      (requeue),
      .chosen_o       (chosen_engine),
      .last_err_o     (last_err)
  );

  assign verdict = '{
          decoded: decoded,
          duplicated: duplicated,
          voted: voted,
          mismatch: mismatch
      };

  logic                     d_valid_q;
  logic      [    WinW-1:0] d_win_q;
  win_info_t                d_info_q;
  logic      [    EngW-1:0] d_chosen_q;
  verdict_t                 d_verdict_q;
  logic                     d_requeue_q;
  logic      [LastErrW-1:0] d_last_err_q;
  logic                     retired_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q     <= 1'b0;
      retired_evt_q <= 1'b0;
    end else begin
      d_valid_q     <= c_valid_q;
      retired_evt_q <= retire_event;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      d_win_q      <= c_win_q;
      d_info_q     <= c_info_q;
      d_chosen_q   <= chosen_engine;
      d_verdict_q  <= verdict;
      d_requeue_q  <= requeue;
      d_last_err_q <= last_err;
    end
  end

  // ===========================================================================
  // Stage E: read back the chosen copy
  // ===========================================================================

  assign reread_valid = d_valid_q && d_verdict_q.decoded;
  assign read_addr    = reread_valid ? d_win_q : pick_win;

  always_comb begin
    for (int unsigned e = 0; e < NumEngines; e++) begin
      read_en[e] = pick_valid || (reread_valid && (d_chosen_q == EngW'(e)));
    end
  end

  logic                     e_valid_q;
  logic      [    WinW-1:0] e_win_q;
  win_info_t                e_info_q;
  logic      [    EngW-1:0] e_chosen_q;
  verdict_t                 e_verdict_q;
  logic                     e_requeue_q;
  logic      [LastErrW-1:0] e_last_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      e_win_q      <= d_win_q;
      e_info_q     <= d_info_q;
      e_chosen_q   <= d_chosen_q;
      e_verdict_q  <= d_verdict_q;
      e_requeue_q  <= d_requeue_q;
      e_last_err_q <= d_last_err_q;
    end
  end

  // ===========================================================================
  // Stage O: final result
  // ===========================================================================

  // A window sent back to the scheduler gets no final result and no counts.
  logic                e_final;
  sbq_pkg::win_flags_t own_flags;
  final_t              final_d;

  assign e_final = e_valid_q && !e_requeue_q;

  always_comb begin
    own_flags = '{
        aborted: 1'b0,
        mismatch: e_verdict_q.mismatch,
        voted: e_verdict_q.voted,
        duplicated: e_verdict_q.duplicated,
        not_decoded: !e_verdict_q.decoded,
        overflow: e_verdict_q.decoded && copy_rdata[e_chosen_q].overflow
    };

    final_d = '0;
    final_d.info = e_info_q;
    final_d.flags = own_flags | e_info_q.carry;
    if (e_verdict_q.decoded) begin
      final_d.data_mask = copy_rdata[e_chosen_q].data_mask;
      final_d.cross_lo  = copy_rdata[e_chosen_q].cross_lo;
      final_d.cross_hi  = copy_rdata[e_chosen_q].cross_hi;
    end
  end

  logic                    final_valid_q;
  logic                    requeue_valid_q;
  final_t                  final_q;
  verdict_t                stat_verdict_q;
  logic                    stat_overflow_q;
  logic                    last_err_valid_q;
  logic     [LastErrW-1:0] last_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_valid_q    <= 1'b0;
      requeue_valid_q  <= 1'b0;
      stat_verdict_q   <= '0;
      stat_overflow_q  <= 1'b0;
      last_err_valid_q <= 1'b0;
    end else begin
      final_valid_q    <= e_final;
      requeue_valid_q  <= e_valid_q && e_requeue_q;
      stat_verdict_q   <= e_final ? e_verdict_q : '0;
      stat_overflow_q  <= e_final && own_flags.overflow;
      last_err_valid_q <= e_final && e_verdict_q.mismatch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_valid_q) begin
      final_q    <= final_d;
      last_err_q <= e_last_err_q;
    end
  end

  assign final_valid_o      = final_valid_q;
  assign final_o            = final_q;
  assign final_win_o        = final_q.info.win;
  assign requeue_valid_o    = requeue_valid_q;
  assign requeue_win_o      = final_q.info.win;
  assign retired_o          = retired;

  assign stat_window_o      = final_valid_q;
  assign stat_duplicated_o  = stat_verdict_q.duplicated;
  assign stat_voted_o       = stat_verdict_q.voted;
  assign stat_overflow_o    = stat_overflow_q;
  assign stat_not_decoded_o = final_valid_q && !stat_verdict_q.decoded;
  assign stat_mismatch_o    = stat_verdict_q.mismatch;
  assign stat_retired_o     = retired_evt_q;
  assign last_err_valid_o   = last_err_valid_q;
  assign last_err_o         = last_err_q;

  // ===========================================================================
  // Window table
  // ===========================================================================

  logic [NumEngines-1:0] hit    [Entries];
  logic [NumEngines-1:0] dropped[Entries];

  always_comb begin
    for (int unsigned w = 0; w < Entries; w++) begin
      for (int unsigned e = 0; e < NumEngines; e++) begin
        hit[w][e] = accept[e] && (result_i[e].win == WinW'(w));
        dropped[w][e] = drop_valid_i && (drop_win_i == WinW'(w)) && (drop_engine_i == EngW'(e));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < Entries; w++) begin
        state_q[w]    <= WinIdle;
        pending_q[w]  <= '0;
        reported_q[w] <= '0;
        aborted_q[w]  <= '0;
      end
    end else begin
      for (int unsigned w = 0; w < Entries; w++) begin
        if (launch_valid_i && (launch_i.win == WinW'(w))) begin
          state_q[w]    <= WinWait;
          pending_q[w]  <= launch_i.copies & ~retired;
          reported_q[w] <= '0;
          aborted_q[w]  <= '0;
        end else begin
          pending_q[w]  <= pending_q[w] & ~hit[w] & ~dropped[w] & ~retired;
          reported_q[w] <= reported_q[w] | hit[w];
          for (int unsigned e = 0; e < NumEngines; e++) begin
            if (hit[w][e] && result_i[e].aborted) aborted_q[w][e] <= 1'b1;
          end
          if (pick_valid && (pick_win == WinW'(w))) state_q[w] <= WinFinal;
          if (e_valid_q && (e_win_q == WinW'(w))) state_q[w] <= WinIdle;
        end
      end
    end
  end

  // The deadline is not stored, because no unit behind the checker reads it.
  win_info_t launch_kept;

  always_comb begin
    launch_kept          = launch_i;
    launch_kept.deadline = '0;
  end

  always_ff @(posedge clk_i) begin
    if (launch_valid_i) info_q[launch_i.win] <= launch_kept;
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

  // window each engine is running, for the result contract
  logic [NumEngines-1:0] running_q;
  logic [      WinW-1:0] running_win_q[NumEngines];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEngines; e++) begin
        if (launch_valid_i && launch_i.copies[e]) begin
          running_q[e]     <= 1'b1;
          running_win_q[e] <= launch_i.win;
        end else if (result_valid_i[e]) begin
          running_q[e] <= 1'b0;
        end
      end
    end
  end

  logic [NumEngines-1:0] result_valid_bits;
  logic [NumEngines-1:0] result_from_running;
  logic [NumEngines-1:0] drop_bits;

  always_comb begin
    drop_bits = drop_valid_i ? engine_bit(drop_engine_i) : '0;
    for (int unsigned e = 0; e < NumEngines; e++) begin
      result_valid_bits[e] = result_valid_i[e];
      result_from_running[e] = !result_valid_i[e] ||
          (running_q[e] && (running_win_q[e] == result_i[e].win));
    end
  end

  a_result_from_running :
  assert property (@(posedge clk_i) disable iff (!checking) result_from_running == '1);

  a_launch_idle_engines :
  assert property (@(posedge clk_i) disable iff (!checking)
      launch_valid_i |-> (launch_i.copies & running_q & ~result_valid_bits) == '0);

  a_launch_copies :
  assert property (@(posedge clk_i) disable iff (!checking) launch_valid_i |-> $countones(
      launch_i.copies
  ) <= NumSlots && (launch_i.copies == '0 || launch_i.copies[launch_i.primary]));

  // a launch finds its entry free, or every copy withdrawn before any result
  a_launch_entry :
  assert property (@(posedge clk_i) disable iff (!checking)
      launch_valid_i |-> state_q[launch_i.win] == WinIdle ||
      (state_q[launch_i.win] == WinWait && reported_q[launch_i.win] == '0 &&
       info_q[launch_i.win].copies != '0 &&
       (pending_q[launch_i.win] & ~retired & ~(drop_win_i == launch_i.win ? drop_bits : '0))
       == '0));

  a_drop_engine_range :
  assert property (@(posedge clk_i) disable iff (!checking)
      drop_valid_i |-> 32'(drop_engine_i) < NumEngines);

  a_pick_complete :
  assert property (@(posedge clk_i) disable iff (!checking)
      pick_valid |-> complete[pick_win] && !reread_valid);

  a_final_once :
  assert property (@(posedge clk_i) disable iff (!checking)
      e_valid_q |-> state_q[e_win_q] == WinFinal);

  a_final_has_copy :
  assert property (@(posedge clk_i) disable iff (!checking)
      pick_valid |-> reported_q[pick_win] != '0 || info_q[pick_win].copies == '0);

  // only a window that ran on an engine goes back to the scheduler
  a_requeue_had_copy :
  assert property (@(posedge clk_i) disable iff (!checking)
      e_valid_q && e_requeue_q |-> e_info_q.copies != '0 && !e_verdict_q.decoded);

  a_chosen_not_retired :
  assert property (@(posedge clk_i) disable iff (!checking) reread_valid |-> !retired[d_chosen_q]);

  // an engine result is taken once, and a final result waits for every copy
  for (genvar e = 0; e < NumEngines; e++) begin : g_engine_assert
    a_result_once :
    assert property (@(posedge clk_i) disable iff (!checking)
        accept[e] |-> !reported_q[result_i[e].win][e]);
  end

  a_final_after_copies :
  assert property (@(posedge clk_i) disable iff (!checking)
      pick_valid |-> (pending_q[pick_win] & ~retired) == '0);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
