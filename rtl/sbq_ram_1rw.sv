// =============================================================================
// sbq_ram_1rw.sv : single-port RAM wrapper with macro mapping
// =============================================================================

module sbq_ram_1rw #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = sbq_pkg::sbq_clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // ASAP7 fakeram7 shapes: words, bits, footprint with the 2 um placement
  // halo in 0.01 um^2
  // Every shape's Liberty view gives 218 ps from clock to read data and 50 ps
  // of setup and hold on each input, so read data leaves about 1.8 ns of the
  // cycle to the logic behind the wrapper.
  localparam int unsigned NumShapes = 9;
  localparam int unsigned ShapeDepth[NumShapes] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned ShapeWidth[NumShapes] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam int unsigned ShapeArea[NumShapes] = '{
      14455,
      17110,
      18630,
      189230,
      53043,
      56856,
      59478,
      327800,
      415070
  };

  // A stored bit in flops with its write enable and share of the read
  // multiplexer, in 0.01 um^2. The flop branch mapped to the slow-corner cells
  // as in the layout flow (DFFHQx4 flops) takes 0.69 to 0.72 um^2 a bit from
  // 96x6 to 288x16.
  localparam int unsigned FlopBitArea = 70;

  function automatic int unsigned tiles(int unsigned tile_depth, int unsigned tile_width);
    return ((Depth + tile_depth - 1) / tile_depth) * ((Width + tile_width - 1) / tile_width);
  endfunction

  // smallest total footprint, first shape on a tie
  function automatic int unsigned best_shape();
    int unsigned best = 0;
    int unsigned best_area = tiles(ShapeDepth[0], ShapeWidth[0]) * ShapeArea[0];
    for (int unsigned shape = 1; shape < NumShapes; shape++) begin
      int unsigned area;
      area = tiles(ShapeDepth[shape], ShapeWidth[shape]) * ShapeArea[shape];
      if (area < best_area) begin
        best      = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned Shape = best_shape();

  // The macros are charged their tiles plus a word of flops for the read
  // hold and multiplexer, and are used where that is the smaller area.
  localparam int unsigned FlopArea = Depth * Width * FlopBitArea;
  localparam int unsigned MacroArea = tiles(
      ShapeDepth[Shape], ShapeWidth[Shape]
  ) * ShapeArea[Shape] + Width * FlopBitArea;

  // macros in the layout flow only (SBQ_ASAP7_MACROS), behavioral array in
  // simulation and elaboration
`ifdef SBQ_ASAP7_MACROS
  localparam bit MacroFlow = 1'b1;
`else
  localparam bit MacroFlow = 1'b0;
`endif
  localparam bit UseMacro = MacroFlow && MacroArea < FlopArea;

  // ===========================================================================
  // Storage
  // ===========================================================================

  if (!UseMacro) begin : g_flops

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) rdata_o <= mem_q[addr_i];
    end

  end else begin : g_macro
`ifdef SBQ_ASAP7_MACROS
    localparam int unsigned TileDepth = ShapeDepth[Shape];
    localparam int unsigned TileWidth = ShapeWidth[Shape];
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = sbq_pkg::sbq_clog2(Rows);

    localparam int unsigned WideW = Cols * TileWidth;

    logic [ RowW-1:0] row;
    logic [WideW-1:0] wdata_wide;
    // the pad bits of the last column are left unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WideW-1:0] rdata_masked  [ Rows];
    /* verilator lint_on UNUSEDSIGNAL */
    logic [Width-1:0] hold_q;
    logic             hold_select_q;
    logic [   Rows:0] read_terms    [Width];

    if (Rows > 1) begin : g_row_select
      assign row = RowW'(addr_i >> TileAddrW);
    end else begin : g_one_row
      assign row = '0;
    end

    assign wdata_wide = WideW'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic tile_ce;

      assign tile_ce = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileAddrW-1:0] tile_addr;
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;
        logic                 tile_select_q;

        assign tile_addr  = TileAddrW'(addr_i);
        assign tile_wdata = wdata_wide[c*TileWidth+:TileWidth];
        // Read select of this tile. Each tile has its own flop beside its
        // macro, and keep stops synthesis from merging it with the equal flops
        // of the other tiles in the row.
        (* keep *)
        always_ff @(posedge clk_i) begin
          tile_select_q <= tile_ce && !we_i;
        end

        assign rdata_masked[r][c*TileWidth+:TileWidth] = tile_rdata & {TileWidth{tile_select_q}};

        case (Shape)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
        endcase
      end
    end

    // Read data and hold. A macro output is only defined after a read, so the
    // last read word is kept in flops to give the same hold as the array. The
    // held word is one more input of the AND-OR behind the tile selects, which
    // keeps the path from clock to read data short.
    always_ff @(posedge clk_i) begin
      hold_select_q <= !(req_i && !we_i);
      hold_q        <= rdata_o;
    end

    always_comb begin
      for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
        read_terms[bit_index][0] = hold_select_q && hold_q[bit_index];
        for (int unsigned row_index = 0; row_index < Rows; row_index++) begin
          read_terms[bit_index][1+row_index] = rdata_masked[row_index][bit_index];
        end
        rdata_o[bit_index] = |read_terms[bit_index];
      end
    end
`endif
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The wrapper sees no reset. The logic driving its ports holds the
  // simulator's random initial state until a reset pin held low from power-up
  // has passed its synchronous reset controller, so the checks start after
  // 16 clock edges.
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
  // address range, also past a non-power-of-two depth
  addr_in_range :
  assert property (@(posedge clk_i) disable iff (!checks_on) req_i |-> 32'(addr_i) < Depth)
  else $error("sbq_ram_1rw: address %0d outside depth %0d", addr_i, Depth);

  we_known :
  assert property (@(posedge clk_i) disable iff (!checks_on) req_i |-> !$isunknown(we_i));
`endif

endmodule
