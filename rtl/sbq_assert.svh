// =============================================================================
// sbq_assert.svh : simulation guard for concurrent assertions
// =============================================================================

`ifndef SBQ_ASSERT_SVH
`define SBQ_ASSERT_SVH

// Checks start once the reset has been seen low. Before that the state is the
// simulator's random initial state, and a clock edge may come at time zero or
// while a synchronous reset controller is still flushing.
`define SBQ_ASSERT_GUARD(CLK, RST_N)                                            \
  bit sbq_reset_seen = 1'b0;                                                   \
  always @(posedge CLK or negedge RST_N) begin                                 \
    if (!(RST_N)) sbq_reset_seen <= 1'b1;                                      \
  end                                                                          \
  logic sbq_checking;                                                          \
  assign sbq_checking = (RST_N) && sbq_reset_seen;

`endif
