// =============================================================================
// sbq_engine_tb.sv : decoding engine test wrapper
// =============================================================================

`include "sbq_typedef.svh"

module sbq_engine_tb #(
    parameter  int unsigned       DMax       = 11,
    parameter  int unsigned       NumEngines = 4,
    localparam sbq_pkg::sbq_cfg_t Cfg        = sbq_pkg::sbq_cfg(DMax, NumEngines),
    localparam int unsigned       LayerW     = Cfg.LAYER_W,
    localparam int unsigned       VtxW       = Cfg.LAYER_W + Cfg.ROW_W + Cfg.COL_W,
    localparam int unsigned       DispatchW  = Cfg.WIN_W + 7 * LayerW + 2 * Cfg.VPL + 37,
    localparam int unsigned       SlabW      = Cfg.ROW_W + Cfg.COL_W + sbq_pkg::WtWordW,
    localparam int unsigned       DefectW    = 1 + VtxW,
    localparam int unsigned       ResultW    = Cfg.WIN_W + 115 + Cfg.DQ_BITS + 2 * Cfg.VPL,
    localparam int unsigned       CorrW      = VtxW + 4
) (
    input logic clk_i,
    input logic rst_ni,

    output logic ready_o,
    output logic idle_o,

    input logic                 dispatch_valid_i,
    input logic [DispatchW-1:0] dispatch_i,

    input  logic               defect_valid_i,
    output logic               defect_ready_o,
    input  logic [DefectW-1:0] defect_i,

    input logic             slab_valid_i,
    input logic [SlabW-1:0] slab_i,

    input logic abort_i,

    output logic               result_valid_o,
    output logic [ResultW-1:0] result_o,

    output logic             corr_valid_o,
    output logic [CorrW-1:0] corr_o
);

  `SBQ_TYPEDEF_ALL(Cfg)

  dispatch_t   dispatch;
  defect_t     defect;
  slab_t       slab;
  result_t     result;
  correction_t corr;

  assign dispatch = dispatch_t'(dispatch_i);
  assign defect   = defect_t'(defect_i);
  assign slab     = slab_t'(slab_i);
  assign result_o = ResultW'(result);
  assign corr_o   = CorrW'(corr);

  sbq_engine #(
      .Cfg         (Cfg),
      .dispatch_t  (dispatch_t),
      .defect_t    (defect_t),
      .slab_t      (slab_t),
      .result_t    (result_t),
      .correction_t(correction_t)
  ) u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_o         (ready_o),
      .idle_o          (idle_o),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_i      (dispatch),
      .defect_valid_i  (defect_valid_i),
      .defect_ready_o  (defect_ready_o),
      .defect_i        (defect),
      .slab_valid_i    (slab_valid_i),
      .slab_i          (slab),
      .abort_i         (abort_i),
      .result_valid_o  (result_valid_o),
      .result_o        (result),
      .corr_valid_o    (corr_valid_o),
      .corr_o          (corr)
  );

  // port widths follow the structs of the build
  if ($bits(
          dispatch_t
      ) != DispatchW || $bits(
          defect_t
      ) != DefectW || $bits(
          result_t
      ) != ResultW || $bits(
          correction_t
      ) != CorrW) begin : g_width_check
    $error("sbq_engine_tb: port widths differ from the struct widths");
  end

  // ===========================================================================
  // Pass overhead monitor
  // ===========================================================================

  // Per growth pass that ran to its end: the cycles over its visits and
  // fusions at two cycles each, the pass cycles of its first lookup answer
  // and of its first visit, and the cycles from its last fusion-queue entry
  // to the idle fusion unit. The bench reads the worst of each at the end.
  localparam int StPass = 5;
  localparam int StFuseWait = 6;

  int pass_age = 0;
  int first_answer = 0;
  int first_visit = 0;
  int last_entry = 0;
  int worst_pass_overhead = 0;
  int worst_first_answer = 0;
  int worst_first_visit = 0;
  int worst_fusion_tail = 0;
  int pass_overhead;

  assign pass_overhead = int'(u_engine.u_ctrl.pass_cycles_q) + 1 -
      sbq_pkg::CostVisit * int'(u_engine.pass_visits) -
      sbq_pkg::CostFuse * int'(u_engine.u_ctrl.pass_fusions);

  always @(posedge clk_i) begin
    if (u_engine.pass_start) begin
      pass_age     = 1;
      first_answer = 0;
      first_visit  = 0;
      last_entry   = 0;
    end else if (u_engine.u_ctrl.state_q inside {StPass, StFuseWait}) begin
      pass_age = pass_age + 1;
      if (u_engine.u_grow.find_rsp_valid_i && first_answer == 0) first_answer = pass_age;
      if (u_engine.u_grow.eval_accept && first_visit == 0) first_visit = pass_age;
      if (u_engine.fuse_valid && u_engine.fuse_ready) last_entry = pass_age;
      if (u_engine.u_ctrl.state_q == StFuseWait && u_engine.fuse_idle &&
          u_engine.pass_visits != '0 && !u_engine.pass_overflow) begin
        if (pass_overhead > worst_pass_overhead) worst_pass_overhead = pass_overhead;
        if (first_answer > worst_first_answer) worst_first_answer = first_answer;
        if (first_visit > worst_first_visit) worst_first_visit = first_visit;
        if (last_entry != 0 && pass_age - last_entry > worst_fusion_tail) begin
          worst_fusion_tail = pass_age - last_entry;
        end
      end
    end
  end

endmodule
