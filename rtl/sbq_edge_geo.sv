// =============================================================================
// sbq_edge_geo.sv : edge of one vertex and four-bit direction code
// =============================================================================

module sbq_edge_geo #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    parameter type vtx_t = logic [Cfg.LAYER_W+Cfg.ROW_W+Cfg.COL_W-1:0]
) (
    input  logic                                                     circuit_i,
    input  logic            [sbq_pkg::DistW-1:0]                     d_i,
    input  sbq_pkg::basis_e                                          basis_i,
    input  logic            [   Cfg.LAYER_W-1:0]                     layers_i,
    input  logic                                                     lower_open_i,
    input  logic                                                     upper_open_i,
    input  vtx_t                                                     vtx_i,
    input  logic            [               3:0]                     code_i,
    output logic                                                     exists_o,
    output vtx_t                                                     far_o,
    output logic                                                     far_boundary_o,
    output vtx_t                                                     owner_o,
    output logic            [               2:0]                     slot_o,
    output logic                                                     inter_o,
    output logic            [               1:0]                     data_valid_o,
    output logic            [               1:0][sbq_pkg::DistW-1:0] data_r_o,
    output logic            [               1:0][sbq_pkg::DistW-1:0] data_c_o
);

  import sbq_pkg::*;

  localparam int unsigned LayerW = Cfg.LAYER_W;
  localparam int unsigned RowW = Cfg.ROW_W;
  localparam int unsigned ColW = Cfg.COL_W;
  // Two spare bits keep i + 2 and j + 2 exact, and a step below zero wraps
  // to a value past d, which matches no position.
  localparam int unsigned PosW = ((RowW > ColW + 1) ? RowW : ColW + 1) + 2;

  // owned slots, the low three bits of the owned codes
  localparam logic [2:0] SlotA = 3'd1;
  localparam logic [2:0] SlotB = 3'd2;
  localparam logic [2:0] SlotT = 3'd4;
  localparam logic [2:0] SlotAt = 3'd5;
  localparam logic [2:0] SlotBt = 3'd6;
  localparam logic [2:0] SlotAbt = 3'd7;

  typedef struct packed {
    logic [LayerW-1:0] layer;
    logic [RowW-1:0]   i;
    logic [ColW-1:0]   jh;
  } vertex_t;

  typedef logic [PosW-1:0] pos_t;

  // ===========================================================================
  // Position tests
  // ===========================================================================

  function automatic logic on_grid(pos_t i, pos_t j, pos_t d);
    return i <= d && j <= d;
  endfunction

  function automatic logic is_plaquette(pos_t i, pos_t j, pos_t d, sbq_pkg::basis_e basis);
    if (basis == BasisX) return on_grid(i, j, d) && j != '0 && j != d;
    return on_grid(i, j, d) && i != '0 && i != d;
  endfunction

  // ===========================================================================
  // Owner and far end
  // ===========================================================================

  vertex_t            vertex;
  pos_t               row;
  pos_t               col;
  pos_t               distance;
  logic    [LayerW:0] layer;
  logic    [LayerW:0] layer_count;
  logic               owned;
  logic    [     2:0] slot;
  logic    [     1:0] step_layer;
  pos_t               step_row;
  pos_t               step_col;
  logic               step_known;

  assign vertex      = vertex_t'(vtx_i);
  assign row         = PosW'(vertex.i);
  assign col         = PosW'({vertex.jh, (basis_i == BasisX) ? vertex.i[0] : !vertex.i[0]});
  assign distance    = PosW'(d_i);
  assign layer       = (LayerW + 1)'(vertex.layer);
  assign layer_count = (LayerW + 1)'(layers_i);
  assign owned       = code_i[3];
  assign slot        = code_i[2:0];

  // Step from the owner to the far end of the owned edge of the slot, the
  // layer step being 0 or -1 (all ones)
  always_comb begin
    step_known = 1'b1;
    step_layer = 2'b00;
    step_row   = '0;
    step_col   = '0;
    unique case (slot)
      SlotA: begin
        step_row = PosW'(1);
        step_col = PosW'(1);
      end
      SlotB: begin
        step_row = PosW'(1);
        step_col = '1;
      end
      SlotT:   step_layer = 2'b11;
      SlotAt: begin
        step_layer = 2'b11;
        step_row   = '1;
        step_col   = '1;
      end
      SlotBt: begin
        step_layer = 2'b11;
        step_row   = (basis_i == BasisX) ? '1 : PosW'(1);
        step_col   = (basis_i == BasisX) ? PosW'(1) : '1;
      end
      SlotAbt: begin
        step_layer = 2'b11;
        step_row   = (basis_i == BasisX) ? -PosW'(2) : '0;
        step_col   = (basis_i == BasisX) ? '0 : -PosW'(2);
      end
      default: step_known = 1'b0;
    endcase
  end

  logic [LayerW:0] owner_layer;
  pos_t            owner_row;
  pos_t            owner_col;
  logic [LayerW:0] far_layer;
  pos_t            far_row;
  pos_t            far_col;
  logic            inter;

  assign inter = slot[2];

  // An incoming direction is the owned edge of its far end seen backwards.
  always_comb begin
    if (owned) begin
      owner_layer = layer;
      owner_row   = row;
      owner_col   = col;
      far_layer   = layer + {{(LayerW - 1) {step_layer[1]}}, step_layer};
      far_row     = row + step_row;
      far_col     = col + step_col;
    end else begin
      owner_layer = layer - {{(LayerW - 1) {step_layer[1]}}, step_layer};
      owner_row   = row - step_row;
      owner_col   = col - step_col;
      far_layer   = owner_layer;
      far_row     = owner_row;
      far_col     = owner_col;
    end
  end

  // ===========================================================================
  // Existence, the rule of the owned edge
  // ===========================================================================

  pos_t edge_low_row;
  pos_t edge_low_col;
  logic owner_plaq;
  logic other_plaq;
  logic owner_layer_ok;
  logic in_mode;

  // The owned edge joins the owner to the owner plus the step.
  assign edge_low_row = owner_row + step_row;
  assign edge_low_col = owner_col + step_col;
  assign owner_plaq = is_plaquette(owner_row, owner_col, distance, basis_i);
  assign other_plaq = is_plaquette(edge_low_row, edge_low_col, distance, basis_i);

  assign owner_layer_ok = inter ?
      (owner_layer != '0 && owner_layer < layer_count) ||
      (owner_layer == '0 && lower_open_i) || (owner_layer == layer_count && upper_open_i) :
      owner_layer < layer_count;

  // the phenomenological graph uses DR, DL and TD and their reverses
  assign in_mode = circuit_i || slot inside {SlotA, SlotB, SlotT};

  always_comb begin
    exists_o = 1'b0;
    if (step_known && in_mode && owner_layer_ok && on_grid(
            owner_row, owner_col, distance
        ) && on_grid(
            edge_low_row, edge_low_col, distance
        )) begin
      exists_o = inter ? owner_plaq && other_plaq : owner_plaq || other_plaq;
    end
  end

  assign far_boundary_o = !(far_layer < layer_count && is_plaquette(
      far_row, far_col, distance, basis_i
  ));

  // ===========================================================================
  // Owner, slot and data qubits
  // ===========================================================================

  vertex_t far_vertex;
  vertex_t owner_vertex;

  assign far_vertex.layer   = LayerW'(far_layer);
  assign far_vertex.i       = RowW'(far_row);
  assign far_vertex.jh      = ColW'(far_col >> 1);
  assign owner_vertex.layer = LayerW'(owner_layer);
  assign owner_vertex.i     = RowW'(owner_row);
  assign owner_vertex.jh    = ColW'(owner_col >> 1);

  assign far_o              = vtx_t'(far_vertex);
  assign owner_o            = vtx_t'(owner_vertex);
  assign slot_o             = slot;
  assign inter_o            = inter;

  // data qubits of the edge, as offsets from its owner
  logic [DistW-1:0] owner_r;
  logic [DistW-1:0] owner_c;

  assign owner_r = DistW'(owner_row);
  assign owner_c = DistW'(owner_col);

  always_comb begin
    data_valid_o = 2'b00;
    data_r_o     = {owner_r, owner_r};
    data_c_o     = {owner_c, owner_c};
    unique case (slot)
      SlotA:   data_valid_o = 2'b01;
      SlotB: begin
        data_valid_o = 2'b01;
        data_c_o[0]  = owner_c - DistW'(1);
      end
      SlotAt: begin
        data_valid_o = 2'b01;
        data_r_o[0]  = owner_r - DistW'(1);
        data_c_o[0]  = owner_c - DistW'(1);
      end
      SlotBt: begin
        data_valid_o = 2'b01;
        if (basis_i == BasisX) data_r_o[0] = owner_r - DistW'(1);
        else data_c_o[0] = owner_c - DistW'(1);
      end
      SlotAbt: begin
        data_valid_o = 2'b11;
        if (basis_i == BasisX) begin
          data_r_o[0] = owner_r - DistW'(2);
          data_r_o[1] = owner_r - DistW'(1);
        end else begin
          data_c_o[0] = owner_c - DistW'(2);
          data_c_o[1] = owner_c - DistW'(1);
        end
      end
      default: ;
    endcase
  end

  // Rows, columns and d are at most D_MAX, so the upper bits of d are zero.
  if (PosW < DistW) begin : g_short_distance
    logic unused_distance_high;
    assign unused_distance_high = ^d_i[DistW-1:PosW];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // an edge of a real vertex joins it to a position of the grid
  always_comb begin
    if (exists_o) assert (on_grid(far_row, far_col, distance));
  end
`endif

endmodule
