// =============================================================================
// sbq_rst_sync.sv : reset controller with synchronized fence
// =============================================================================

module sbq_rst_sync #(
    parameter int unsigned Fence  = sbq_pkg::ResetFence,
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic fence_o
);

  localparam int unsigned CountW = sbq_pkg::sbq_clog2(Fence);

  // These flops have no reset because they make the reset. From any state
  // they reach a reset within Stages + Fence + 1 cycles of a low pin, so the
  // pin must stay low for at least 8 cycles.
  logic [Stages-1:0] sync_q;
  logic              request;
  logic              fence_q;
  logic              reset_q;
  logic [CountW-1:0] count_q;
  logic              count_done;

  // ===========================================================================
  // Pin synchronizer
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[Stages-2:0], rst_ni};
  end

  assign request = !sync_q[Stages-1];

  // ===========================================================================
  // Fence and internal reset
  // ===========================================================================

  assign count_done = 32'(count_q) >= Fence - 1;

  always_ff @(posedge clk_i) begin
    if (request) begin
      if (!fence_q) begin
        fence_q <= 1'b1;
        count_q <= '0;
      end else if (reset_q) begin
        if (count_done) reset_q <= 1'b0;
        else count_q <= count_q + 1'b1;
      end
    end else begin
      if (!reset_q) begin
        reset_q <= 1'b1;
        count_q <= '0;
      end else if (fence_q) begin
        if (count_done) fence_q <= 1'b0;
        else count_q <= count_q + 1'b1;
      end
    end
  end

  assign rst_no  = reset_q;
  assign fence_o = fence_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Fence >= 1 && Stages >= 2)
    else $fatal(1, "sbq_rst_sync: needs Fence >= 1 and Stages >= 2");
  end

  // The controller's own state is defined once its pin has been low for a
  // few cycles after power-up, so the checks start after 16 clock edges.
  localparam int unsigned ArmEdges = 16;

  /* verilator lint_off PROCASSINIT */
  int unsigned edges_seen = 0;
  /* verilator lint_on PROCASSINIT */
  always @(posedge clk_i) begin
    if (edges_seen < ArmEdges) edges_seen <= edges_seen + 1;
  end

  logic checks_on;
  assign checks_on = edges_seen >= ArmEdges;

  reset_after_fence :
  assert property (@(posedge clk_i) disable iff (!checks_on) $fell(rst_no) |-> $past(fence_o));

  fence_held_in_reset :
  assert property (@(posedge clk_i) disable iff (!checks_on) fence_o && !rst_no |=> fence_o);
`endif

endmodule
