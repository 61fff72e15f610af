// =============================================================================
// sbq_sched_edf.sv : pipelined earliest-key pick over window entries
// =============================================================================

module sbq_sched_edf #(
    parameter int unsigned Entries = 16,
    parameter int unsigned KeyW    = 22,
    localparam int unsigned IndexW = $clog2(Entries),
    localparam int unsigned Levels = $clog2(Entries)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic [Entries-1:0]           valid_i,
    input  logic [Entries-1:0][KeyW-1:0] key_i,
    output logic                         done_o,
    output logic                         found_o,
    output logic [ IndexW-1:0]           index_o
);

  typedef struct packed {
    logic              valid;
    logic [KeyW-1:0]   key;
    logic [IndexW-1:0] index;
  } node_t;

  // ===========================================================================
  // Snapshot and tree levels
  // ===========================================================================

  // Level 0 holds the registered snapshot. Each further level halves the
  // node count. The left node has the lower index, so it wins a tie.
  node_t [Entries-1:0] level_q[Levels+1];
  logic  [Levels:0]    stage_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Levels-1:0], start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int e = 0; e < Entries; e++) begin
        level_q[0][e].valid <= valid_i[e];
        level_q[0][e].key   <= key_i[e];
        level_q[0][e].index <= IndexW'(e);
      end
    end
  end

  for (genvar l = 1; l <= Levels; l++) begin : gen_level
    localparam int unsigned Nodes = Entries >> l;

    always_ff @(posedge clk_i) begin
      for (int n = 0; n < Nodes; n++) begin
        if (level_q[l-1][2*n].valid &&
            (!level_q[l-1][2*n+1].valid ||
             level_q[l-1][2*n].key <= level_q[l-1][2*n+1].key)) begin
          level_q[l][n] <= level_q[l-1][2*n];
        end else begin
          level_q[l][n] <= level_q[l-1][2*n+1];
        end
      end
    end
  end

  assign done_o  = stage_valid_q[Levels];
  assign found_o = level_q[Levels][0].valid;
  assign index_o = level_q[Levels][0].index;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  initial begin
    assert (Entries == (1 << Levels))
    else $fatal(1, "Entries must be a power of two");
  end

endmodule
