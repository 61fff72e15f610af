// =============================================================================
// sbq_fakeregfile_model.sv : one-read one-write ASAP7 fakeregfile behaviour
// =============================================================================

module sbq_fakeregfile_model #(
    parameter  int unsigned Words = 32,
    parameter  int unsigned Bits  = 46,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             rclk,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [ Bits-1:0] wdata_in,
    input  logic [ Bits-1:0] wmask_in,
    output logic [ Bits-1:0] rdata_out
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

  // bit write mask
  always_ff @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
  end

  // The views define the output only after a read of a word that is not
  // written at the same edge. Every other edge drives an unknown word, so
  // that a wrapper relying on more fails in simulation.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && raddr_in == waddr_in)) rdata_out <= mem_q[raddr_in];
    else rdata_out <= unknown_word();
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // clocked checks in place of concurrent assertions, which Icarus lacks
  always @(posedge rclk) begin
    if (ren_in && 32'(raddr_in) >= Words) begin
      $error("%m: read address %0d outside %0d words", raddr_in, Words);
    end
  end

  always @(posedge wclk) begin
    if (wen_in && 32'(waddr_in) >= Words) begin
      $error("%m: write address %0d outside %0d words", waddr_in, Words);
    end
  end

endmodule
