// =============================================================================
// sbq_ram_1r1w_formal.sv : RAM wrapper read data proof harness
// =============================================================================

module sbq_ram_1r1w_formal #(
    parameter  int unsigned Depth      = 32,
    parameter  int unsigned Width      = 12,
    parameter  bit          ReadAlways = 1'b0,
    // fold the wrapper must choose for Depth and Width
    parameter  int unsigned Fold       = 0,
    localparam int unsigned AddrW      = sbq_pkg::sbq_clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // free stimulus
    input logic             re_i,
    input logic [AddrW-1:0] raddr_i,
    input logic             we_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [Width-1:0] wdata_i
);

  localparam int unsigned Lanes = 1 << Fold;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic [Width-1:0] rdata;

  sbq_ram_1r1w #(
      .Depth     (Depth),
      .Width     (Width),
      .ReadAlways(ReadAlways)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_ni);
    if (!first_q) assume (rst_ni);
    if (re_i) assume (32'(raddr_i) < Depth);
    if (we_i) assume (32'(waddr_i) < Depth);
    if (ReadAlways) assume (re_i);
  end

  // ===========================================================================
  // Shadow array
  // ===========================================================================

  logic [Depth-1:0][Width-1:0] shadow_q;
  logic [Depth-1:0]            written_q;

  always_ff @(posedge clk_i) begin
    if (we_i) shadow_q[waddr_i] <= wdata_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (we_i) begin
      written_q[waddr_i] <= 1'b1;
    end
  end

  // expected word of the last read
  // It is the shadow's word before the read's cycle, so a write in that
  // cycle is not included.
  logic             expect_valid_q;
  logic [Width-1:0] expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= 1'b0;
    end else if (re_i) begin
      expect_valid_q <= written_q[raddr_i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) expect_q <= shadow_q[raddr_i];
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @* begin
    // shape under proof
    f_macro_shape : assert (u_ram.MacroShape && u_ram.Fold == Fold);

    // read data, held while no read is made
    if (rst_ni && expect_valid_q) begin
      f_read_data : assert (rdata == expect_q);
    end

    // storage_word_collision and buffer_not_lost of the wrapper
    f_storage_word_collision :
    assert (!(re_i && u_ram.store_we && u_ram.read_word == u_ram.store_word));
    f_buffer_not_lost :
    assert (!(u_ram.g_buffer.park && u_ram.g_buffer.buffer_valid_q) || u_ram.g_buffer.drain);
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================

  // Every written address holds its shadow word in the first place that a
  // read looks: the stage, then the buffer's lane, then the storage.
  for (genvar address = 0; address < Depth; address++) begin : g_address
    localparam int unsigned Word = address / Lanes;
    localparam int unsigned Lane = address % Lanes;

    logic             in_stage;
    logic             in_buffer;
    logic [Width-1:0] held;

    assign in_stage = u_ram.g_buffer.stage_valid_q && 32'(u_ram.g_buffer.stage_word_q) == Word &&
        32'(u_ram.g_buffer.stage_lane_q) == Lane;
    assign in_buffer = u_ram.g_buffer.buffer_valid_q &&
        32'(u_ram.g_buffer.buffer_word_q) == Word && u_ram.g_buffer.buffer_lanes_q[Lane];

    always_comb begin
      if (in_stage) begin
        held = u_ram.g_buffer.stage_data_q;
      end else if (in_buffer) begin
        held = u_ram.g_buffer.buffer_data_q[Lane*Width+:Width];
      end else begin
        held = u_ram.g_flops.mem_q[Word][Lane*Width+:Width];
      end
    end

    always @* begin
      if (rst_ni && written_q[address]) begin
        f_word_held : assert (held == shadow_q[address]);
      end
    end
  end

endmodule
