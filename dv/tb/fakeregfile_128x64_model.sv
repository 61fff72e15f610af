// =============================================================================
// fakeregfile_128x64_model.sv : behavioural ASAP7 1R1W macro for netlists
// =============================================================================

// The PDK ships no model with these ports. A read of the address written in
// the same cycle returns the old word, as the macro's liberty timing implies.
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  localparam int unsigned Depth = 128;

  logic [63:0] mem[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
