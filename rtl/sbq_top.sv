// =============================================================================
// sbq_top.sv : Sandbag-QEC decoder top level
// =============================================================================

`include "sbq_typedef.svh"
`include "sbq_assert.svh"

module sbq_top #(
    parameter int unsigned DMax       = 11,
    parameter int unsigned NumEngines = 4
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      presetn_i,
    // syndrome stream
    input  logic                      s_axis_syn_tvalid,
    output logic                      s_axis_syn_tready,
    input  logic [sbq_pkg::DataW-1:0] s_axis_syn_tdata,
    input  logic                      s_axis_syn_tlast,
    input  logic                      s_axis_syn_tuser,
    // commit stream
    output logic                      m_axis_cmt_tvalid,
    input  logic                      m_axis_cmt_tready,
    output logic [sbq_pkg::DataW-1:0] m_axis_cmt_tdata,
    output logic                      m_axis_cmt_tlast,
    output logic                      m_axis_cmt_tuser,
    // logical flips
    output logic                      flip_strobe_o,
    output logic [               1:0] flip_o,
    // registers
    input  logic [              11:0] paddr_i,
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic [              31:0] pwdata_i,
    input  logic [               3:0] pstrb_i,
    input  logic [               2:0] pprot_i,
    output logic [              31:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,
    output logic                      irq_o
);

  import sbq_pkg::*;

  localparam sbq_cfg_t Cfg = sbq_cfg(DMax, NumEngines);
  localparam int unsigned PartnerW = NumEngines * NumEngines;

  `SBQ_TYPEDEF_ALL(Cfg)

  // ===========================================================================
  // Resets
  // ===========================================================================

  logic core_rst_n;
  logic core_fence;
  logic apb_rst_n;
  logic apb_fence;
  logic apb_run;

  // the core's copy of its reset as data is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  sbq_rst_sync u_core_rst (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rst_no (core_rst_n),
      .fence_o(core_fence),
      .run_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  sbq_rst_sync u_apb_rst (
      .clk_i  (clk_i),
      .rst_ni (presetn_i),
      .rst_no (apb_rst_n),
      .fence_o(apb_fence),
      .run_o  (apb_run)
  );

  // The pins reach the ports and the kept state only through the fences,
  // which are flops on clk_i, so a pin edge never lands inside an aperture.
  logic core_open;

  assign core_open = !core_fence;

  // ===========================================================================
  // Registers and the crossing between the two reset domains
  // ===========================================================================

  xcfg_t                                   xcfg_apb;
  logic    [ NumEngines-1:0]               eng_en_apb;
  logic    [ NumEngines-1:0]               retire_apb;

  xcfg_t                                   xcfg_core_q;
  logic    [ NumEngines-1:0]               eng_en_core_q;
  logic    [ NumEngines-1:0]               retire_core;

  logic    [ NumEngines-1:0]               eng_retired;
  logic    [   PartnerW-1:0]               eng_partners;
  logic    [ NumEngines-1:0]               eng_ready;
  logic    [      LiveW-1:0]               live_core;
  logic    [    StatusW-1:0]               status_core;
  logic    [NumCounters-1:0]               count_core;
  logic                                    last_err_valid_core;
  logic    [   LastErrW-1:0]               last_err_core;

  logic    [ NumEngines-1:0]               eng_retired_apb_q;
  logic    [ NumEngines-1:0]               eng_ready_apb_q;
  logic    [      LiveW-1:0]               live_apb_q;
  logic    [    StatusW-1:0]               status_apb;
  logic    [NumCounters-1:0]               count_apb;
  logic                                    last_err_valid_apb;

  logic                                    apb_irq;

  // weight table, register file side
  wt_req_t                                 wt_req;
  logic                                    wt_refuse;
  logic                                    wt_read_start;
  logic                                    wt_take;
  logic                                    wt_end;
  logic                                    wt_rvalid;
  logic    [           31:0]               wt_rdata;
  logic    [            3:0]               wt_loaded;
  logic    [            1:0][WtCountW-1:0] wt_count_core;
  logic    [            1:0][WtCountW-1:0] wt_count_apb_q;
  logic                                    wt_latched;

  sbq_regs #(
      .Cfg     (Cfg),
      .wt_req_t(wt_req_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (apb_rst_n),
      .pin_rst_ni      (presetn_i),
      .fence_i         (apb_fence),
      .core_open_i     (core_open),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (apb_irq),
      .xcfg_o          (xcfg_apb),
      .eng_en_o        (eng_en_apb),
      .retire_o        (retire_apb),
      .eng_retired_i   (eng_retired_apb_q),
      .eng_ready_i     (eng_ready_apb_q),
      .live_i          (live_apb_q),
      .status_set_i    (status_apb),
      .count_i         (count_apb),
      .last_err_valid_i(last_err_valid_apb),
      .last_err_i      (last_err_core),
      .wt_req_o        (wt_req),
      .wt_refuse_i     (wt_refuse),
      .wt_read_start_o (wt_read_start),
      .wt_take_o       (wt_take),
      .wt_end_o        (wt_end),
      .wt_rvalid_i     (wt_rvalid),
      .wt_rdata_i      (wt_rdata),
      .wt_loaded_i     (wt_loaded),
      .wt_count_i      (wt_count_apb_q),
      .wt_latched_i    (wt_latched)
  );

  // Configuration into the core is held while the register file is in its
  // internal reset. No transfer completes in the fence around it, so the
  // value taken in the first fence cycle is that of the last write, and the
  // reset values are taken in the fence after it. The enables leave reset
  // all set, so the scrub hold after a core reset waits for every engine
  // until the register value is loaded.
  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      xcfg_core_q   <= '0;
      eng_en_core_q <= '1;
    end else if (apb_run) begin
      xcfg_core_q   <= xcfg_apb;
      eng_en_core_q <= eng_en_apb;
    end
  end

  // The register file requests a retirement only when the core was open in
  // the cycle before the write completed. The fence can rise in the two
  // cycles up to the request, but the internal reset follows it by
  // ResetFence cycles, so the retirement and its event still come first.
  assign retire_core = retire_apb;

  // Levels from the core are held, and its events dropped, while the core is
  // fenced or in reset.
  always_ff @(posedge clk_i or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      eng_retired_apb_q <= '0;
      eng_ready_apb_q   <= '0;
      live_apb_q        <= '0;
      wt_count_apb_q    <= '0;
    end else if (!core_fence) begin
      eng_retired_apb_q <= eng_retired;
      eng_ready_apb_q   <= eng_ready;
      live_apb_q        <= live_core;
      wt_count_apb_q    <= wt_count_core;
    end
  end

  assign irq_o = apb_irq && !apb_fence;

  // The event of a requested retirement is kept when the core pin falls
  // before the core reports it, because the core reset that follows would
  // otherwise return the engine with no trace of the write.
  localparam int unsigned RetireEventDelay = 2;

  logic [RetireEventDelay-1:0] retire_due_q;
  logic [         StatusW-1:0] status_kept;

  always_ff @(posedge clk_i or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      retire_due_q <= '0;
    end else begin
      retire_due_q <= {retire_due_q[RetireEventDelay-2:0], |retire_core};
    end
  end

  always_comb begin
    status_kept                = '0;
    status_kept[StatusRetired] = retire_due_q[RetireEventDelay-1] && status_core[StatusRetired];
  end

  assign status_apb         = (core_fence ? '0 : status_core) | status_kept;
  assign count_apb          = core_fence ? '0 : count_core;
  assign last_err_valid_apb = last_err_valid_core && !core_fence;

  // ===========================================================================
  // Syndrome ingest
  // ===========================================================================

  logic        [    CycleW-1:0] cycle;
  logic                         syn_tvalid;
  logic                         syn_tready;
  logic                         engines_ready;
  logic                         rb_free;
  logic        [Cfg.SLOT_W-1:0] rb_slot;
  logic                         win_free;
  logic                         rel_free;
  logic        [ Cfg.REL_W-1:0] rel_free_id;
  logic                         rel_freed;
  logic                         spacing_query;
  logic        [    CycleW-1:0] spacing_time;
  logic                         spacing_ok;
  logic                         rb_wr_valid;
  rb_wr_t                       rb_wr;
  logic                         evt_valid;
  round_evt_t                   evt;
  // start and closing pulses have no register
  /* verilator lint_off UNUSEDSIGNAL */
  ingest_evt_t                  ingest_stat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         ingest_active;
  logic                         ingest_holding;
  logic        [           1:0] bank_loaded;
  logic                         wt_latch_valid;
  logic                         wt_latch_bank;
  logic                         wt_unlatch_valid;
  logic                         wt_unlatch_bank;
  logic                         wt_release_valid;
  logic                         wt_release_bank;

  // loaded for both bases, bit 2 * basis + bank of the table
  assign bank_loaded       = wt_loaded[1:0] & wt_loaded[3:2];

  // The ports are closed while the core is. Ingest still sees the master's
  // own tvalid, so a held beat never vanishes for it, and it holds tready
  // low itself after a reset until the engines have scrubbed.
  assign syn_tvalid        = s_axis_syn_tvalid;
  assign s_axis_syn_tready = syn_tready && core_open;
  assign engines_ready     = &(eng_ready | ~eng_en_core_q);

  sbq_ingest #(
      .Cfg        (Cfg),
      .rb_wr_t    (rb_wr_t),
      .round_evt_t(round_evt_t)
  ) u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .s_axis_tvalid_i(syn_tvalid),
      .s_axis_tready_o(syn_tready),
      .s_axis_tdata_i (s_axis_syn_tdata),
      .s_axis_tlast_i (s_axis_syn_tlast),
      .s_axis_tuser_i (s_axis_syn_tuser),
      .cycle_i        (cycle),
      .xcfg_i         (xcfg_core_q),
      .apb_fence_i    (apb_fence),
      .engines_ready_i(engines_ready),
      .bank_loaded_i  (bank_loaded),
      .latch_valid_o  (wt_latch_valid),
      .latch_bank_o   (wt_latch_bank),
      .unlatch_valid_o(wt_unlatch_valid),
      .unlatch_bank_o (wt_unlatch_bank),
      .rb_free_i      (rb_free),
      .rb_slot_i      (rb_slot),
      .win_free_i     (win_free),
      .rel_freed_i    (rel_freed),
      .spacing_query_o(spacing_query),
      .spacing_time_o (spacing_time),
      .spacing_ok_i   (spacing_ok),
      .rb_wr_valid_o  (rb_wr_valid),
      .rb_wr_o        (rb_wr),
      .evt_valid_o    (evt_valid),
      .evt_o          (evt),
      .stat_o         (ingest_stat),
      .active_o       (ingest_active),
      .holding_o      (ingest_holding)
  );

  // ===========================================================================
  // Round buffer
  // ===========================================================================

  logic                      rb_rel_valid;
  rb_range_t                 rb_rel;
  logic       [         1:0] rd_req_valid;
  logic       [         1:0] rd_req_ready;
  rb_rd_req_t [         1:0] rd_req;
  logic       [         1:0] rd_valid;
  logic       [         1:0] rd_ready;
  defect_t    [         1:0] rd_beat;
  // Ring occupancy and the scheduler's not-decoded pulse are read by the
  // testbench only. The checker counts not-decoded windows.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [Cfg.SLOT_W:0] rb_used;
  logic                      sched_not_decoded;
  /* verilator lint_on UNUSEDSIGNAL */

  sbq_round_buffer #(
      .Cfg        (Cfg),
      .rb_wr_t    (rb_wr_t),
      .rb_range_t (rb_range_t),
      .rb_rd_req_t(rb_rd_req_t),
      .defect_t   (defect_t)
  ) u_round_buffer (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .wr_valid_i    (rb_wr_valid),
      .wr_i          (rb_wr),
      .free_o        (rb_free),
      .wr_slot_o     (rb_slot),
      .rel_valid_i   (rb_rel_valid),
      .rel_i         (rb_rel),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_i      (rd_req),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_o          (rd_beat),
      .used_o        (rb_used)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  logic                             epoch_valid;
  epoch_t                           epoch;
  logic       [     NumEngines-1:0] dispatch_valid;
  dispatch_t                        dispatch;
  logic                             dispatch_bank;
  logic       [                1:0] slab_busy;
  logic       [     NumEngines-1:0] abort;
  logic       [     NumEngines-1:0] eng_idle;
  logic       [     NumEngines-1:0] sched_idle;
  logic       [     NumEngines-1:0] result_valid;
  result_t                          result         [NumEngines];
  logic                             launch_valid;
  win_info_t                        launch;
  logic                             drop_valid;
  logic       [      Cfg.ENG_W-1:0] drop_engine;
  logic       [      Cfg.WIN_W-1:0] drop_win;
  logic                             final_valid;
  logic       [      Cfg.WIN_W-1:0] final_win;
  final_t                           final_result;
  logic                             requeue_valid;
  logic       [      Cfg.WIN_W-1:0] requeue_win;
  logic       [Cfg.WIN_ENTRIES-1:0] lo_ok;
  logic       [Cfg.WIN_ENTRIES-1:0] hi_ok;
  logic       [      Cfg.WIN_W-1:0] art_win;
  logic       [        Cfg.VPL-1:0] art_lo;
  logic       [        Cfg.VPL-1:0] art_hi;
  win_flags_t                       carry;
  logic                             clear_valid;
  logic       [      Cfg.WIN_W-1:0] clear_win;

  sbq_scheduler #(
      .Cfg        (Cfg),
      .round_evt_t(round_evt_t),
      .dispatch_t (dispatch_t),
      .win_info_t (win_info_t),
      .epoch_t    (epoch_t),
      .rb_rd_req_t(rb_rd_req_t),
      .rb_range_t (rb_range_t)
  ) u_scheduler (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .evt_valid_i     (evt_valid),
      .evt_i           (evt),
      .win_free_o      (win_free),
      .cycle_i         (cycle),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready),
      .rd_req_o        (rd_req),
      .slab_busy_i     (slab_busy),
      .rel_valid_o     (rb_rel_valid),
      .rel_o           (rb_rel),
      .epoch_valid_o   (epoch_valid),
      .epoch_o         (epoch),
      .rel_free_i      (rel_free),
      .rel_free_id_i   (rel_free_id),
      .dispatch_valid_o(dispatch_valid),
      .dispatch_o      (dispatch),
      .dispatch_bank_o (dispatch_bank),
      .abort_o         (abort),
      .idle_i          (sched_idle),
      .ready_i         (eng_ready),
      .result_valid_i  (result_valid),
      .launch_valid_o  (launch_valid),
      .launch_o        (launch),
      .drop_valid_o    (drop_valid),
      .drop_engine_o   (drop_engine),
      .drop_win_o      (drop_win),
      .final_valid_i   (final_valid),
      .final_win_i     (final_win),
      .requeue_valid_i (requeue_valid),
      .requeue_win_i   (requeue_win),
      .retired_i       (eng_retired),
      .partners_i      (eng_partners),
      .lo_ok_i         (lo_ok),
      .hi_ok_i         (hi_ok),
      .art_win_o       (art_win),
      .art_lo_i        (art_lo),
      .art_hi_i        (art_hi),
      .carry_i         (carry),
      .clear_valid_o   (clear_valid),
      .clear_win_o     (clear_win),
      .eng_en_i        (eng_en_core_q),
      .not_decoded_o   (sched_not_decoded)
  );

  // ===========================================================================
  // Defect streams to the engine copies
  // ===========================================================================

  // The copies of a window are dispatched in the cycle its read request is
  // taken, and the round buffer takes no new request on a port before the end
  // beat of the last one, so the owners of a stream are fixed for its length.
  logic    [           1:0][NumEngines-1:0] owners_q;
  logic    [NumEngines-1:0]                 defect_ready;
  logic    [NumEngines-1:0]                 defect_valid;
  defect_t                                  defect        [NumEngines];
  logic    [NumEngines-1:0]                 eng_basis_q;

  // An aborted copy goes idle but still takes its streams up to their ends,
  // so an engine is offered to the scheduler only once no stream holds it.
  logic    [           1:0]                 stream_open_q;
  logic    [NumEngines-1:0]                 in_stream;
  logic    [           1:0][NumEngines-1:0] slab_owners;

  always_comb begin
    in_stream = '0;
    for (int b = 0; b < 2; b++) begin
      if (stream_open_q[b]) in_stream = in_stream | owners_q[b];
      in_stream = in_stream | slab_owners[b];
    end
  end

  assign sched_idle = eng_idle & ~in_stream;

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      owners_q      <= '0;
      eng_basis_q   <= '0;
      stream_open_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (rd_valid[b] && rd_ready[b] && rd_beat[b].last) stream_open_q[b] <= 1'b0;
        if (rd_req_valid[b] && rd_req_ready[b]) begin
          owners_q[b]      <= dispatch_valid;
          stream_open_q[b] <= 1'b1;
        end
      end
      for (int e = 0; e < NumEngines; e++) begin
        if (dispatch_valid[e]) eng_basis_q[e] <= dispatch.basis;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      rd_ready[b] = (owners_q[b] != '0) && ((defect_ready | ~owners_q[b]) == '1);
    end
    for (int e = 0; e < NumEngines; e++) begin
      defect_valid[e] = rd_valid[eng_basis_q[e]] && rd_ready[eng_basis_q[e]] &&
                        owners_q[eng_basis_q[e]][e];
      defect[e] = rd_beat[eng_basis_q[e]];
    end
  end

  // ===========================================================================
  // Slab streams to the engine copies
  // ===========================================================================

  // A port takes a circuit-level request only when both its defect stream
  // and its slab stream are free, and a phenomenological one once its defect
  // stream is free. The scheduler holds circuit-level windows off a port
  // whose slab stream runs. Each basis reads its own table, so the windows
  // of both bases load their slabs side by side.
  logic     [           1:0]                 slab_ready;
  logic     [           1:0]                 wt_disp_re;
  wt_disp_t [           1:0]                 wt_disp_addr;
  logic     [           1:0][   WtWordW-1:0] wt_disp_rdata;
  logic     [           1:0][NumEngines-1:0] slab_feed_valid;
  slab_t    [           1:0]                 slab_feed;
  logic     [NumEngines-1:0]                 slab_valid;
  slab_t                                     slab            [NumEngines];

  assign slab_busy = ~slab_ready;

  for (genvar b = 0; b < 2; b++) begin : g_slab_feed
    sbq_slab_feed #(
        .Cfg      (Cfg),
        .slab_t   (slab_t),
        .wt_disp_t(wt_disp_t)
    ) u_slab_feed (
        .clk_i   (clk_i),
        .rst_ni  (core_rst_n),
        .take_i  (rd_req_valid[b] && rd_req_ready[b]),
        .graph_i (dispatch.graph),
        .bank_i  (dispatch_bank),
        .d_i     (dispatch.d),
        .owners_i(dispatch_valid),
        .ready_o (slab_ready[b]),
        .owners_o(slab_owners[b]),
        .re_o    (wt_disp_re[b]),
        .addr_o  (wt_disp_addr[b]),
        .rdata_i (wt_disp_rdata[b]),
        .valid_o (slab_feed_valid[b]),
        .slab_o  (slab_feed[b])
    );
  end

  // the owners of the two streams are apart
  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      slab_valid[e] = slab_feed_valid[0][e] || slab_feed_valid[1][e];
      slab[e]       = slab_feed_valid[1][e] ? slab_feed[1] : slab_feed[0];
    end
  end

  // ===========================================================================
  // Engine pool
  // ===========================================================================

  // The correction streams serve the engine testbench only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NumEngines-1:0] corr_valid;
  correction_t                  corr       [NumEngines];
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [NumEngines-1:0] backstop;

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    sbq_engine #(
        .Cfg         (Cfg),
        .dispatch_t  (dispatch_t),
        .defect_t    (defect_t),
        .slab_t      (slab_t),
        .result_t    (result_t),
        .correction_t(correction_t)
    ) u_engine (
        .clk_i           (clk_i),
        .rst_ni          (core_rst_n),
        .ready_o         (eng_ready[e]),
        .idle_o          (eng_idle[e]),
        .dispatch_valid_i(dispatch_valid[e]),
        .dispatch_i      (dispatch),
        .defect_valid_i  (defect_valid[e]),
        .defect_ready_o  (defect_ready[e]),
        .defect_i        (defect[e]),
        .slab_valid_i    (slab_valid[e]),
        .slab_i          (slab[e]),
        .abort_i         (abort[e]),
        .result_valid_o  (result_valid[e]),
        .result_o        (result[e]),
        .corr_valid_o    (corr_valid[e]),
        .corr_o          (corr[e])
    );

    assign backstop[e] = result_valid[e] && result[e].backstop;
  end

  // ===========================================================================
  // Duplicate checker and handoff
  // ===========================================================================

  logic result_valid_list[NumEngines];
  logic chk_window;
  logic chk_duplicated;
  logic chk_voted;
  logic chk_overflow;
  logic chk_not_decoded;
  logic chk_mismatch;
  logic chk_retired;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) result_valid_list[e] = result_valid[e];
  end

  sbq_checker #(
      .Cfg       (Cfg),
      .result_t  (result_t),
      .win_info_t(win_info_t),
      .final_t   (final_t)
  ) u_checker (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .result_valid_i    (result_valid_list),
      .result_i          (result),
      .launch_valid_i    (launch_valid),
      .launch_i          (launch),
      .drop_valid_i      (drop_valid),
      .drop_engine_i     (drop_engine),
      .drop_win_i        (drop_win),
      .final_valid_o     (final_valid),
      .final_win_o       (final_win),
      .final_o           (final_result),
      .requeue_valid_o   (requeue_valid),
      .requeue_win_o     (requeue_win),
      .retired_o         (eng_retired),
      .partners_o        (eng_partners),
      .eng_en_i          (eng_en_core_q),
      .retire_i          (retire_core),
      .stat_window_o     (chk_window),
      .stat_duplicated_o (chk_duplicated),
      .stat_voted_o      (chk_voted),
      .stat_overflow_o   (chk_overflow),
      .stat_not_decoded_o(chk_not_decoded),
      .stat_mismatch_o   (chk_mismatch),
      .stat_retired_o    (chk_retired),
      .last_err_valid_o  (last_err_valid_core),
      .last_err_o        (last_err_core)
  );

  sbq_handoff #(
      .Cfg    (Cfg),
      .final_t(final_t)
  ) u_handoff (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .final_valid_i(final_valid),
      .final_i      (final_result),
      .clear_valid_i(clear_valid),
      .clear_win_i  (clear_win),
      .lo_ok_o      (lo_ok),
      .hi_ok_o      (hi_ok),
      .art_win_i    (art_win),
      .art_lo_o     (art_lo),
      .art_hi_o     (art_hi),
      .carry_o      (carry)
  );

  // ===========================================================================
  // Frame and release
  // ===========================================================================

  logic                  body_valid;
  logic [ Cfg.REL_W-1:0] body_rel;
  logic [Cfg.BEAT_W-1:0] body_beat;
  logic [     DataW-1:0] body_data;
  logic                  done_valid;
  logic [ Cfg.REL_W-1:0] done_rel;
  logic [           1:0] done_flip;
  // frame parity is kept for the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [           1:0] frame_parity;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  rel_late;
  logic                  rel_incomplete;
  logic                  rel_overlap;
  logic                  cmt_tvalid;
  logic                  cmt_tready;
  logic                  strobe;

  sbq_frame #(
      .Cfg    (Cfg),
      .final_t(final_t),
      .epoch_t(epoch_t)
  ) u_frame (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .reserve_valid_i(epoch_valid),
      .reserve_i      (epoch),
      .final_valid_i  (final_valid),
      .final_i        (final_result),
      .body_valid_o   (body_valid),
      .body_rel_o     (body_rel),
      .body_beat_o    (body_beat),
      .body_data_o    (body_data),
      .done_valid_o   (done_valid),
      .done_rel_o     (done_rel),
      .done_flip_o    (done_flip),
      .frame_parity_o (frame_parity)
  );

  sbq_release #(
      .Cfg    (Cfg),
      .epoch_t(epoch_t)
  ) u_release (
      .clk_i              (clk_i),
      .rst_ni             (core_rst_n),
      .cycle_o            (cycle),
      .query_valid_i      (spacing_query),
      .query_time_i       (spacing_time),
      .query_ok_o         (spacing_ok),
      .free_o             (rel_free),
      .free_id_o          (rel_free_id),
      .freed_o            (rel_freed),
      .reserve_valid_i    (epoch_valid),
      .reserve_i          (epoch),
      .body_valid_i       (body_valid),
      .body_rel_i         (body_rel),
      .body_beat_i        (body_beat),
      .body_data_i        (body_data),
      .done_valid_i       (done_valid),
      .done_rel_i         (done_rel),
      .done_flip_i        (done_flip),
      .m_axis_tvalid_o    (cmt_tvalid),
      .m_axis_tready_i    (cmt_tready),
      .m_axis_tdata_o     (m_axis_cmt_tdata),
      .m_axis_tlast_o     (m_axis_cmt_tlast),
      .m_axis_tuser_o     (m_axis_cmt_tuser),
      .flip_strobe_o      (strobe),
      .flip_o             (flip_o),
      .late_o             (rel_late),
      .incomplete_o       (rel_incomplete),
      .overlap_o          (rel_overlap),
      .bank_release_o     (wt_release_valid),
      .bank_release_bank_o(wt_release_bank)
  );

  // ===========================================================================
  // Weight table
  // ===========================================================================

  sbq_weight_table #(
      .Cfg      (Cfg),
      .wt_req_t (wt_req_t),
      .wt_disp_t(wt_disp_t)
  ) u_weight_table (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .apb_rst_ni      (apb_rst_n),
      .core_open_i     (core_open),
      .apb_req_i       (wt_req),
      .apb_refuse_o    (wt_refuse),
      .apb_read_start_i(wt_read_start),
      .apb_take_i      (wt_take),
      .apb_end_i       (wt_end),
      .apb_rvalid_o    (wt_rvalid),
      .apb_rdata_o     (wt_rdata),
      .apb_latched_o   (wt_latched),
      .loaded_o        (wt_loaded),
      .latch_valid_i   (wt_latch_valid),
      .latch_bank_i    (wt_latch_bank),
      .unlatch_valid_i (wt_unlatch_valid),
      .unlatch_bank_i  (wt_unlatch_bank),
      .release_valid_i (wt_release_valid),
      .release_bank_i  (wt_release_bank),
      .count_o         (wt_count_core),
      .disp_re_i       (wt_disp_re),
      .disp_addr_i     (wt_disp_addr),
      .disp_rdata_o    (wt_disp_rdata)
  );

  // a record in progress is cut by a core reset
  assign m_axis_cmt_tvalid = cmt_tvalid && core_open;
  assign cmt_tready        = m_axis_cmt_tready && core_open;
  assign flip_strobe_o     = strobe && core_open;

  // ===========================================================================
  // Status, counters and live state
  // ===========================================================================

  logic ingest_abort;

  assign ingest_abort = ingest_stat.abort_gap || ingest_stat.abort_dup ||
                        ingest_stat.abort_length || ingest_stat.abort_restart;

  always_comb begin
    status_core                   = '0;
    status_core[StatusAbort]      = ingest_abort;
    status_core[StatusDrop]       = ingest_stat.drop;
    status_core[StatusReject]     = ingest_stat.reject;
    status_core[StatusOverflow]   = chk_overflow;
    status_core[StatusNotDecoded] = chk_not_decoded;
    status_core[StatusMismatch]   = chk_mismatch;
    status_core[StatusRetired]    = chk_retired;
    status_core[StatusLate]       = rel_late;
    status_core[StatusBackstop]   = |backstop;

    count_core                    = '0;
    count_core[CountWindows]      = chk_window;
    count_core[CountDuplicated]   = chk_duplicated;
    count_core[CountVoted]        = chk_voted;
    count_core[CountOverflow]     = chk_overflow;
    count_core[CountNotDecoded]   = chk_not_decoded;
    count_core[CountMismatch]     = chk_mismatch;
    count_core[CountLate]         = rel_late;
    count_core[CountAbort]        = ingest_abort;
    count_core[CountDrop]         = ingest_stat.drop;
  end

  assign live_core = {ingest_holding, engines_ready, ingest_active};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, core_rst_n)

  a_release_overlap :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) !rel_overlap)
  else $error("two release intervals overlap");

  a_release_complete :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) !rel_incomplete)
  else $error("record released before it was complete");

  a_no_backstop :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) backstop == '0)
  else $error("engine cycle backstop fired");

  // A retirement reaches a running core, and its event comes in the cycle
  // that the crossing keeps
  // verilog_format: off
  a_retire_core_open :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
      |retire_core |-> !$past(core_fence, RetireEventDelay))
  else $error("retirement requested for a write set up while the core was fenced");

  a_retire_event_kept :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
      $past(|retire_core, RetireEventDelay) && (eng_retired & ~$past(eng_retired)) != '0
      |-> status_apb[StatusRetired])
  else $error("retirement event lost at the core crossing");
  // verilog_format: on

  a_stream_owner :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) $onehot0(
      rd_req_valid & rd_req_ready
  ))
  else $error("two streams started in one cycle");

  a_slab_owners_apart :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   (slab_owners[0] & slab_owners[1]) == '0)
  else $error("an engine owned by both slab streams");

  a_request_port_free :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   (rd_req_valid & ~rd_req_ready) == '0)
  else $error("read request while a defect stream runs");

  a_request_slab_free :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   dispatch.graph == GraphCircuit |-> (rd_req_valid & ~slab_ready) == '0)
  else $error("circuit-level read request while a slab stream runs");
`endif

endmodule
