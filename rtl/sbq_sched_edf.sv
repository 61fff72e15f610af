// =============================================================================
// sbq_sched_edf.sv : pipelined earliest-key pick over window entries
// =============================================================================

`include "sbq_assert.svh"

module sbq_sched_edf #(
    parameter int unsigned Entries = 16,
    parameter int unsigned KeyW    = 23,
    localparam int unsigned IndexW = $clog2(Entries),
    localparam int unsigned Levels = $clog2(Entries)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic                         cancel_i,
    input  logic [Entries-1:0]           valid_i,
    input  logic [Entries-1:0][KeyW-1:0] key_i,
    output logic                         done_o,
    output logic                         found_o,
    output logic [ IndexW-1:0]           index_o,
    output logic [   KeyW-1:0]           key_o
);

  typedef struct packed {
    logic              valid;
    logic [KeyW-1:0]   key;
    logic [IndexW-1:0] index;
  } node_t;

  // Sign of the sum of the left key and the inverted right key. The carry
  // ripples bit by bit, which fits the cycle and takes a fraction of the
  // cells of a lookahead adder.
  function automatic logic sum_sign(logic [KeyW-1:0] left_key, logic [KeyW-1:0] right_key);
    logic carry;
    carry = 1'b0;
    for (int i = 0; i < KeyW - 1; i++) begin
      carry = (left_key[i] && !right_key[i]) || (carry && (left_key[i] || !right_key[i]));
    end
    return left_key[KeyW-1] ^ !right_key[KeyW-1] ^ carry;
  endfunction

  // Keys are compared by the sign of their difference, so they may wrap as
  // long as any two valid keys lie within half the key range of each other.
  // The sum with the inverted right key is the difference less one, so its
  // sign also covers equal keys, and the left node, with the lower index,
  // wins a tie. The index field itself is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic left_wins(node_t left, node_t right);
    /* verilator lint_on UNUSEDSIGNAL */
    if (!left.valid || !right.valid) begin
      return left.valid;
    end else begin
      return sum_sign(left.key, right.key);
    end
  endfunction

  // ===========================================================================
  // Tree levels
  // ===========================================================================

  // The first level follows the live inputs, and the second loads once, in
  // the cycle after the start, which stands for a snapshot of the inputs.
  // Each further level halves the node count. The root settles a cycle
  // before the done flag and holds until the next start has passed the
  // second level. A cancel drops the pick in flight, and a start in the same
  // cycle takes its place.
  node_t [Entries-1:0] leaf;
  node_t [Entries-1:0] level_q       [1:Levels];
  logic  [   Levels:0] stage_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= cancel_i ? (Levels + 1)'(start_i) : {stage_valid_q[Levels-1:0], start_i};
    end
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      leaf[e].valid = valid_i[e];
      leaf[e].key   = key_i[e];
      leaf[e].index = IndexW'(e);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < Entries / 2; n++) begin
      if (left_wins(leaf[2*n], leaf[2*n+1])) begin
        level_q[1][n] <= leaf[2*n];
      end else begin
        level_q[1][n] <= leaf[2*n+1];
      end
    end
  end

  for (genvar l = 2; l <= Levels; l++) begin : gen_level
    localparam int unsigned Nodes = Entries >> l;

    logic load;

    if (l == 2) begin : g_snapshot
      assign load = stage_valid_q[0];
    end else begin : g_follow
      assign load = 1'b1;
    end

    always_ff @(posedge clk_i) begin
      if (load) begin
        for (int n = 0; n < Nodes; n++) begin
          if (left_wins(level_q[l-1][2*n], level_q[l-1][2*n+1])) begin
            level_q[l][n] <= level_q[l-1][2*n];
          end else begin
            level_q[l][n] <= level_q[l-1][2*n+1];
          end
        end
      end
    end
  end

  assign done_o  = stage_valid_q[Levels];
  assign found_o = level_q[Levels][0].valid;
  assign index_o = level_q[Levels][0].index;
  assign key_o   = level_q[Levels][0].key;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  initial begin
    assert (Entries == (1 << Levels) && Levels >= 2)
    else $fatal(1, "Entries must be a power of two, at least four");
  end

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  // one pick in the tree at a time
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   start_i && !cancel_i |-> stage_valid_q == '0);
`endif

endmodule
