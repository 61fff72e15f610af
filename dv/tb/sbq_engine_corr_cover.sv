// =============================================================================
// sbq_engine_corr_cover.sv : edge classes of the corrected edges
// =============================================================================

module sbq_engine_corr_cover #(
    parameter int unsigned LayerW = 6
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              valid_i,
    input logic              circuit_i,
    input logic [       3:0] code_i,
    input logic              far_boundary_i,
    input logic [LayerW-1:0] owner_layer_i,
    input logic [LayerW-1:0] layers_i,
    input logic              upper_open_i
);

  // ===========================================================================
  // Encodings
  // ===========================================================================

  // owned slots, the low three bits of the direction codes
  localparam logic [2:0] SlotA = 3'd1;
  localparam logic [2:0] SlotB = 3'd2;
  localparam logic [2:0] SlotT = 3'd4;
  localparam logic [2:0] SlotAt = 3'd5;
  localparam logic [2:0] SlotBt = 3'd6;
  localparam logic [2:0] SlotAbt = 3'd7;

  typedef enum logic [2:0] {
    ClassSpace         = 3'd0,
    ClassSpaceBoundary = 3'd1,
    ClassTime          = 3'd2,
    ClassAd            = 3'd3,
    ClassBd            = 3'd4,
    ClassHd            = 3'd5,
    ClassOther         = 3'd7
  } edge_class_e;

  typedef enum logic [1:0] {
    PlaceInner   = 2'd0,
    PlaceLower   = 2'd1,
    PlaceClosing = 2'd2,
    PlaceVirtual = 2'd3
  } edge_place_e;

  // ===========================================================================
  // Class and layer of the corrected edge
  // ===========================================================================

  edge_class_e edge_class;
  edge_place_e edge_place;
  logic        diagonal;
  logic        time_edge;

  always_comb begin
    unique case (code_i[2:0])
      SlotA, SlotB: edge_class = far_boundary_i ? ClassSpaceBoundary : ClassSpace;
      SlotT:        edge_class = ClassTime;
      SlotAt:       edge_class = ClassAd;
      SlotBt:       edge_class = ClassBd;
      SlotAbt:      edge_class = ClassHd;
      default:      edge_class = ClassOther;
    endcase
  end

  // The virtual layer above the top layer owns the edges toward an open upper
  // boundary, and a closed upper boundary makes the top layer the closing one.
  always_comb begin
    edge_place = PlaceInner;
    if (owner_layer_i == '0) edge_place = PlaceLower;
    else if (upper_open_i && owner_layer_i == layers_i) edge_place = PlaceVirtual;
    else if (!upper_open_i && owner_layer_i == layers_i - 1'b1) edge_place = PlaceClosing;
  end

  assign diagonal  = edge_class inside {ClassAd, ClassBd, ClassHd};
  assign time_edge = edge_class == ClassTime;

  // ===========================================================================
  // Covergroups
  // ===========================================================================

  covergroup cg_circuit_edge;
    option.per_instance = 0;
    cp_class: coverpoint edge_class {
      bins space = {ClassSpace};
      bins space_boundary = {ClassSpaceBoundary};
      bins time_edge = {ClassTime};
      bins ad = {ClassAd};
      bins bd = {ClassBd};
      bins hd_hook = {ClassHd};
    }
    cp_diagonal_place: coverpoint edge_place iff (diagonal && far_boundary_i) {
      bins boundary_lower = {PlaceLower}; bins boundary_virtual = {PlaceVirtual};
    }
    cp_diagonal_closing: coverpoint edge_place iff (diagonal) {bins closing = {PlaceClosing};}
    cp_time_place: coverpoint edge_place iff (time_edge) {
      bins lower = {PlaceLower}; bins closing = {PlaceClosing}; bins virtual_layer = {PlaceVirtual};
    }
  endgroup

  covergroup cg_phen_edge;
    option.per_instance = 0;
    cp_class: coverpoint edge_class {
      bins space = {ClassSpace};
      bins space_boundary = {ClassSpaceBoundary};
      bins time_edge = {ClassTime};
    }
    cp_time_place: coverpoint edge_place iff (time_edge) {
      bins lower = {PlaceLower}; bins closing = {PlaceClosing}; bins virtual_layer = {PlaceVirtual};
    }
  endgroup

  cg_circuit_edge circuit_edge_cg = new();
  cg_phen_edge    phen_edge_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni && valid_i) begin
      if (circuit_i) circuit_edge_cg.sample();
      else phen_edge_cg.sample();
    end
  end

endmodule

bind sbq_engine_corr sbq_engine_corr_cover #(
    .LayerW(Cfg.LAYER_W)
) u_corr_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (c1_valid_q),
    .circuit_i     (c1_circuit),
    .code_i        (c1_edge_q.dir),
    .far_boundary_i(c1_edge_q.far_boundary),
    .owner_layer_i (c1_owner.layer),
    .layers_i      (desc_i.layers),
    .upper_open_i  (desc_i.upper_open)
);
