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
    output logic fence_o,
    // internal reset released, for use as data
    output logic run_o
);

  // These flops have no reset because they make the reset. Every one of them
  // is loaded from the synchronized pin alone, never from its own state, so a
  // pin held low for Stages + Fence + 1 cycles defines them from any start,
  // also from unknown values in a gate-level run. The pin must stay low for
  // at least 8 cycles.
  logic [Stages-1:0] sync_q;
  logic              request;
  logic [ Fence-1:0] assert_q;
  logic [ Fence-1:0] release_q;
  logic              fence_q;
  logic              reset_q;
  logic              run_q;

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

  // The fence rises in the first cycle of a request and the internal reset
  // follows Fence cycles later. On release the internal reset ends first and
  // the fence drops Fence cycles later. run_q repeats the internal reset in a
  // flop of its own, so that logic which needs the reset state as data never
  // loads the net that resets the domain.
  always_ff @(posedge clk_i) begin
    if (request) begin
      assert_q  <= {assert_q[Fence-2:0], 1'b1};
      release_q <= '0;
      fence_q   <= 1'b1;
      reset_q   <= !assert_q[Fence-1];
      run_q     <= !assert_q[Fence-1];
    end else begin
      assert_q  <= '0;
      release_q <= {release_q[Fence-2:0], 1'b1};
      fence_q   <= !release_q[Fence-1];
      reset_q   <= 1'b1;
      run_q     <= 1'b1;
    end
  end

  assign rst_no  = reset_q;
  assign fence_o = fence_q;
  assign run_o   = run_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Fence >= 2 && Stages >= 2)
    else $fatal(1, "sbq_rst_sync: needs Fence >= 2 and Stages >= 2");
  end

  // The controller's own state is defined once its pin has been low for a
  // few cycles after power-up, so the checks start after 16 clock edges.
  localparam int unsigned ArmEdges = 16;

  // The edge count starts from its declared value, in simulation only.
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

  run_is_reset :
  assert property (@(posedge clk_i) disable iff (!checks_on) run_o == rst_no);
`endif

endmodule
