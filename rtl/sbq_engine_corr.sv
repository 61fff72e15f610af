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

  // ===========================================================================
  // Owner, slot and commit range
  // ===========================================================================

  logic                    c1_valid_q;
  fuse_edge_t              c1_edge_q;
  vtx_t                    c1_owner;
  edge_slot_e              c1_slot;
  logic                    c1_time;
  logic        [DistW-1:0] c1_data_r;
  logic        [DistW-1:0] c1_data_c;

  logic                    c2_valid_q;
  correction_t             c2_corr_q;
  logic                    c2_space_q;
  logic        [  DqW-1:0] c2_dq_q;
  logic                    c2_lo_q;
  logic                    c2_hi_q;
  logic        [StepW-1:0] c2_addr_q;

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

  sbq_nbr #(
      .Cfg  (Cfg),
      .vtx_t(vtx_t)
  ) u_corr_nbr (
      .d_i           (desc_i.d),
      .basis_i       (desc_i.basis),
      .layers_i      (desc_i.layers),
      .lower_open_i  (desc_i.lower_open),
      .upper_open_i  (desc_i.upper_open),
      .vtx_i         (c1_edge_q.x),
      .dir_i         (c1_edge_q.dir),
      .owner_o       (c1_owner),
      .slot_o        (c1_slot),
      .time_o        (c1_time),
      .data_r_o      (c1_data_r),
      .data_c_o      (c1_data_c),
      // the far end is known from peeling
      // verilator lint_off PINCONNECTEMPTY
      .exists_o      (),
      .far_o         (),
      .far_boundary_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      c2_corr_q.layer <= c1_owner.layer;
      c2_corr_q.plaq  <= c1_owner.plaq;
      c2_corr_q.slot  <= c1_slot;
      if (c1_time) begin
        c2_corr_q.committed <= c1_owner.layer >= desc_i.time_lo && c1_owner.layer <= desc_i.time_hi;
      end else begin
        c2_corr_q.committed <= c1_owner.layer >= desc_i.space_lo &&
            c1_owner.layer <= desc_i.space_hi;
      end
      c2_space_q <= !c1_time;
      c2_dq_q <= DqW'(c1_data_r) * DqW'(DMax) + DqW'(c1_data_c);
      c2_lo_q <= c1_time && desc_i.cross_lo_en && c1_owner.layer == desc_i.cross_lo_layer;
      c2_hi_q <= c1_time && desc_i.cross_hi_en && c1_owner.layer == desc_i.cross_hi_layer;
      c2_addr_q <= StepW'(({c1_owner.layer, 2'b00}) * Vpl) +
          StepW'({c1_owner.plaq.i, 2'b00}) * StepW'(Half) + StepW'({c1_owner.plaq.jh, 2'b00}) +
          StepW'(c1_slot);
    end
  end

  // the descriptor also carries fields of the other units
  logic unused_fields;
  assign unused_fields = ^{desc_i, c1_edge_q.far, c1_edge_q.far_boundary, c1_data_r, c1_data_c};

  assign corr_valid_o  = c2_valid_q;
  assign corr_o        = c2_corr_q;
  assign busy_o        = c1_valid_q || c2_valid_q;

  // ===========================================================================
  // Masks and signature
  // ===========================================================================

  logic        [Cfg.DQ_BITS-1:0] data_mask_q;
  logic        [        Vpl-1:0] cross_lo_q;
  logic        [        Vpl-1:0] cross_hi_q;
  logic        [      StepW-1:0] peel_count_q;
  logic        [      StepW-1:0] peel_sum_q;
  int unsigned                   cross_bit;

  assign cross_bit = 32'(c2_corr_q.plaq.i) * Half + 32'(c2_corr_q.plaq.jh);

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
      if (c2_space_q && c2_corr_q.committed) begin
        data_mask_q[c2_dq_q] <= !data_mask_q[c2_dq_q];
      end
      if (c2_lo_q) cross_lo_q[cross_bit] <= 1'b1;
      if (c2_hi_q) cross_hi_q[cross_bit] <= 1'b1;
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
  assert property (@(posedge clk_i) c2_valid_q && c2_space_q |-> 32'(c2_dq_q) < Cfg.DQ_BITS);

  cross_bit_in_range :
  assert property (@(posedge clk_i) c2_valid_q && (c2_lo_q || c2_hi_q) |-> cross_bit < Vpl);
`endif

endmodule
