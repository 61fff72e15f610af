// =============================================================================
// sbq_grow.sv : cluster growth passes, step counts and signature
// =============================================================================

`include "sbq_assert.svh"

module sbq_grow #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    parameter type vtx_t = logic [Cfg.LAYER_W+Cfg.ROW_W+Cfg.COL_W-1:0],
    parameter type fuse_edge_t = logic [2*$bits(vtx_t)+4:0],
    parameter type slab_t = logic [Cfg.ROW_W+Cfg.COL_W+sbq_pkg::WtWordW-1:0],
    parameter int unsigned AccW = sbq_pkg::BudgetW,
    parameter int unsigned HeightW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // window, its clear a cycle ahead
    input logic                                   clear_next_i,
    input sbq_pkg::graph_e                        graph_i,
    input logic            [   sbq_pkg::TagW-1:0] tag_i,
    input logic            [  sbq_pkg::DistW-1:0] d_i,
    input sbq_pkg::basis_e                        basis_i,
    input logic            [     Cfg.LAYER_W-1:0] layers_i,
    input logic                                   lower_open_i,
    input logic                                   upper_open_i,
    input logic            [sbq_pkg::WeightW-1:0] w_space_i,
    input logic            [sbq_pkg::WeightW-1:0] w_time_i,
    input logic            [sbq_pkg::BudgetW-1:0] limit_i,

    // slab words of a circuit-level window
    input logic  slab_valid_i,
    input slab_t slab_i,

    // memory scrub
    input logic scrub_valid_i,
    input vtx_t scrub_vtx_i,

    // loaded defects
    input logic load_valid_i,
    input vtx_t load_vtx_i,

    // pass control
    input  logic                            pass_start_i,
    input  logic [                AccW-1:0] pass_base_i,
    input  logic [        Cfg.DEFECT_W-1:0] tree_count_i,
    input  logic [             HeightW-1:0] height_i,
    output logic                            pass_done_o,
    output logic [        Cfg.DEFECT_W-1:0] pass_visits_o,
    output logic [Cfg.DEFECT_W+HeightW-1:0] pass_links_o,
    output logic [        Cfg.DEFECT_W+3:0] pass_fusions_o,
    output logic                            pass_overflow_o,
    output logic                            front_empty_o,
    output logic [     sbq_pkg::CheckW-1:0] grow_sig_o,
    output logic                            busy_o,

    // root lookup for the activity test
    output logic find_valid_o,
    input logic find_ready_i,
    output vtx_t find_vtx_o,
    input logic find_rsp_valid_i,
    input logic find_rsp_parity_i,
    input logic find_rsp_flag_i,
    input logic [HeightW-1:0] find_rsp_height_i,

    // fusion queue toward the fusion unit, and the limit check of its entries
    output logic                     fuse_valid_o,
    input  logic                     fuse_ready_i,
    output fuse_edge_t               fuse_edge_o,
    output logic                     flush_next_o,
    output logic                     entry_go_o,
    input  logic                     entry_head_i,
    input  logic                     entry_valid_i,
    input  logic       [  HeightW:0] entry_links_i,
    input  logic       [HeightW-1:0] entry_height_i,
    input  logic                     entry_tree_i
);

  import sbq_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Dirs = CircuitDirs;
  localparam int unsigned OddW = Cfg.DEFECT_W;
  // a visit can complete twelve edges
  localparam int unsigned FusW = Cfg.DEFECT_W + 4;
  localparam int unsigned RoomW = AccW + 2;
  localparam int unsigned LinkW = Cfg.DEFECT_W + HeightW;
  localparam int unsigned LinkMax = sbq_link_max(Cfg.D_MAX);
  localparam int unsigned VisitMax = CostVisit + CostLink * LinkMax;
  localparam int unsigned FuseMax = CostFuse + 2 * CostLink * LinkMax;

  // Growth room to fusion margin at the end of a walk, less the T and H terms
  localparam int unsigned ConvBase = FuseMax + CostFusePass + CostTree + CostLink - VisitMax;
  // two entries at their worst, less the T and H terms, which lag two cycles
  localparam int unsigned TwoBase = 2 * FuseMax + 2 * CostTree + 12 * CostLink;
  localparam int unsigned SigW = CheckW;
  localparam int unsigned AddrW = 16;

  // ===========================================================================
  // Growth signature map
  // ===========================================================================

  localparam logic [SigW-1:0] SigPoly = 32'h04C1_1DB7;
  localparam logic [1:0] SigPass = 2'b10;
  localparam logic [1:0] SigVisit = 2'b01;
  localparam logic [1:0] SigStop = 2'b11;
  localparam logic [1:0] SigIncrement = 2'b00;
  localparam logic [1:0] SigReach = 2'b10;

  typedef logic [SigW-1:0][SigW-1:0] sig_map_t;

  typedef struct packed {
    logic [Cfg.LAYER_W-1:0] layer;
    logic [Cfg.ROW_W-1:0]   i;
    logic [Cfg.COL_W-1:0]   jh;
  } vertex_t;

  // The fold of one word is 32 shifts of a linear register, so each result
  // bit is the parity of a fixed set of bits of state XOR word. Row k of the
  // map selects the bits that feed result bit k.
  function automatic sig_map_t sig_rows();
    sig_map_t            rows;
    logic     [SigW-1:0] column;
    rows = '0;
    for (int unsigned b = 0; b < SigW; b++) begin
      column = SigW'(1) << b;
      for (int unsigned n = 0; n < SigW; n++) begin
        column = {column[SigW-2:0], 1'b0} ^ (column[SigW-1] ? SigPoly : '0);
      end
      for (int unsigned k = 0; k < SigW; k++) rows[k][b] = column[k];
    end
    return rows;
  endfunction

  localparam sig_map_t SigRows = sig_rows();

  // two folds in one: M(M(s ^ a) ^ b) = M^2 (s ^ a) ^ M b
  function automatic sig_map_t sig_rows_square(sig_map_t rows);
    sig_map_t square;
    square = '0;
    for (int unsigned k = 0; k < SigW; k++) begin
      for (int unsigned b = 0; b < SigW; b++) begin
        for (int unsigned n = 0; n < SigW; n++) square[k][b] ^= rows[k][n] & rows[n][b];
      end
    end
    return square;
  endfunction

  localparam sig_map_t SigRowsSquare = sig_rows_square(SigRows);

  function automatic logic [SigW-1:0] sig_fold(logic [SigW-1:0] state, logic [SigW-1:0] word);
    logic [SigW-1:0] mixed;
    logic [SigW-1:0] folded;
    mixed = state ^ word;
    for (int unsigned k = 0; k < SigW; k++) folded[k] = ^(mixed & SigRows[k]);
    return folded;
  endfunction

  function automatic logic [SigW-1:0] sig_fold_two(logic [SigW-1:0] state, logic [SigW-1:0] first,
                                                   logic [SigW-1:0] second);
    logic [SigW-1:0] mixed;
    logic [SigW-1:0] folded;
    mixed = state ^ first;
    for (int unsigned k = 0; k < SigW; k++) begin
      folded[k] = ^(mixed & SigRowsSquare[k]) ^ ^(second & SigRows[k]);
    end
    return folded;
  endfunction

  // formed at the table width, then widened to the word field
  function automatic logic [AddrW-1:0] vtx_addr(vtx_t vtx);
    vertex_t                 v;
    logic    [Cfg.VTX_W-1:0] addr;
    v = vertex_t'(vtx);
    addr = Cfg.VTX_W'(v.layer) * Cfg.VTX_W'(Cfg.VPL) + Cfg.VTX_W'(v.i) * Cfg.VTX_W'(Cfg.HALF) +
        Cfg.VTX_W'(v.jh);
    return AddrW'(addr);
  endfunction

  // ===========================================================================
  // Declarations
  // ===========================================================================

  logic                                                   growing_q;
  logic                                                   feeding_q;
  logic                                                   overflow_q;
  logic            [               OddW-1:0]              visits_q;
  logic            [               FusW-1:0]              fusions_q;
  logic            [              LinkW-1:0]              links_q;
  logic            [              RoomW-1:0]              room_q;
  logic                                                   fusing_q;
  logic                                                   fast_q;
  logic            [              RoomW-1:0]              conv_q;
  logic            [              RoomW-1:0]              two_max_q;
  logic            [              RoomW-1:0]              entry_own;
  logic            [              RoomW-1:0]              entry_all;
  logic                                                   entry_raise;
  logic                                                   fuse_stop;
  logic                                                   flush_d;
  logic                                                   flush_q;

  logic                                                   halted;
  logic                                                   short;
  logic                                                   stop;
  logic                                                   next_seen;
  logic                                                   read_busy;
  logic                                                   pend_any;
  logic                                                   swap;
  logic                                                   growth_idle;
  logic                                                   finds_idle;
  logic                                                   lookup_busy;
  logic                                                   feed_done;
  logic                                                   eval_busy;
  logic                                                   write_busy;

  logic                                                   pend_valid;
  vtx_t                                                   pend_vtx;
  logic                                                   pend_active;
  logic            [            HeightW-1:0]              pend_height;
  logic                                                   pend_pop;

  logic                                                   eval_valid;
  logic                                                   eval_accept;
  logic            [            HeightW-1:0]              eval_links;
  vtx_t                                                   read_vtx;
  vtx_t                                                   front_head;

  logic                                                   record_valid;
  vtx_t                                                   record_x;
  logic            [               Dirs-1:0]              record_take;
  logic                                                   record_self;
  logic            [               Dirs-1:0]              record_inc;
  logic            [               Dirs-1:0]              record_full;
  logic            [                    3:0]              record_full_count;

  logic                                                   weight_first;
  logic                                                   weight_second;
  logic            [Cfg.ROW_W+Cfg.COL_W-1:0]              weight_plaq;
  logic            [               Dirs-1:0][WeightW-1:0] weight;

  // Mode, basis and distance are registered here, off the descriptor port,
  // because every lane of the geometry, the weight reads and the fusion-queue
  // edge depend on them. The descriptor is latched at dispatch, long before
  // the first pass, and loads and scrubs use none of them.
  sbq_pkg::graph_e                                        graph_q;
  sbq_pkg::basis_e                                        basis_q;
  logic            [              DistW-1:0]              d_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      graph_q <= GraphPhen;
      basis_q <= BasisX;
      d_q     <= '0;
    end else begin
      graph_q <= graph_i;
      basis_q <= basis_i;
      d_q     <= d_i;
    end
  end

  // The control unit gives the next value of its clear register, which is
  // kept here as a copy, so that the port ends at a flop and never reaches a
  // list address.
  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_next_i;
    end
  end

  // ===========================================================================
  // Frontier and activity lookups
  // ===========================================================================

  sbq_grow_front #(
      .Cfg    (Cfg),
      .vtx_t  (vtx_t),
      .HeightW(HeightW)
  ) u_front (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_q),
      .graph_i          (graph_q),
      .d_i              (d_q),
      .basis_i          (basis_q),
      .layers_i         (layers_i),
      .lower_open_i     (lower_open_i),
      .upper_open_i     (upper_open_i),
      .pass_start_i     (pass_start_i),
      .growing_i        (growing_q),
      .halted_i         (halted),
      .flush_i          (flush_q),
      .swap_i           (swap),
      .front_empty_o    (front_empty_o),
      .front_head_o     (front_head),
      .finds_idle_o     (finds_idle),
      .lookup_busy_o    (lookup_busy),
      .load_valid_i     (load_valid_i),
      .load_vtx_i       (load_vtx_i),
      .record_valid_i   (record_valid),
      .record_x_i       (record_x),
      .record_take_i    (record_take),
      .record_self_i    (record_self),
      .find_valid_o     (find_valid_o),
      .find_ready_i     (find_ready_i),
      .find_vtx_o       (find_vtx_o),
      .find_rsp_valid_i (find_rsp_valid_i),
      .find_rsp_parity_i(find_rsp_parity_i),
      .find_rsp_flag_i  (find_rsp_flag_i),
      .find_rsp_height_i(find_rsp_height_i),
      .pend_valid_o     (pend_valid),
      .pend_any_o       (pend_any),
      .pend_vtx_o       (pend_vtx),
      .pend_active_o    (pend_active),
      .pend_height_o    (pend_height),
      .pend_pop_i       (pend_pop)
  );

  // ===========================================================================
  // Support and visited state
  // ===========================================================================

  sbq_grow_eval #(
      .Cfg    (Cfg),
      .vtx_t  (vtx_t),
      .HeightW(HeightW)
  ) u_eval (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_q),
      .graph_i            (graph_q),
      .tag_i              (tag_i),
      .d_i                (d_q),
      .basis_i            (basis_q),
      .layers_i           (layers_i),
      .lower_open_i       (lower_open_i),
      .upper_open_i       (upper_open_i),
      .w_space_i          (w_space_i),
      .w_time_i           (w_time_i),
      .scrub_valid_i      (scrub_valid_i),
      .scrub_vtx_i        (scrub_vtx_i),
      .load_valid_i       (load_valid_i),
      .load_vtx_i         (load_vtx_i),
      .pass_start_i       (pass_start_i),
      .halted_i           (halted),
      .busy_o             (eval_busy),
      .read_busy_o        (read_busy),
      .read_vtx_o         (read_vtx),
      .write_busy_o       (write_busy),
      .pend_valid_i       (pend_valid),
      .pend_vtx_i         (pend_vtx),
      .pend_active_i      (pend_active),
      .pend_height_i      (pend_height),
      .pend_pop_o         (pend_pop),
      .weight_first_o     (weight_first),
      .weight_second_o    (weight_second),
      .weight_plaq_o      (weight_plaq),
      .weight_i           (weight),
      .eval_valid_o       (eval_valid),
      .eval_accept_i      (eval_accept),
      .eval_links_o       (eval_links),
      .record_valid_o     (record_valid),
      .record_x_o         (record_x),
      .record_take_o      (record_take),
      .record_self_o      (record_self),
      .record_inc_o       (record_inc),
      .record_full_o      (record_full),
      .record_full_count_o(record_full_count)
  );

  // ===========================================================================
  // Slab weights of a circuit-level window
  // ===========================================================================

  logic [$bits(slab_t)-1:0] slab_bits;

  assign slab_bits = slab_i;

  sbq_grow_weight #(
      .Cfg(Cfg)
  ) u_weight (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .d_i           (d_q),
      .basis_i       (basis_q),
      .slab_valid_i  (slab_valid_i),
      .slab_plaq_i   (slab_bits[WtWordW+:Cfg.ROW_W+Cfg.COL_W]),
      .slab_word_i   (slab_bits[WtWordW-1:0]),
      .read_first_i  (weight_first),
      .read_plaq_i   (weight_plaq),
      .read_second_i (weight_second),
      // the weights are taken in step with the evaluation stage
      // verilator lint_off PINCONNECTEMPTY
      .weight_valid_o(),
      // verilator lint_on PINCONNECTEMPTY
      .weight_o      (weight)
  );

  // ===========================================================================
  // Fusion queue
  // ===========================================================================

  // The fusion pass may start once every lookup of the growth pass is
  // answered, because a union must not change an activity test.
  sbq_grow_feed #(
      .Cfg        (Cfg),
      .vtx_t      (vtx_t),
      .fuse_edge_t(fuse_edge_t)
  ) u_feed (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_q),
      .graph_i       (graph_q),
      .d_i           (d_q),
      .basis_i       (basis_q),
      .layers_i      (layers_i),
      .lower_open_i  (lower_open_i),
      .upper_open_i  (upper_open_i),
      .pass_start_i  (pass_start_i),
      .start_i       (feeding_q && finds_idle && !overflow_q),
      .halt_i        (overflow_q),
      .done_o        (feed_done),
      .record_valid_i(record_valid),
      .record_x_i    (record_x),
      .record_full_i (record_full),
      .fuse_valid_o  (fuse_valid_o),
      .fuse_ready_i  (fuse_ready_i),
      .fuse_edge_o   (fuse_edge_o)
  );

  // ===========================================================================
  // Limit checks, the overflow rule
  // ===========================================================================

  // The room left for the next vertex is known one cycle after an accept,
  // while that vertex is still in the read or data stage. The pass stops
  // there, and a vertex that the check turns away costs no cycle of its own.
  // A pass starts only on a frontier that is not empty.
  assign short = room_q[RoomW-1];
  assign next_seen = read_busy || pend_any || visits_q == '0;
  assign stop = growing_q && short && next_seen;
  assign eval_accept = eval_valid;
  assign halted = stop || overflow_q;

  // In the fusion pass the room is the margin left for the next entry, and a
  // decided entry shows in it two cycles after its decision. The head entry
  // goes at once while the margin covers two entries at their worst, and
  // otherwise only on the exact margin, when no decision is still to show.
  // Entries enter the fusion unit while the last visits are evaluated, but
  // none is decided before the walk is charged.
  assign entry_raise = entry_height_i > height_i;

  // the entry's own charge and tree edge, and the peel of every tree edge at
  // a height one higher, formed side by side
  assign entry_own = RoomW'(CostFuse) + RoomW'(CostLink) * RoomW'(entry_links_i) +
      (entry_tree_i ? RoomW'(CostTree) + RoomW'(CostLink) * (RoomW'(height_i) + RoomW'(1)) : '0);
  assign entry_all = entry_raise ?
      RoomW'(CostLink) * (RoomW'(tree_count_i) + RoomW'(entry_tree_i) + RoomW'(1)) : '0;

  assign entry_go_o = fusing_q && !overflow_q && (fast_q || !entry_valid_i && !room_q[RoomW-1]);
  assign fuse_stop  = fusing_q && !overflow_q && entry_head_i && !fast_q && !entry_valid_i &&
      room_q[RoomW-1];

  // ===========================================================================
  // Pass control and counts
  // ===========================================================================

  assign growth_idle = finds_idle && !pend_valid && !eval_busy;
  assign swap = growing_q && growth_idle && !pass_start_i && !clear_q;

  // The fusion unit is flushed in the cycle after a stop, which keeps the
  // stop off its issue and decision paths. Nothing is decided in between,
  // and a job taken then is flushed with the rest. The fusion unit keeps its
  // own copy of flush_q, loaded from flush_d.
  assign flush_d = !clear_q && (stop && !overflow_q || fuse_stop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_d;
    end
  end

  assign flush_next_o = flush_d;

  // margin terms that depend on the tree edges and the height
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_q    <= '0;
      two_max_q <= '0;
    end else begin
      conv_q <= RoomW'(ConvBase) + RoomW'(CostLink) * (RoomW'(tree_count_i) + RoomW'(height_i));
      two_max_q <= RoomW'(TwoBase) + RoomW'(2 * CostLink) * (RoomW'(tree_count_i) + RoomW'(height_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      growing_q   <= 1'b0;
      feeding_q   <= 1'b0;
      fusing_q    <= 1'b0;
      overflow_q  <= 1'b0;
      visits_q    <= '0;
      links_q     <= '0;
      fusions_q   <= '0;
      room_q      <= '0;
      fast_q      <= 1'b0;
      pass_done_o <= 1'b0;
    end else begin
      pass_done_o <= 1'b0;
      fast_q      <= !room_q[RoomW-1] && room_q >= two_max_q;
      if (clear_q) begin
        growing_q  <= 1'b0;
        feeding_q  <= 1'b0;
        fusing_q   <= 1'b0;
        overflow_q <= 1'b0;
        fast_q     <= 1'b0;
      end else if (pass_start_i) begin
        growing_q <= 1'b1;
        feeding_q <= 1'b1;
        fusing_q <= 1'b0;
        overflow_q <= 1'b0;
        visits_q <= '0;
        links_q <= '0;
        fusions_q <= '0;
        fast_q <= 1'b0;
        room_q     <= RoomW'(limit_i) - RoomW'(pass_base_i) -
            RoomW'(CostGrowPass + VisitMax + CostStop);
      end else begin
        if (stop || fuse_stop) overflow_q <= 1'b1;
        if (eval_accept) begin
          visits_q <= visits_q + OddW'(1);
          links_q  <= links_q + LinkW'(eval_links);
          room_q   <= room_q - RoomW'(CostVisit) - RoomW'(CostLink) * RoomW'(eval_links);
        end
        if (record_valid) fusions_q <= fusions_q + FusW'(record_full_count);
        if (swap) begin
          growing_q <= 1'b0;
          fusing_q  <= !halted;
          fast_q    <= 1'b0;
          room_q    <= room_q - conv_q;
        end
        if (entry_valid_i) room_q <= room_q - entry_own - entry_all;
        if (feeding_q && !growing_q && growth_idle && feed_done) begin
          feeding_q   <= 1'b0;
          pass_done_o <= 1'b1;
        end
      end
    end
  end

  assign pass_visits_o   = visits_q;
  assign pass_links_o    = links_q;
  assign pass_fusions_o  = fusions_q;
  assign pass_overflow_o = overflow_q;

  // ===========================================================================
  // Growth signature
  // ===========================================================================

  // A pass word is owed in the first cycle of a pass unless the reservation
  // stops the pass there. The stop word names the vertex that was turned
  // away: the one in the read stage, else the oldest answered lookup, else
  // the first vertex of the list when no vertex was accepted yet. The stop
  // word waits one cycle, because it can come with the record of the last
  // visit, which is folded first.
  logic            pass_first_q;
  logic            stop_owed_q;
  vtx_t            stop_vtx_q;
  logic            word_valid_q;
  logic            word_two_q;
  logic [SigW-1:0] word_q;
  logic [SigW-1:0] word_second_q;
  logic [SigW-1:0] sig_q;
  logic            pass_word;
  logic            stop_first;
  vtx_t            stop_vtx;

  assign pass_word  = pass_first_q && !stop;
  assign stop_first = stop && !overflow_q;
  assign stop_vtx   = read_busy ? read_vtx : (pend_any ? pend_vtx : front_head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_first_q  <= 1'b0;
      stop_owed_q   <= 1'b0;
      stop_vtx_q    <= '0;
      word_valid_q  <= 1'b0;
      word_two_q    <= 1'b0;
      word_q        <= '0;
      word_second_q <= '0;
      sig_q         <= '0;
    end else if (clear_q) begin
      pass_first_q <= 1'b0;
      stop_owed_q  <= 1'b0;
      word_valid_q <= 1'b0;
      sig_q        <= '0;
    end else begin
      pass_first_q <= pass_start_i;
      stop_owed_q  <= stop_first;
      if (stop_first) stop_vtx_q <= stop_vtx;

      // words in the order charged
      // A circuit-level visit owes two words, its increments and its
      // completed edges, which are folded together.
      word_valid_q <= pass_word || record_valid || stop_owed_q;
      word_two_q <= record_valid && graph_q == GraphCircuit;
      word_second_q <= {SigVisit, SigReach, record_full, vtx_addr(record_x)};
      if (record_valid && graph_q == GraphCircuit) begin
        word_q <= {SigVisit, SigIncrement, record_inc, vtx_addr(record_x)};
      end else if (record_valid) begin
        word_q <= {
          SigVisit, record_inc[PhenDirs-1:0], 2'b00, record_full[PhenDirs-1:0], vtx_addr(record_x)
        };
      end else if (stop_owed_q) begin
        word_q <= {SigStop, 14'd0, vtx_addr(stop_vtx_q)};
      end else begin
        word_q <= {SigPass, 30'd0};
      end

      if (word_valid_q) begin
        sig_q <= word_two_q ? sig_fold_two(sig_q, word_q, word_second_q) : sig_fold(sig_q, word_q);
      end
    end
  end

  assign grow_sig_o = sig_q;
  assign busy_o = growing_q || feeding_q || lookup_busy || write_busy || stop_owed_q ||
      word_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
  default disable iff (!sbq_checking);

  // pass sequence
  pass_from_rest :
  assert property (@(posedge clk_i) pass_start_i |-> !busy_o);

  fusion_after_lookups :
  assert property (@(posedge clk_i) fuse_valid_o |-> finds_idle);

  // a vertex reaches evaluation only with room for its visit
  evaluated_within_room :
  assert property (@(posedge clk_i) eval_valid |-> !short && !overflow_q);

  // the registered mode and basis have settled before a pass
  mode_settled :
  assert property (@(posedge clk_i)
      pass_start_i |-> graph_q == graph_i && basis_q == basis_i && d_q == d_i);

  // at most one signature word per cycle
  one_signature_word :
  assert property (@(posedge clk_i) $onehot0({pass_word, record_valid, stop_owed_q}));

  // every pass opens with its pass word or with its stop
  pass_opens_signature :
  assert property (@(posedge clk_i) pass_first_q |-> pass_word || stop_first);

  // the stop names a vertex behind the accepted ones, not a visited one
  stop_after_records :
  assert property (@(posedge clk_i) stop_first |-> !eval_valid);
`endif

endmodule
