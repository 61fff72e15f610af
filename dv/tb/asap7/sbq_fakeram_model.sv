// =============================================================================
// sbq_fakeram_model.sv : single-port ASAP7 fakeram behaviour
// =============================================================================

module sbq_fakeram_model #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Bits  = 21,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [ Bits-1:0] wd_in,
    output logic [ Bits-1:0] rd_out
);

  logic [Bits-1:0] mem_q[Words];

  // Random data stands for an unknown word under Verilator, which has no X.
  function automatic logic [Bits-1:0] unknown_word();
    logic [Bits-1:0] word;
`ifdef VERILATOR
    for (int unsigned bit_index = 0; bit_index < Bits; bit_index++) begin
      word[bit_index] = 1'($urandom);
    end
`else
    word = 'x;
`endif
    return word;
  endfunction

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem_q[addr_in] <= wd_in;
  end

  // The views define the output only after a read. Every other edge drives an
  // unknown word, so that a wrapper relying on more fails in simulation.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem_q[addr_in];
    else rd_out <= unknown_word();
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // clocked checks in place of concurrent assertions, which Icarus lacks
  always @(posedge clk) begin
    if (ce_in && 32'(addr_in) >= Words) $error("%m: address %0d outside %0d words", addr_in, Words);
  end

endmodule
