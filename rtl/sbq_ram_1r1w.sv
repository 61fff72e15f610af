// =============================================================================
// sbq_ram_1r1w.sv : one-read one-write RAM wrapper with macro mapping
// =============================================================================

module sbq_ram_1r1w #(
    parameter  int unsigned Depth      = 256,
    parameter  int unsigned Width      = 32,
    // every cycle reads, so no word is held between reads
    parameter  bit          ReadAlways = 1'b0,
    localparam int unsigned AddrW      = sbq_pkg::sbq_clog2(Depth)
) (
    input  logic             clk_i,
    // clears the write stage's and buffer's flags only
    input  logic             rst_ni,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // ASAP7 fakeregfile shapes: words, bits, footprint with the 2 um placement
  // halo in 0.01 um^2
  // Every shape's Liberty view gives 218 ps from clock to read data and 50 ps
  // of setup and hold on each input, so read data leaves about 1.8 ns of the
  // cycle to the logic behind the wrapper.
  localparam int unsigned NumShapes = 3;
  localparam int unsigned ShapeDepth[NumShapes] = '{32, 64, 128};
  localparam int unsigned ShapeWidth[NumShapes] = '{46, 64, 64};
  localparam int unsigned ShapeArea[NumShapes] = '{20966, 39552, 46474};

  // A stored bit in flops with its write enable and share of the read
  // multiplexer, in 0.01 um^2. The flop branch mapped to the slow-corner cells
  // as in the layout flow (DFFHQx4 flops) takes 0.69 to 0.72 um^2 a bit from
  // 96x6 to 288x16.
  localparam int unsigned FlopBitArea = 70;

  // Narrow words are folded into wide macro words, 2^fold words each. The bit
  // write mask of the macro writes one lane and leaves the others alone.
  localparam int unsigned MaxFold = 6;

  function automatic int unsigned tiles(int unsigned tile_depth, int unsigned tile_width,
                                        int unsigned fold);
    int unsigned words;
    int unsigned bits;
    words = (Depth + (1 << fold) - 1) >> fold;
    bits  = Width << fold;
    return ((words + tile_depth - 1) / tile_depth) * ((bits + tile_width - 1) / tile_width);
  endfunction

  // smallest total footprint, first shape and least fold on a tie
  function automatic int unsigned best_choice();
    int unsigned best = 0;
    int unsigned best_area = tiles(ShapeDepth[0], ShapeWidth[0], 0) * ShapeArea[0];
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      for (int unsigned fold = 0; fold <= MaxFold; fold++) begin
        int unsigned area;
        area = tiles(ShapeDepth[shape], ShapeWidth[shape], fold) * ShapeArea[shape];
        if (area < best_area) begin
          best      = shape * (MaxFold + 1) + fold;
          best_area = area;
        end
      end
    end
    return best;
  endfunction

  localparam int unsigned Choice = best_choice();
  localparam int unsigned Shape = Choice / (MaxFold + 1);
  localparam int unsigned Fold = Choice % (MaxFold + 1);

  // Macro-shaped instances keep a write stage of one word and a write buffer
  // of one macro word with its lane flags and word address, and a read
  // overlay word (see Collision rule).
  localparam int unsigned ShapeLanes = 1 << Fold;
  localparam int unsigned ShapeWords = (Depth + ShapeLanes - 1) / ShapeLanes;
  localparam int unsigned StageBits = Width + AddrW + 1;
  localparam int unsigned BufferBits = (Width + 1) * ShapeLanes + sbq_pkg::sbq_clog2(
      ShapeWords
  ) + Width + 2;

  // The macros are charged their tiles, a word of flops for the read hold and
  // multiplexer and the write buffer, and are used where that is the smaller
  // area.
  localparam int unsigned FlopArea = Depth * Width * FlopBitArea;
  localparam int unsigned MacroArea = tiles(
      ShapeDepth[Shape], ShapeWidth[Shape], Fold
  ) * ShapeArea[Shape] + (Width + StageBits + BufferBits) * FlopBitArea;
  localparam bit MacroShape = MacroArea < FlopArea;

  // macros in the layout flow only (SBQ_ASAP7_MACROS), behavioral array in
  // simulation and elaboration
`ifdef SBQ_ASAP7_MACROS
  localparam bit MacroFlow = 1'b1;
`else
  localparam bit MacroFlow = 1'b0;
`endif
  localparam bit UseMacro = MacroFlow && MacroShape;

  // storage geometry, folded for macro shapes in both branches
  localparam int unsigned LaneBits = MacroShape ? Fold : 0;
  localparam int unsigned Lanes = 1 << LaneBits;
  localparam int unsigned LaneW = sbq_pkg::sbq_clog2(Lanes);
  localparam int unsigned Words = (Depth + Lanes - 1) / Lanes;
  localparam int unsigned WordW = sbq_pkg::sbq_clog2(Words);
  localparam int unsigned RowBits = Lanes * Width;

  // ===========================================================================
  // Collision rule
  // ===========================================================================

  // Storage of a macro shape never reads and writes one macro word in a
  // cycle, and its write port is driven from flops only. Every write is
  // first held for a cycle in the write stage. From there it goes to the
  // storage, or, when its macro word is read in that cycle, to the write
  // buffer, which takes later writes to the same word lane by lane. The
  // buffer is written to the storage in a cycle whose read is of another
  // word and in which the stage has nothing for the storage. A read takes
  // the lanes held in the stage and the buffer from the overlay register, so
  // every read returns its word as last written before its cycle, a write in
  // the same cycle not included.

  // Flop shapes leave the write lane and the buffer hit unused, and the
  // macro branch leaves word address bits past its last row unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  WordW-1:0] read_word;
  logic [  WordW-1:0] store_word;
  logic [  LaneW-1:0] write_lane;
  logic               buffer_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  LaneW-1:0] read_lane;
  logic [  WordW-1:0] write_word;
  logic               store_we;
  logic [  Lanes-1:0] store_lanes;
  logic [RowBits-1:0] store_wdata;
  logic               overlay_select;
  logic [  Width-1:0] overlay_word;

  assign read_word  = WordW'(raddr_i >> LaneBits);
  assign write_word = WordW'(waddr_i >> LaneBits);

  if (LaneBits > 0) begin : g_lane_select
    assign read_lane  = LaneW'(raddr_i);
    assign write_lane = LaneW'(waddr_i);
  end else begin : g_one_lane
    assign read_lane  = '0;
    assign write_lane = '0;
  end

  if (MacroShape) begin : g_buffer
    logic               stage_valid_q;
    logic [  WordW-1:0] stage_word_q;
    logic [  LaneW-1:0] stage_lane_q;
    logic [  Width-1:0] stage_data_q;
    logic               buffer_valid_q;
    logic [  WordW-1:0] buffer_word_q;
    logic [  Lanes-1:0] buffer_lanes_q;
    logic [RowBits-1:0] buffer_data_q;
    logic               overlay_select_q;
    logic [  Width-1:0] overlay_q;
    logic               read_meets_stage;
    logic               read_meets_buffer;
    logic               stage_meets_buffer;
    logic               stage_hit;
    logic               merge;
    logic               park;
    logic               direct;
    logic               drain;
    logic               buffer_valid_d;

    // write stage
    // The stage loads every cycle, without an enable, so that the client's
    // write path ends at flops.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q <= 1'b0;
      end else begin
        stage_valid_q <= we_i;
      end
    end

    always_ff @(posedge clk_i) begin
      stage_word_q <= write_word;
      stage_lane_q <= write_lane;
      stage_data_q <= wdata_i;
    end

    // cases of this cycle
    assign read_meets_stage = re_i && stage_valid_q && read_word == stage_word_q;
    assign read_meets_buffer = re_i && buffer_valid_q && read_word == buffer_word_q;
    assign stage_meets_buffer = stage_valid_q && buffer_valid_q && stage_word_q == buffer_word_q;

    assign merge = stage_meets_buffer;
    assign park = stage_valid_q && !stage_meets_buffer && read_meets_stage;
    assign direct = stage_valid_q && !stage_meets_buffer && !read_meets_stage;
    assign drain = buffer_valid_q && !read_meets_buffer && !direct && !merge;

    // A parked write finds the buffer empty or drained in the same cycle,
    // because the read that parks it is of another word than the buffer's.
    // No term holds the flag alone, so the flag is known after a cycle that
    // neither writes nor reads the buffered word, even from X.
    assign buffer_valid_d = park || merge || (buffer_valid_q && (read_meets_buffer || direct));

    // storage write port, from flops and the read address only
    always_comb begin
      store_we    = direct || drain;
      store_word  = drain ? buffer_word_q : stage_word_q;
      store_lanes = drain ? buffer_lanes_q : Lanes'(1) << stage_lane_q;
      store_wdata = drain ? buffer_data_q : {Lanes{stage_data_q}};
    end

    // A write in the stage or buffer when the reset falls is dropped. Every
    // client treats its RAM as unwritten after its own reset.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_valid_q <= 1'b0;
      end else begin
        buffer_valid_q <= buffer_valid_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (park) begin
        buffer_word_q  <= stage_word_q;
        buffer_lanes_q <= Lanes'(1) << stage_lane_q;
        buffer_data_q  <= {Lanes{stage_data_q}};
      end else if (merge) begin
        buffer_lanes_q[stage_lane_q]             <= 1'b1;
        buffer_data_q[stage_lane_q*Width+:Width] <= stage_data_q;
      end
    end

    // read overlay, the stage's lane ahead of the buffer's
    assign stage_hit  = read_meets_stage && stage_lane_q == read_lane;
    assign buffer_hit = stage_hit || (read_meets_buffer && buffer_lanes_q[read_lane]);

    always_ff @(posedge clk_i) begin
      if (re_i) overlay_select_q <= buffer_hit;
      if (re_i && buffer_hit) begin
        overlay_q <= stage_hit ? stage_data_q : buffer_data_q[read_lane*Width+:Width];
      end
    end

    assign overlay_select = overlay_select_q;
    assign overlay_word   = overlay_q;

  end else begin : g_no_buffer
    // flop shapes keep no buffer, so their reset is unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic reset_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign reset_unused   = rst_ni;
    assign store_we       = we_i;
    assign store_word     = write_word;
    assign store_lanes    = '1;
    assign store_wdata    = wdata_i;
    assign buffer_hit     = 1'b0;
    assign overlay_select = 1'b0;
    assign overlay_word   = '0;
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  if (!UseMacro) begin : g_flops

    logic [RowBits-1:0] mem_q[Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (store_we && store_lanes[lane]) begin
          mem_q[store_word][lane*Width+:Width] <= store_wdata[lane*Width+:Width];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rdata_q <= mem_q[read_word][read_lane*Width+:Width];
    end

    assign rdata_o = overlay_select ? overlay_word : rdata_q;

  end else begin : g_macro
`ifdef SBQ_ASAP7_MACROS
    localparam int unsigned TileDepth = ShapeDepth[Shape];
    localparam int unsigned TileWidth = ShapeWidth[Shape];
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (Words + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (RowBits + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = sbq_pkg::sbq_clog2(Rows);
    localparam int unsigned WideW = Cols * TileWidth;
    localparam int unsigned Tiles = Rows * Cols;
    // one AND-OR input per tile, one for the held word and one for the overlay
    localparam int unsigned Terms = Tiles + 2;

    logic [ RowW-1:0] write_row;
    logic [ RowW-1:0] read_row;
    logic [WideW-1:0] wdata_wide;
    logic [WideW-1:0] wmask_wide;
    logic [Width-1:0] hold_word;
    logic             hold_select;
    logic             overlay_term;
    logic [Width-1:0] tile_words   [Tiles];
    logic [Terms-1:0] read_terms   [Width];

    if (Rows > 1) begin : g_row_select
      assign write_row = RowW'(store_word >> TileAddrW);
      assign read_row  = RowW'(read_word >> TileAddrW);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // write lanes to the bit mask
    always_comb begin
      wdata_wide = WideW'(store_wdata);
      wmask_wide = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        wmask_wide[lane*Width+:Width] = {Width{store_lanes[lane]}};
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic tile_we;
      logic tile_re;

      assign tile_we = store_we && (write_row == RowW'(r));
      assign tile_re = re_i && (read_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        // lanes with bits in this tile
        localparam int unsigned FirstLane = c * TileWidth / Width;
        localparam int unsigned LastBit = (c + 1) * TileWidth - 1;
        localparam int unsigned LastLane = LastBit / Width < Lanes ? LastBit / Width : Lanes - 1;
        localparam int unsigned TileLanes = LastLane - FirstLane + 1;

        logic [TileAddrW-1:0] tile_waddr;
        logic [TileAddrW-1:0] tile_raddr;
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_wmask;
        // pad bits past the last lane are not read
        /* verilator lint_off UNUSEDSIGNAL */
        logic [TileWidth-1:0] tile_rdata;
        /* verilator lint_on UNUSEDSIGNAL */
        logic [TileLanes-1:0] lane_select_q;
        logic [    Width-1:0] tile_word;

        assign tile_waddr = TileAddrW'(store_word);
        assign tile_raddr = TileAddrW'(read_word);
        assign tile_wdata = wdata_wide[c*TileWidth+:TileWidth];
        assign tile_wmask = wmask_wide[c*TileWidth+:TileWidth];

        // Read selects of the lanes in this tile. Each tile has its own flops
        // beside its macro, and keep stops synthesis from merging them with
        // the equal flops of the next tile. A lane in the write buffer is
        // read from the overlay instead.
        (* keep *)
        always_ff @(posedge clk_i) begin
          for (int unsigned lane = 0; lane < TileLanes; lane++) begin
            lane_select_q[lane] <= tile_re && !buffer_hit && 32'(read_lane) == FirstLane + lane;
          end
        end

        // The lanes of the tile are merged beside its macro, so each tile
        // sends Width wires to the final OR instead of all its read pins. All
        // read pins of a folded table crossing its macro group to one place
        // overflowed global routing.
        always_comb begin
          tile_word = '0;
          for (int unsigned lane = FirstLane; lane <= LastLane; lane++) begin
            for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
              int unsigned position;
              position = lane * Width + bit_index;
              if (position / TileWidth == c) begin
                tile_word[bit_index] = tile_word[bit_index] ||
                    (tile_rdata[position-c*TileWidth] && lane_select_q[lane-FirstLane]);
              end
            end
          end
        end

        assign tile_words[r*Cols+c] = tile_word;

        case (Shape)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (tile_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask),
                .rclk     (clk_i),
                .ren_in   (tile_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (tile_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask),
                .rclk     (clk_i),
                .ren_in   (tile_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (tile_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask),
                .rclk     (clk_i),
                .ren_in   (tile_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
        endcase
      end
    end

    // Read data and hold. A macro output is only defined after a read, so
    // the last read word is kept in flops to give the same hold as the array.
    // The held word and the overlay are two more inputs of the AND-OR behind
    // the lane selects, which keeps the path from clock to read data short.
    if (ReadAlways) begin : g_no_hold
      assign hold_select = 1'b0;
      assign hold_word   = '0;
    end else begin : g_hold
      logic [Width-1:0] hold_q;
      logic             hold_select_q;

      always_ff @(posedge clk_i) begin
        hold_select_q <= !re_i;
        hold_q        <= rdata_o;
      end

      assign hold_select = hold_select_q;
      assign hold_word   = hold_q;
    end

    assign overlay_term = overlay_select && !hold_select;

    always_comb begin
      for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
        read_terms[bit_index][0] = hold_select && hold_word[bit_index];
        read_terms[bit_index][1] = overlay_term && overlay_word[bit_index];
        for (int unsigned tile = 0; tile < Tiles; tile++) begin
          read_terms[bit_index][2+tile] = tile_words[tile][bit_index];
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
  // The storage sees no reset. The logic driving the ports holds the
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
  raddr_in_range :
  assert property (@(posedge clk_i) disable iff (!checks_on) re_i |-> 32'(raddr_i) < Depth)
  else $error("sbq_ram_1r1w: read address %0d outside depth %0d", raddr_i, Depth);

  if (ReadAlways) begin : g_read_always_assert
    read_always :
    assert property (@(posedge clk_i) disable iff (!checks_on) re_i)
    else $error("sbq_ram_1r1w: read enable low with ReadAlways set");
  end

  waddr_in_range :
  assert property (@(posedge clk_i) disable iff (!checks_on) we_i |-> 32'(waddr_i) < Depth)
  else $error("sbq_ram_1r1w: write address %0d outside depth %0d", waddr_i, Depth);

  if (MacroShape) begin : g_collision_assert
    storage_word_collision :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        !(re_i && store_we && read_word == store_word))
    else $error("sbq_ram_1r1w: storage reads and writes macro word %0d in one cycle", read_word);

    buffer_not_lost :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        g_buffer.park && g_buffer.buffer_valid_q |-> g_buffer.drain)
    else $error("sbq_ram_1r1w: write parked over an undrained buffer");
  end
`endif

endmodule
