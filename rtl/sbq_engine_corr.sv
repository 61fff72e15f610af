// =============================================================================
// sbq_engine_corr.sv : corrected edges to masks and peel signature
// =============================================================================

`include "sbq_assert.svh"

module sbq_engine_corr #(
    parameter sbq_pkg::sbq_cfg_t Cfg          = sbq_pkg::SbqCfgDefault,
    parameter type               vtx_t        = logic,
    parameter type               fuse_edge_t  = logic,
    parameter type               dispatch_t   = logic,
    parameter type               correction_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // window
    input logic      clear_i,
    input dispatch_t desc_i,

    // corrected edges from peeling
    input logic       edge_valid_i,
    input fuse_edge_t edge_i,

    // correction stream
    output logic        corr_valid_o,
    output correction_t corr_o,
    output logic        busy_o,

    // window result
    output logic [    Cfg.DQ_BITS-1:0] data_mask_o,
    output logic [        Cfg.VPL-1:0] cross_lo_o,
    output logic [        Cfg.VPL-1:0] cross_hi_o,
    output logic [sbq_pkg::CheckW-1:0] peel_sig_o
);

  import sbq_pkg::*;

  localparam int unsigned Half = Cfg.HALF;
  localparam int unsigned Vpl = Cfg.VPL;
  localparam int unsigned DMax = Cfg.D_MAX;
  localparam int unsigned DqW = sbq_clog2(Cfg.DQ_BITS);
  localparam int unsigned PlaqW = Cfg.PLAQ_W;

  // slots of the owned edges, the low three bits of their codes
  localparam logic [2:0] SlotA = 3'd1;
  localparam logic [2:0] SlotB = 3'd2;
  localparam logic [2:0] SlotT = 3'd4;

  // ===========================================================================
  // Owner, slot and commit range
  // ===========================================================================

  logic                                   c1_valid_q;
  fuse_edge_t                             c1_edge_q;
  logic                                   c1_circuit;
  vtx_t                                   c1_owner;
  vtx_t                                   c1_far;
  logic        [          2:0]            c1_slot;
  logic                                   c1_inter;
  logic        [          1:0]            c1_data_valid;
  logic        [          1:0][DistW-1:0] c1_data_r;
  logic        [          1:0][DistW-1:0] c1_data_c;
  vtx_t                                   c1_lower;
  logic        [          2:0]            c1_stream_slot;
  logic        [Cfg.VTX_W-1:0]            c1_owner_addr;

  logic                                   c2_valid_q;
  correction_t                            c2_corr_q;
  logic        [          1:0]            c2_data_q;
  logic        [          1:0][  DqW-1:0] c2_dq_q;
  logic                                   c2_lo_q;
  logic                                   c2_hi_q;
  logic        [    PlaqW-1:0]            c2_lo_bit_q;
  logic        [    PlaqW-1:0]            c2_hi_bit_q;
  logic        [    StepW-1:0]            c2_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= edge_valid_i;
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (edge_valid_i) c1_edge_q <= edge_i;
  end

  assign c1_circuit = desc_i.graph == GraphCircuit;

  sbq_edge_geo #(
      .Cfg  (Cfg),
      .vtx_t(vtx_t)
  ) u_corr_geo (
      .circuit_i     (c1_circuit),
      .d_i           (desc_i.d),
      .basis_i       (desc_i.basis),
      .layers_i      (desc_i.layers),
      .lower_open_i  (desc_i.lower_open),
      .upper_open_i  (desc_i.upper_open),
      .vtx_i         (c1_edge_q.x),
      .code_i        (c1_edge_q.dir),
      .far_o         (c1_far),
      .owner_o       (c1_owner),
      .slot_o        (c1_slot),
      .inter_o       (c1_inter),
      .data_valid_o  (c1_data_valid),
      .data_r_o      (c1_data_r),
      .data_c_o      (c1_data_c),
      // the edge is known to exist and its far end comes from peeling
      // verilator lint_off PINCONNECTEMPTY
      .exists_o      (),
      .far_boundary_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // The lower end of an edge between layers is the far end of its owner.
  assign c1_lower = c1_edge_q.dir[3] ? c1_far : c1_edge_q.x;

  // stream slot and edge address by mode
  always_comb begin
    c1_stream_slot = c1_slot;
    if (!c1_circuit) begin
      unique case (c1_slot)
        SlotA:   c1_stream_slot = 3'(SlotDr);
        SlotB:   c1_stream_slot = 3'(SlotDl);
        SlotT:   c1_stream_slot = 3'(SlotTd);
        default: c1_stream_slot = '0;
      endcase
    end
  end

  assign c1_owner_addr = Cfg.VTX_W'(c1_owner.layer) * Cfg.VTX_W'(Vpl) +
      Cfg.VTX_W'(c1_owner.plaq.i) * Cfg.VTX_W'(Half) + Cfg.VTX_W'(c1_owner.plaq.jh);

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      c2_corr_q.layer <= c1_owner.layer;
      c2_corr_q.plaq  <= c1_owner.plaq;
      c2_corr_q.slot  <= c1_stream_slot;
      if (c1_inter) begin
        c2_corr_q.committed <= c1_owner.layer >= desc_i.time_lo && c1_owner.layer <= desc_i.time_hi;
      end else begin
        c2_corr_q.committed <= c1_owner.layer >= desc_i.space_lo &&
            c1_owner.layer <= desc_i.space_hi;
      end
      c2_data_q <= c1_data_valid;
      for (int q = 0; q < 2; q++) begin
        c2_dq_q[q] <= DqW'(c1_data_r[q]) * DqW'(DMax) + DqW'(c1_data_c[q]);
      end
      c2_lo_q <= c1_inter && desc_i.cross_lo_en && c1_owner.layer == desc_i.cross_lo_layer;
      c2_hi_q <= c1_inter && desc_i.cross_hi_en && c1_owner.layer == desc_i.cross_hi_layer;
      c2_lo_bit_q <= PlaqW'(c1_lower.plaq.i) * PlaqW'(Half) + PlaqW'(c1_lower.plaq.jh);
      c2_hi_bit_q <= PlaqW'(c1_owner.plaq.i) * PlaqW'(Half) + PlaqW'(c1_owner.plaq.jh);
      if (c1_circuit) c2_addr_q <= StepW'({c1_owner_addr, c1_slot});
      else c2_addr_q <= StepW'({c1_owner_addr, c1_stream_slot[1:0]});
    end
  end

  // the descriptor also carries fields of the other units
  logic unused_fields;
  assign unused_fields = ^{desc_i, c1_edge_q.far, c1_edge_q.far_boundary, c1_far, c1_lower.layer};

  assign corr_valid_o  = c2_valid_q;
  assign corr_o        = c2_corr_q;
  assign busy_o        = c1_valid_q || c2_valid_q;

  // ===========================================================================
  // Masks and signature
  // ===========================================================================

  logic [Cfg.DQ_BITS-1:0] data_mask_q;
  logic [        Vpl-1:0] cross_lo_q;
  logic [        Vpl-1:0] cross_hi_q;
  logic [      StepW-1:0] peel_count_q;
  logic [      StepW-1:0] peel_sum_q;
  logic [Cfg.DQ_BITS-1:0] data_toggle;

  // A hook edge covers two data qubits, toggled in one cycle.
  always_comb begin
    data_toggle = '0;
    for (int q = 0; q < 2; q++) begin
      if (c2_data_q[q]) data_toggle[c2_dq_q[q]] = 1'b1;
    end
  end

  // Two crossing edges can share their end in the other window, so the
  // crossing masks are XORed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_mask_q  <= '0;
      cross_lo_q   <= '0;
      cross_hi_q   <= '0;
      peel_count_q <= '0;
      peel_sum_q   <= '0;
    end else if (clear_i) begin
      data_mask_q  <= '0;
      cross_lo_q   <= '0;
      cross_hi_q   <= '0;
      peel_count_q <= '0;
      peel_sum_q   <= '0;
    end else if (c2_valid_q) begin
      peel_count_q <= peel_count_q + StepW'(1);
      peel_sum_q   <= peel_sum_q + c2_addr_q;
      if (c2_corr_q.committed) data_mask_q <= data_mask_q ^ data_toggle;
      if (c2_lo_q) cross_lo_q[c2_lo_bit_q] <= !cross_lo_q[c2_lo_bit_q];
      if (c2_hi_q) cross_hi_q[c2_hi_bit_q] <= !cross_hi_q[c2_hi_bit_q];
    end
  end

  assign data_mask_o = data_mask_q;
  assign cross_lo_o  = cross_lo_q;
  assign cross_hi_o  = cross_hi_q;
  assign peel_sig_o  = {peel_count_q, peel_sum_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
  default disable iff (!sbq_checking);

  // mask bit ranges
  data_bit_in_range :
  assert property (@(posedge clk_i)
      c2_valid_q |-> (!c2_data_q[0] || 32'(c2_dq_q[0]) < Cfg.DQ_BITS) &&
      (!c2_data_q[1] || 32'(c2_dq_q[1]) < Cfg.DQ_BITS));

  cross_bit_in_range :
  assert property (@(posedge clk_i)
      c2_valid_q |-> (!c2_lo_q || 32'(c2_lo_bit_q) < Vpl) && (!c2_hi_q || 32'(c2_hi_bit_q) < Vpl));

  // the two qubits of a hook edge differ
  hook_qubits_differ :
  assert property (@(posedge clk_i) c2_valid_q && c2_data_q == 2'b11 |-> c2_dq_q[0] != c2_dq_q[1]);

  // the phenomenological graph has space and time edges only
  phen_slot_known :
  assert property (@(posedge clk_i)
      c1_valid_q && !c1_circuit |-> c1_slot inside {SlotA, SlotB, SlotT});
`endif

endmodule
