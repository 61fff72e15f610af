// =============================================================================
// sbq_engine_load.sv : defect stream merged with artificial masks
// =============================================================================

`include "sbq_assert.svh"

module sbq_engine_load #(
    parameter sbq_pkg::sbq_cfg_t Cfg      = sbq_pkg::SbqCfgDefault,
    parameter type               vtx_t    = logic,
    parameter type               defect_t = logic,
    parameter int unsigned       PopW     = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // window start, masks as dispatched
    input logic                   start_i,
    input logic [    Cfg.VPL-1:0] start_art_lo_i,
    input logic [    Cfg.VPL-1:0] start_art_hi_i,
    input logic [Cfg.LAYER_W-1:0] layers_i,

    // phase
    input  logic            count_i,
    output logic            count_last_o,
    output logic [PopW-1:0] art_pop_o,
    input  logic            load_i,
    input  logic            drop_i,

    // defect stream
    input  logic    defect_valid_i,
    output logic    defect_ready_o,
    input  defect_t defect_i,

    // merged vertices
    output logic load_valid_o,
    output vtx_t load_vtx_o,
    output logic load_end_o,
    output logic stream_taken_o,
    output logic stream_last_o
);

  import sbq_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LayerW = Cfg.LAYER_W;
  localparam int unsigned RowW = Cfg.ROW_W;
  localparam int unsigned ColW = Cfg.COL_W;
  localparam int unsigned Half = Cfg.HALF;
  localparam int unsigned Vpl = Cfg.VPL;
  localparam int unsigned Rows = Cfg.D_MAX + 1;
  localparam int unsigned RowIdxW = sbq_clog2(Rows + 1);
  localparam int unsigned BufDepth = 2;

  typedef struct packed {
    logic [RowW-1:0] i;
    logic [ColW-1:0] jh;
  } plaq_t;

  // ===========================================================================
  // Defect stream buffer
  // ===========================================================================

  defect_t [BufDepth-1:0] buf_q;
  logic    [         1:0] buf_count_q;
  logic                   buf_head_q;
  logic                   buf_tail_q;
  logic                   buf_push;
  logic                   buf_pop;
  defect_t                head;
  logic                   take_head;

  // After an abort the rest of a shared stream is taken and dropped, also
  // once the engine is idle again, so that the other copies never wait on it.
  assign defect_ready_o = load_i ? buf_count_q < 2'(BufDepth) : drop_i;
  assign buf_push = defect_valid_i && defect_ready_o && load_i;
  assign buf_pop = take_head || !load_i && buf_count_q != '0;
  assign head = buf_q[buf_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_count_q <= '0;
      buf_head_q  <= 1'b0;
      buf_tail_q  <= 1'b0;
    end else if (start_i) begin
      buf_count_q <= '0;
      buf_head_q  <= 1'b0;
      buf_tail_q  <= 1'b0;
    end else begin
      if (buf_push) buf_tail_q <= !buf_tail_q;
      if (buf_pop) buf_head_q <= !buf_head_q;
      buf_count_q <= buf_count_q + 2'(buf_push) - 2'(buf_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_push) buf_q[buf_tail_q] <= defect_i;
  end

  // the last entry of a dropped stream
  assign stream_last_o = !load_i &&
      (defect_valid_i && defect_ready_o && defect_i.last || buf_pop && head.last);

  // ===========================================================================
  // Artificial defect masks
  // ===========================================================================

  logic [    Vpl-1:0] art_lo_q;
  logic [    Vpl-1:0] art_hi_q;
  logic [   PopW-1:0] art_pop_q;
  logic [RowIdxW-1:0] pop_row_q;
  logic               pop_done;

  assign pop_done = pop_row_q == RowIdxW'(Rows);

  // lowest set bit of a mask as a vertex position
  function automatic plaq_t first_plaq(logic [Vpl-1:0] mask);
    logic [Rows-1:0] row_any;
    logic [RowW-1:0] row;
    logic [Half-1:0] bits;
    logic [ColW-1:0] col;
    row = '0;
    col = '0;
    for (int unsigned r = 0; r < Rows; r++) row_any[r] = mask[r*Half+:Half] != '0;
    for (int r = Rows - 1; r >= 0; r--) if (row_any[r]) row = RowW'(r);
    bits = mask[row*Half+:Half];
    for (int c = Half - 1; c >= 0; c--) if (bits[c]) col = ColW'(c);
    return '{i: row, jh: col};
  endfunction

  function automatic logic [PopW-1:0] row_ones(logic [Half-1:0] bits);
    logic [PopW-1:0] total;
    total = '0;
    for (int unsigned c = 0; c < Half; c++) total += PopW'(bits[c]);
    return total;
  endfunction

  // ===========================================================================
  // Merge, ascending
  // ===========================================================================

  logic art_valid;
  vtx_t art_vtx;
  logic art_from_lo;
  logic head_valid;
  logic take_art;
  logic load_end;
  logic load_valid;
  vtx_t load_vtx;
  vtx_t head_vtx;

  always_comb begin
    art_valid   = (art_lo_q != '0) || (art_hi_q != '0);
    art_from_lo = art_lo_q != '0;
    art_vtx     = '0;
    if (art_from_lo) begin
      art_vtx.plaq = first_plaq(art_lo_q);
    end else begin
      art_vtx.plaq  = first_plaq(art_hi_q);
      art_vtx.layer = layers_i - LayerW'(1);
    end

    head_valid = load_i && pop_done && buf_count_q != '0;
    head_vtx   = '{layer: head.layer, plaq: head.plaq};

    take_art   = 1'b0;
    take_head  = 1'b0;
    load_end   = 1'b0;
    load_valid = 1'b0;
    load_vtx   = head_vtx;
    if (head_valid) begin
      if (head.last) begin
        if (art_valid) begin
          take_art   = 1'b1;
          load_valid = 1'b1;
          load_vtx   = art_vtx;
        end else begin
          take_head = 1'b1;
          load_end  = 1'b1;
        end
      end else if (art_valid && art_vtx < head_vtx) begin
        take_art   = 1'b1;
        load_valid = 1'b1;
        load_vtx   = art_vtx;
      end else if (art_valid && art_vtx == head_vtx) begin
        take_art  = 1'b1;
        take_head = 1'b1;
      end else begin
        take_head  = 1'b1;
        load_valid = 1'b1;
      end
    end
  end

  // Merged vertices are registered, which keeps the mask search apart from
  // the table writes behind it. The closing beat never carries a vertex, so
  // the last vertex still leaves together with the end. An abort drops a
  // vertex held here.
  logic load_valid_q;
  vtx_t load_vtx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
      load_vtx_q   <= '0;
    end else begin
      load_valid_q <= load_valid;
      if (load_valid) load_vtx_q <= load_vtx;
    end
  end

  assign load_valid_o   = load_valid_q && load_i;
  assign load_vtx_o     = load_vtx_q;
  assign load_end_o     = load_end;
  assign stream_taken_o = take_head && !head.last;

  // ===========================================================================
  // Mask registers
  // ===========================================================================

  // one decrement serves both masks
  logic [Vpl-1:0] art_taken;
  logic [Vpl-1:0] art_rest;

  assign art_taken = art_from_lo ? art_lo_q : art_hi_q;
  assign art_rest  = art_taken & (art_taken - Vpl'(1));

  function automatic logic [Vpl-1:0] next_row(logic [Vpl-1:0] mask);
    return {mask[Half-1:0], mask[Vpl-1:Half]};
  endfunction

  logic single_layer;

  assign single_layer = layers_i == LayerW'(1);

  // The masks are counted a row per cycle while the stream fills, rotating
  // by one row each time, so they are back in place after the last row. A
  // one-layer window then folds the upper mask into the lower one. A taken
  // position is the lowest set bit, so it is cleared with mask - 1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      art_lo_q  <= '0;
      art_hi_q  <= '0;
      art_pop_q <= '0;
      pop_row_q <= '0;
    end else if (start_i) begin
      art_lo_q  <= start_art_lo_i;
      art_hi_q  <= start_art_hi_i;
      art_pop_q <= '0;
      pop_row_q <= '0;
    end else begin
      if (count_i) begin
        art_pop_q <= art_pop_q + row_ones(art_lo_q[Half-1:0]) + row_ones(art_hi_q[Half-1:0]);
        pop_row_q <= pop_row_q + RowIdxW'(1);
        if (count_last_o && single_layer) begin
          art_lo_q <= next_row(art_lo_q) ^ next_row(art_hi_q);
          art_hi_q <= '0;
        end else begin
          art_lo_q <= next_row(art_lo_q);
          art_hi_q <= next_row(art_hi_q);
        end
      end
      if (take_art) begin
        if (art_from_lo) art_lo_q <= art_rest;
        else art_hi_q <= art_rest;
      end
    end
  end

  assign count_last_o = pop_row_q == RowIdxW'(Rows - 1);
  assign art_pop_o    = art_pop_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the row rotation comes back to the start after a full count
  initial assert (Vpl == Rows * Half);

  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
  default disable iff (!sbq_checking);

  // stream buffer and merge
  buffer_in_range :
  assert property (@(posedge clk_i) 32'(buf_count_q) <= BufDepth);

  pop_when_held :
  assert property (@(posedge clk_i) buf_pop |-> buf_count_q != '0);

  // the merge takes a mask position only after its row count
  merge_after_count :
  assert property (@(posedge clk_i) take_art |-> pop_done && !count_i);

  end_without_vertex :
  assert property (@(posedge clk_i) load_end |-> !load_valid);
`endif

endmodule
