// =============================================================================
// sbq_engine_abstract.sv : engine stand-in with free results
// =============================================================================

module sbq_engine_abstract #(
    parameter sbq_pkg::sbq_cfg_t Cfg        = sbq_pkg::SbqCfgDefault,
    parameter type               dispatch_t = logic,
    parameter type               result_t   = logic,
    parameter bit                MayHang    = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    output logic ready_o,
    output logic idle_o,

    input logic      dispatch_valid_i,
    input dispatch_t dispatch_i,

    input logic abort_i,

    output logic    result_valid_o,
    output result_t result_o,

    // free choices of the solver
    input logic    scrubbed_i,
    input logic    finish_i,
    input result_t payload_i
);

  import sbq_pkg::*;

  // ===========================================================================
  // Copy state
  // ===========================================================================

  logic                 busy_q;
  logic                 scrub_q;
  logic [Cfg.WIN_W-1:0] win_q;
  logic [  BudgetW-1:0] limit_q;
  logic [  BudgetW-1:0] used_q;
  logic                 done;

  // A copy ends when the solver says so, at its work limit at the latest, or
  // in the cycle after an abort. A copy that may hang ignores its limit and
  // ends only when told or aborted.
  assign done = busy_q && (finish_i || abort_i || (!MayHang && used_q + BudgetW'(1) >= limit_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_o        <= 1'b0;
      busy_q         <= 1'b0;
      scrub_q        <= 1'b0;
      win_q          <= '0;
      limit_q        <= '0;
      used_q         <= '0;
      result_valid_o <= 1'b0;
      result_o       <= '0;
    end else begin
      if (scrubbed_i) ready_o <= 1'b1;
      result_valid_o <= done;
      if (done) begin
        busy_q            <= 1'b0;
        scrub_q           <= 1'b1;
        result_o          <= payload_i;
        result_o.win      <= win_q;
        result_o.aborted  <= abort_i;
        result_o.backstop <= 1'b0;
      end else if (busy_q) begin
        used_q <= used_q + BudgetW'(1);
      end
      if (scrub_q && scrubbed_i) scrub_q <= 1'b0;
      if (dispatch_valid_i) begin
        busy_q  <= 1'b1;
        win_q   <= dispatch_i.win;
        limit_q <= dispatch_i.limit;
        used_q  <= '0;
      end
    end
  end

  assign idle_o = ready_o && !busy_q && !scrub_q && !result_valid_o;

endmodule
