// =============================================================================
// sbq_nbr.sv : neighbour geometry of one vertex and direction
// =============================================================================

module sbq_nbr #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    parameter type vtx_t = logic [Cfg.LAYER_W+Cfg.ROW_W+Cfg.COL_W-1:0]
) (
    input  logic                [sbq_pkg::DistW-1:0] d_i,
    input  sbq_pkg::basis_e                          basis_i,
    input  logic                [   Cfg.LAYER_W-1:0] layers_i,
    input  logic                                     lower_open_i,
    input  logic                                     upper_open_i,
    input  vtx_t                                     vtx_i,
    input  sbq_pkg::dir_e                            dir_i,
    output logic                                     exists_o,
    output vtx_t                                     far_o,
    output logic                                     far_boundary_o,
    output vtx_t                                     owner_o,
    output sbq_pkg::edge_slot_e                      slot_o,
    output logic                                     time_o,
    output logic                [sbq_pkg::DistW-1:0] data_r_o,
    output logic                [sbq_pkg::DistW-1:0] data_c_o
);

  import sbq_pkg::*;

  localparam int unsigned LayerW = Cfg.LAYER_W;
  localparam int unsigned RowW = Cfg.ROW_W;
  localparam int unsigned ColW = Cfg.COL_W;
  // Rows, columns and d are at most D_MAX. One spare bit keeps i + 1 and
  // j + 1 exact, and i - 1 or j - 1 below zero is all ones, which matches no
  // position.
  localparam int unsigned PosW = ((RowW > ColW + 1) ? RowW : ColW + 1) + 1;

  typedef struct packed {
    logic [LayerW-1:0] layer;
    logic [RowW-1:0]   i;
    logic [ColW-1:0]   jh;
  } vertex_t;

  // ===========================================================================
  // Position of the vertex
  // ===========================================================================

  vertex_t            vertex;
  logic    [PosW-1:0] row;
  logic    [PosW-1:0] col;
  logic    [PosW-1:0] distance;
  logic    [LayerW:0] layer;
  logic    [LayerW:0] layer_count;

  assign vertex      = vertex_t'(vtx_i);
  assign row         = PosW'(vertex.i);
  assign col         = PosW'({vertex.jh, (basis_i == BasisX) ? vertex.i[0] : ~vertex.i[0]});
  assign distance    = PosW'(d_i);
  assign layer       = (LayerW + 1)'(vertex.layer);
  assign layer_count = (LayerW + 1)'(layers_i);

  // ===========================================================================
  // Edge of the direction
  // ===========================================================================

  logic    [PosW-1:0] far_row;
  logic    [PosW-1:0] far_col;
  logic    [LayerW:0] far_layer;
  logic    [PosW-1:0] owner_row;
  logic    [PosW-1:0] owner_col;
  logic    [LayerW:0] owner_layer;
  logic               space_boundary;
  vertex_t            far_vertex;
  vertex_t            owner_vertex;

  always_comb begin
    exists_o    = 1'b0;
    far_row     = row;
    far_col     = col;
    far_layer   = layer;
    owner_row   = row;
    owner_col   = col;
    owner_layer = layer;
    slot_o      = SlotTd;
    time_o      = 1'b0;
    data_r_o    = '0;
    data_c_o    = '0;

    unique case (dir_i)
      DirUl: begin
        exists_o  = (row != '0) && (col != '0);
        far_row   = row - PosW'(1);
        far_col   = col - PosW'(1);
        owner_row = far_row;
        owner_col = far_col;
        slot_o    = SlotDr;
        data_r_o  = DistW'(far_row);
        data_c_o  = DistW'(far_col);
      end
      DirUr: begin
        exists_o  = (row != '0) && (col < distance);
        far_row   = row - PosW'(1);
        far_col   = col + PosW'(1);
        owner_row = far_row;
        owner_col = far_col;
        slot_o    = SlotDl;
        data_r_o  = DistW'(far_row);
        data_c_o  = DistW'(col);
      end
      DirTd: begin
        exists_o  = (layer != '0) || lower_open_i;
        far_layer = layer - (LayerW + 1)'(1);
        time_o    = 1'b1;
      end
      DirTu: begin
        exists_o    = (layer + (LayerW + 1)'(1) < layer_count) || upper_open_i;
        far_layer   = layer + (LayerW + 1)'(1);
        owner_layer = far_layer;
        time_o      = 1'b1;
      end
      DirDl: begin
        exists_o = (row < distance) && (col != '0);
        far_row  = row + PosW'(1);
        far_col  = col - PosW'(1);
        slot_o   = SlotDl;
        data_r_o = DistW'(row);
        data_c_o = DistW'(far_col);
      end
      DirDr: begin
        exists_o = (row < distance) && (col < distance);
        far_row  = row + PosW'(1);
        far_col  = col + PosW'(1);
        slot_o   = SlotDr;
        data_r_o = DistW'(row);
        data_c_o = DistW'(col);
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Boundary test of the far end
  // ===========================================================================

  // X boundary positions sit in columns 0 and d, Z ones in rows 0 and d
  assign space_boundary = (basis_i == BasisX) ? ((far_col == '0) || (far_col == distance)) :
                                                ((far_row == '0) || (far_row == distance));

  always_comb begin
    unique case (dir_i)
      DirTd:   far_boundary_o = (layer == '0);
      DirTu:   far_boundary_o = (far_layer == layer_count);
      default: far_boundary_o = space_boundary;
    endcase
  end

  assign far_vertex.layer   = LayerW'(far_layer);
  assign far_vertex.i       = RowW'(far_row);
  assign far_vertex.jh      = ColW'(far_col >> 1);
  assign owner_vertex.layer = LayerW'(owner_layer);
  assign owner_vertex.i     = RowW'(owner_row);
  assign owner_vertex.jh    = ColW'(owner_col >> 1);

  logic unused_owner_high;
  assign unused_owner_high = ^{owner_row[PosW-1:RowW], owner_layer[LayerW]};

  // d is at most D_MAX, so its upper bits are zero
  if (PosW < DistW) begin : g_short_distance
    logic unused_distance_high;
    assign unused_distance_high = ^d_i[DistW-1:PosW];
  end

  assign far_o   = vtx_t'(far_vertex);
  assign owner_o = vtx_t'(owner_vertex);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a space edge of a position on the grid ends on the grid
  always_comb begin
    if (exists_o && !time_o && row <= distance && col <= distance) begin
      assert (far_row <= distance && far_col <= distance);
    end
  end
`endif

endmodule
