// =============================================================================
// fakeram7_64x25.sv : simulation model of the ASAP7 macro, written by make_models.py
// =============================================================================

module fakeram7_64x25 (
    input  logic        clk,
    output logic [24:0] rd_out,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in
);

  sbq_fakeram_model #(
      .Words(64),
      .Bits (25)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
