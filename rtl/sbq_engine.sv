// =============================================================================
// sbq_engine.sv : union-find decoding engine with loader and result
// =============================================================================

`include "sbq_assert.svh"
`include "sbq_typedef.svh"

module sbq_engine #(
    parameter sbq_pkg::sbq_cfg_t Cfg          = sbq_pkg::SbqCfgDefault,
    parameter type               dispatch_t   = logic,
    parameter type               defect_t     = logic,
    parameter type               result_t     = logic,
    parameter type               correction_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    output logic ready_o,
    output logic idle_o,

    input logic      dispatch_valid_i,
    input dispatch_t dispatch_i,

    input  logic    defect_valid_i,
    output logic    defect_ready_o,
    input  defect_t defect_i,

    input logic abort_i,

    output logic    result_valid_o,
    output result_t result_o,

    output logic        corr_valid_o,
    output correction_t corr_o
);

  import sbq_pkg::*;

  // ===========================================================================
  // Sizes and local types
  // ===========================================================================

  localparam int unsigned LayerW = Cfg.LAYER_W;
  localparam int unsigned RowW = Cfg.ROW_W;
  localparam int unsigned ColW = Cfg.COL_W;
  localparam int unsigned Half = Cfg.HALF;
  localparam int unsigned Vpl = Cfg.VPL;
  localparam int unsigned DMax = Cfg.D_MAX;
  localparam int unsigned CycW = BudgetW + 1;
  localparam int unsigned OddW = Cfg.DEFECT_W;
  localparam int unsigned FusW = Cfg.DEFECT_W + 3;
  localparam int unsigned TreeW = Cfg.DEFECT_W;

  // Work is only charged past the limit by the load, which has no check, so
  // the larger of the limit and the largest load work bounds every sum that
  // the accumulator and the checks form.
  localparam int unsigned LinkMax = sbq_link_max(DMax);
  localparam int unsigned HeightW = sbq_height_w(DMax);
  localparam int unsigned LinkW = Cfg.DEFECT_W + HeightW;
  localparam int unsigned LoadMax = Cfg.LAYERS_MAX * Cfg.S_MAX + 2 * Vpl;
  localparam int unsigned AccW = sbq_acc_w(DMax, LoadMax);
  localparam int unsigned PopW = sbq_clog2(2 * Vpl + 1);

  // memory scrub
  localparam int unsigned ScrubDepth = (Cfg.LAYERS_MAX + 1) * Vpl;
  localparam int unsigned ScrubChunk = (ScrubDepth + ScrubDivisor - 1) / ScrubDivisor;
  localparam int unsigned ChunkW = sbq_clog2(2 * ScrubChunk + 1);
  localparam int unsigned LapW = sbq_clog2(ScrubDivisor + 2);

  // field names fixed by the fusion and peeling interfaces
  // verilator lint_off SYMRSVDWORD
  `SBQ_TYPEDEF_VTX(Cfg)
  `SBQ_TYPEDEF_ENGINE(Cfg)
  // verilator lint_on SYMRSVDWORD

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
  logic                    dispatch;
  logic                    running;
  logic                    backstop_fire;
  logic                    abort_fire;

  assign desc_in = dispatch_i;
  assign dispatch = dispatch_valid_i && state_q == StIdle;
  assign running  = !result_sent_q && (state_q inside {StStart, StLoad, StDecide, StPass,
                                                       StFuseWait, StPeel, StFinish});

  // ===========================================================================
  // Loader
  // ===========================================================================

  logic            load_valid;
  vtx_t            load_vtx;
  logic            load_end;
  logic            load_taken;
  logic            stream_last;
  logic            count_last;
  logic [PopW-1:0] art_pop;

  sbq_engine_load #(
      .Cfg     (Cfg),
      .vtx_t   (vtx_t),
      .defect_t(defect_t),
      .PopW    (PopW)
  ) u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (dispatch),
      .start_art_lo_i(desc_in.art_lo),
      .start_art_hi_i(desc_in.art_hi),
      .layers_i      (desc_q.layers),
      .count_i       (state_q == StStart),
      .count_last_o  (count_last),
      .art_pop_o     (art_pop),
      .load_i        (state_q == StLoad),
      .drop_i        (stream_open_q && aborted_q),
      .defect_valid_i(defect_valid_i),
      .defect_ready_o(defect_ready_o),
      .defect_i      (defect_i),
      .load_valid_o  (load_valid),
      .load_vtx_o    (load_vtx),
      .load_end_o    (load_end),
      .stream_taken_o(load_taken),
      .stream_last_o (stream_last)
  );

  // ===========================================================================
  // Units
  // ===========================================================================

  logic                          pass_start;
  logic       [        AccW-1:0] pass_base;
  logic                          pass_done;
  logic       [        OddW-1:0] pass_visits;
  // The links of a pass are charged within the limit, so they stay below the
  // accumulator's range and its bits above it are never set.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [       LinkW-1:0] pass_links;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [        FusW-1:0] pass_queued;
  logic                          pass_overflow;
  logic                          front_empty;
  logic       [      CheckW-1:0] grow_sig;
  logic                          grow_busy;

  logic                          scrub_valid;
  vtx_t                          scrub_vtx;
  logic       [   Cfg.VTX_W-1:0] scrub_addr;

  logic                          grow_find_valid;
  logic                          grow_find_ready;
  vtx_t                          grow_find_vtx;
  logic                          peel_find_valid;
  logic                          peel_find_ready;
  vtx_t                          peel_find_vtx;
  logic                          find_valid;
  logic                          find_ready;
  vtx_t                          find_vtx;
  logic                          find_rsp_valid;
  logic       [   Cfg.VTX_W-1:0] find_rsp_root;
  logic                          find_rsp_parity;
  logic                          find_rsp_flag;
  logic       [     HeightW-1:0] find_rsp_height;
  logic                          find_to_peel_q;

  logic                          fuse_valid;
  logic                          fuse_ready;
  fuse_edge_t                    fuse_edge;
  logic                          fuse_idle;
  logic                          fuse_flush;
  logic                          entry_go;
  logic                          entry_head;
  logic                          entry_valid;
  logic       [       HeightW:0] entry_links;
  logic       [     HeightW-1:0] entry_height;
  logic                          tree_valid;
  fuse_edge_t                    tree_edge;
  logic       [        OddW-1:0] odd;
  logic       [      CheckW-1:0] fuse_check;

  logic                          peel_start;
  logic                          peel_done;
  logic       [Cfg.DEFECT_W-1:0] peel_tree_count;
  logic                          peel_corr_valid;
  fuse_edge_t                    peel_corr_edge;

  sbq_grow #(
      .Cfg        (Cfg),
      .vtx_t      (vtx_t),
      .fuse_edge_t(fuse_edge_t),
      .AccW       (AccW),
      .HeightW    (HeightW)
  ) u_grow (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_q),
      .tag_i            (tag_q),
      .d_i              (desc_q.d),
      .basis_i          (desc_q.basis),
      .layers_i         (desc_q.layers),
      .lower_open_i     (desc_q.lower_open),
      .upper_open_i     (desc_q.upper_open),
      .w_space_i        (desc_q.w_space),
      .w_time_i         (desc_q.w_time),
      .limit_i          (desc_q.limit),
      .scrub_valid_i    (scrub_valid),
      .scrub_vtx_i      (scrub_vtx),
      .load_valid_i     (load_valid),
      .load_vtx_i       (load_vtx),
      .pass_start_i     (pass_start),
      .pass_base_i      (pass_base),
      .tree_count_i     (tree_count_q),
      .height_i         (height_q),
      .pass_done_o      (pass_done),
      .pass_visits_o    (pass_visits),
      .pass_links_o     (pass_links),
      .pass_fusions_o   (pass_queued),
      .pass_overflow_o  (pass_overflow),
      .front_empty_o    (front_empty),
      .grow_sig_o       (grow_sig),
      .busy_o           (grow_busy),
      .find_valid_o     (grow_find_valid),
      .find_ready_i     (grow_find_ready),
      .find_vtx_o       (grow_find_vtx),
      .find_rsp_valid_i (find_rsp_valid && !find_to_peel_q),
      .find_rsp_parity_i(find_rsp_parity),
      .find_rsp_flag_i  (find_rsp_flag),
      .find_rsp_height_i(find_rsp_height),
      .fuse_valid_o     (fuse_valid),
      .fuse_ready_i     (fuse_ready),
      .fuse_edge_o      (fuse_edge),
      .flush_o          (fuse_flush),
      .entry_go_o       (entry_go),
      .entry_head_i     (entry_head),
      .entry_valid_i    (entry_valid),
      .entry_links_i    (entry_links),
      .entry_height_i   (entry_height),
      .entry_tree_i     (tree_valid)
  );

  // one lookup port, owned by growth or by peeling
  assign find_valid      = find_to_peel_q ? peel_find_valid : grow_find_valid;
  assign find_vtx        = find_to_peel_q ? peel_find_vtx : grow_find_vtx;
  assign grow_find_ready = find_ready && !find_to_peel_q;
  assign peel_find_ready = find_ready && find_to_peel_q;

  sbq_fuse #(
      .Cfg        (Cfg),
      .vtx_t      (vtx_t),
      .fuse_edge_t(fuse_edge_t),
      .HeightW    (HeightW)
  ) u_fuse (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_q),
      .flush_i          (fuse_flush),
      .tag_i            (tag_q),
      .scrub_valid_i    (scrub_valid),
      .scrub_addr_i     (scrub_addr),
      .init_valid_i     (load_valid),
      .init_vtx_i       (load_vtx),
      .find_valid_i     (find_valid),
      .find_ready_o     (find_ready),
      .find_vtx_i       (find_vtx),
      .find_rsp_valid_o (find_rsp_valid),
      .find_rsp_root_o  (find_rsp_root),
      .find_rsp_parity_o(find_rsp_parity),
      .find_rsp_flag_o  (find_rsp_flag),
      .find_rsp_height_o(find_rsp_height),
      .fuse_valid_i     (fuse_valid),
      .fuse_ready_o     (fuse_ready),
      .fuse_edge_i      (fuse_edge),
      .fuse_idle_o      (fuse_idle),
      .entry_go_i       (entry_go),
      .entry_head_o     (entry_head),
      .entry_valid_o    (entry_valid),
      .entry_links_o    (entry_links),
      .entry_height_o   (entry_height),
      .tree_valid_o     (tree_valid),
      .tree_edge_o      (tree_edge),
      .odd_o            (odd),
      .fuse_check_o     (fuse_check)
  );

  sbq_peel #(
      .Cfg         (Cfg),
      .vtx_t       (vtx_t),
      .fuse_edge_t (fuse_edge_t),
      .correction_t(correction_t)
  ) u_peel (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_q),
      .tag_i             (tag_q),
      .scrub_valid_i     (scrub_valid),
      .scrub_addr_i      (scrub_addr),
      .d_i               (desc_q.d),
      .basis_i           (desc_q.basis),
      .layers_i          (desc_q.layers),
      .lower_open_i      (desc_q.lower_open),
      .upper_open_i      (desc_q.upper_open),
      .init_valid_i      (load_valid),
      .init_vtx_i        (load_vtx),
      .tree_valid_i      (tree_valid),
      .tree_edge_i       (tree_edge),
      .tree_count_o      (peel_tree_count),
      .start_i           (peel_start),
      .done_o            (peel_done),
      .pfind_valid_o     (peel_find_valid),
      .pfind_ready_i     (peel_find_ready),
      .pfind_vtx_o       (peel_find_vtx),
      .pfind_rsp_valid_i (find_rsp_valid && find_to_peel_q),
      .pfind_rsp_parity_i(find_rsp_parity),
      .pfind_rsp_flag_i  (find_rsp_flag),
      .corr_valid_o      (peel_corr_valid),
      .corr_edge_o       (peel_corr_edge)
  );

  logic unused_units;
  assign unused_units = ^{find_rsp_root, peel_tree_count, pass_queued};

  // ===========================================================================
  // Corrections: owner, slot, masks and signature
  // ===========================================================================

  logic                   corr_busy;
  logic [Cfg.DQ_BITS-1:0] data_mask;
  logic [        Vpl-1:0] cross_lo;
  logic [        Vpl-1:0] cross_hi;
  logic [     CheckW-1:0] peel_sig;

  sbq_engine_corr #(
      .Cfg         (Cfg),
      .vtx_t       (vtx_t),
      .fuse_edge_t (fuse_edge_t),
      .dispatch_t  (dispatch_t),
      .correction_t(correction_t)
  ) u_corr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (dispatch),
      .desc_i      (desc_q),
      .edge_valid_i(peel_corr_valid && !result_sent_q && state_q == StPeel),
      .edge_i      (peel_corr_edge),
      .corr_valid_o(corr_valid_o),
      .corr_o      (corr_o),
      .busy_o      (corr_busy),
      .data_mask_o (data_mask),
      .cross_lo_o  (cross_lo),
      .cross_hi_o  (cross_hi),
      .peel_sig_o  (peel_sig)
  );

  // ===========================================================================
  // Scrub pointer
  // ===========================================================================

  logic [   LayerW-1:0] scrub_layer_q;
  logic [     RowW-1:0] scrub_row_q;
  logic [     ColW-1:0] scrub_col_q;
  logic [Cfg.VTX_W-1:0] scrub_lin_q;
  logic [   ChunkW-1:0] scrub_left_q;
  logic                 scrub_wrap;
  logic [     LapW-1:0] laps_q;

  assign scrub_valid = state_q == StScrubAll || state_q == StScrub;
  assign scrub_vtx = '{layer: scrub_layer_q, plaq: '{i: scrub_row_q, jh: scrub_col_q}};
  assign scrub_addr = scrub_lin_q;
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
  // Control
  // ===========================================================================

  logic [AccW-1:0] pass_cost;
  logic [AccW-1:0] fuse_charge_q;
  logic [FusW-1:0] pass_fusions;
  logic            height_raise;
  logic            decide_grow;
  logic            first_pass_q;

  assign abort_fire = abort_i && running;
  // The result register adds a cycle, so the backstop fires one cycle before
  // the limit and its result still comes within the limit.
  assign backstop_fire = running && !abort_i && cycles_q + CycW'(1) == CycW'(desc_q.limit);
  assign pass_base = used_q + peel_q + AccW'(CostFinish);
  assign pass_cost     = ((pass_visits != '0) ? AccW'(CostGrowPass) : '0) +
      (pass_overflow ? AccW'(CostStop) : '0) + AccW'(pass_visits) * AccW'(CostVisit) +
      AccW'(pass_links) * AccW'(CostLink) + fuse_charge_q;

  // Entry charges of the running pass, the first carrying the pass start. The
  // peel charge of every tree edge at the largest height is kept as tree
  // edges and heights grow.
  assign height_raise = entry_valid && entry_height > height_q;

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
      end else if (entry_valid) begin
        fuse_charge_q <= fuse_charge_q + AccW'(CostFuse) + AccW'(CostLink) * AccW'(entry_links) +
            ((pass_fusions == '0) ? AccW'(CostFusePass) : '0);
        pass_fusions <= pass_fusions + FusW'(1);
      end
      if (height_raise) height_q <= entry_height;
      peel_q <= peel_q + (tree_valid ? AccW'(CostTree) + AccW'(CostLink) * AccW'(height_q) : '0) +
          (height_raise ? AccW'(CostLink) * (AccW'(tree_count_q) + AccW'(tree_valid)) : '0);
    end
  end

  assign pass_start  = state_q == StDecide && decide_grow;
  assign peel_start  = state_q == StDecide && !decide_grow;

  // growth goes on while an odd cluster and a frontier remain
  assign decide_grow = !overflow_q && !front_empty && (first_pass_q ? defects_q != '0 : odd != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StScrubAll;
      desc_q         <= '0;
      tag_q          <= '0;
      clear_q        <= 1'b0;
      used_q         <= '0;
      tree_count_q   <= '0;
      cycles_q       <= '0;
      overflow_q     <= 1'b0;
      stream_open_q  <= 1'b0;
      result_sent_q  <= 1'b0;
      aborted_q      <= 1'b0;
      defects_q      <= '0;
      first_pass_q   <= 1'b0;
      find_to_peel_q <= 1'b0;
      scrub_left_q   <= '0;
      ready_o        <= 1'b0;
    end else begin
      clear_q <= 1'b0;
      if (running) cycles_q <= cycles_q + CycW'(1);
      if (tree_valid) tree_count_q <= tree_count_q + TreeW'(1);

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
            clear_q <= 1'b1;
            used_q <= AccW'(CostStart);
            tree_count_q <= '0;
            cycles_q <= CycW'(1);
            overflow_q <= 1'b0;
            stream_open_q <= 1'b1;
            result_sent_q <= 1'b0;
            aborted_q <= 1'b0;
            defects_q <= '0;
            first_pass_q <= 1'b1;
            find_to_peel_q <= 1'b0;
          end
        end

        StStart: begin
          if (count_last) state_q <= StLoad;
        end

        StLoad: begin
          if (load_taken) used_q <= used_q + AccW'(CostLoad);
          if (load_valid) defects_q <= defects_q + OddW'(1);
          if (load_end) begin
            state_q       <= StDecide;
            stream_open_q <= 1'b0;
            used_q        <= used_q + AccW'(art_pop) * AccW'(CostLoad);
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
          if (pass_done) state_q <= StFuseWait;
        end

        StFuseWait: begin
          if (fuse_idle) begin
            state_q    <= StDecide;
            used_q     <= used_q + pass_cost;
            overflow_q <= pass_overflow;
          end
        end

        StPeel: begin
          if (peel_done) state_q <= StFinish;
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
          if (!clear_q && !grow_busy && fuse_idle && !fuse_valid && !corr_busy) begin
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
      if (stream_last) stream_open_q <= 1'b0;

      // an abort clears every unit at once, peeling included
      if (abort_fire || backstop_fire) begin
        state_q       <= StDrain;
        clear_q       <= 1'b1;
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
        result_o.grow_sig <= grow_sig;
        result_o.fuse_check <= fuse_check;
        result_o.peel_sig <= peel_sig;
        result_o.data_mask <= data_mask;
        result_o.cross_lo <= cross_lo;
        result_o.cross_hi <= cross_hi;
      end
    end
  end

  assign idle_o = state_q == StIdle;

  logic unused_ctrl;
  assign unused_ctrl = ^{desc_q.kind};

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
  assert property (@(posedge clk_i) scrub_valid |-> !grow_busy && fuse_idle);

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
      state_q == StFuseWait && fuse_idle && (pass_visits != '0 || pass_overflow) |->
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
    end else if (state_q == StLoad && load_end) begin
      load_used_q <= used_q + AccW'(art_pop) * AccW'(CostLoad);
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
  assert property (@(posedge clk_i) height_raise |-> 32'(entry_height) == 32'(height_q) + 1);

  peel_charge :
  assert property (@(posedge clk_i)
      32'(peel_q) == 32'(tree_count_q) * (CostTree + CostLink * 32'(height_q)));

  entries_from_queue :
  assert property (@(posedge clk_i)
      state_q == StFuseWait && fuse_idle |-> 32'(pass_fusions) <= 32'(pass_queued));

  // the neighbour logic is as wide as D_MAX
  distance_within_build :
  assert property (@(posedge clk_i) dispatch |-> desc_in.d <= DistW'(DMax));

  // the accumulator and the reservation are sized to hold every sum
  work_within_width :
  assert property (@(posedge clk_i)
      state_q == StFuseWait && fuse_idle |-> 33'(used_q) + 33'(pass_cost) < 33'(1) << AccW);

  check_within_width :
  assert property (@(posedge clk_i)
      pass_start |-> 33'(used_q) + 33'(peel_q) + 33'(CostFinish) +
      33'(CostGrowPass + CostVisit + CostLink * LinkMax + CostStop) < 33'(1) << AccW);

  aborted_result_at_once :
  assert property (@(posedge clk_i) abort_fire |=> result_valid_o && result_o.aborted);
`endif

endmodule
