// =============================================================================
// sbq_round_buffer_tb.sv : round buffer test wrapper
// =============================================================================

`include "sbq_typedef.svh"

module sbq_round_buffer_tb #(
    parameter int unsigned DMax       = 11,
    parameter int unsigned NumEngines = 4,
    // widths seen by the testbench, fixed by DMax
    parameter int unsigned SlotW      = sbq_pkg::sbq_cfg(DMax, NumEngines).SLOT_W,
    parameter int unsigned LayerW     = sbq_pkg::sbq_cfg(DMax, NumEngines).LAYER_W,
    parameter int unsigned RowW       = sbq_pkg::sbq_cfg(DMax, NumEngines).ROW_W,
    parameter int unsigned ColW       = sbq_pkg::sbq_cfg(DMax, NumEngines).COL_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Write side
    input  logic             wr_valid_i,
    input  logic             wr_close_i,
    input  logic             wr_basis_i,
    input  logic [ RowW-1:0] wr_row_i,
    input  logic [ ColW-1:0] wr_col_i,
    input  logic [      1:0] wr_covers_x_i,
    input  logic [      1:0] wr_covers_z_i,
    output logic             free_o,
    output logic [SlotW-1:0] wr_slot_o,

    // Release
    input logic              rel_valid_i,
    input logic              rel_basis_i,
    input logic [ SlotW-1:0] rel_first_i,
    input logic [LayerW-1:0] rel_count_i,

    // Read port X
    input  logic              rdx_req_valid_i,
    output logic              rdx_req_ready_o,
    input  logic [ SlotW-1:0] rdx_req_first_i,
    input  logic [LayerW-1:0] rdx_req_count_i,
    output logic              rdx_valid_o,
    input  logic              rdx_ready_i,
    output logic              rdx_last_o,
    output logic [LayerW-1:0] rdx_layer_o,
    output logic [  RowW-1:0] rdx_row_o,
    output logic [  ColW-1:0] rdx_col_o,

    // Read port Z
    input  logic              rdz_req_valid_i,
    output logic              rdz_req_ready_o,
    input  logic [ SlotW-1:0] rdz_req_first_i,
    input  logic [LayerW-1:0] rdz_req_count_i,
    output logic              rdz_valid_o,
    input  logic              rdz_ready_i,
    output logic              rdz_last_o,
    output logic [LayerW-1:0] rdz_layer_o,
    output logic [  RowW-1:0] rdz_row_o,
    output logic [  ColW-1:0] rdz_col_o,

    output logic [SlotW:0] used_o
);

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)

  rb_wr_t           wr;
  rb_range_t        rel;
  rb_rd_req_t [1:0] rd_req;
  defect_t    [1:0] rd;
  logic       [1:0] rd_req_valid;
  logic       [1:0] rd_req_ready;
  logic       [1:0] rd_valid;
  logic       [1:0] rd_ready;

  always_comb begin
    wr              = '0;
    wr.close        = wr_close_i;
    wr.basis        = sbq_pkg::basis_e'(wr_basis_i);
    wr.plaq.i       = wr_row_i;
    wr.plaq.jh      = wr_col_i;
    wr.covers_x     = wr_covers_x_i;
    wr.covers_z     = wr_covers_z_i;

    rel             = '0;
    rel.basis       = sbq_pkg::basis_e'(rel_basis_i);
    rel.first       = rel_first_i;
    rel.count       = rel_count_i;

    rd_req          = '0;
    rd_req[0].basis = sbq_pkg::BasisX;
    rd_req[0].first = rdx_req_first_i;
    rd_req[0].count = rdx_req_count_i;
    rd_req[1].basis = sbq_pkg::BasisZ;
    rd_req[1].first = rdz_req_first_i;
    rd_req[1].count = rdz_req_count_i;
  end

  assign rd_req_valid    = {rdz_req_valid_i, rdx_req_valid_i};
  assign rd_ready        = {rdz_ready_i, rdx_ready_i};
  assign rdx_req_ready_o = rd_req_ready[0];
  assign rdz_req_ready_o = rd_req_ready[1];
  assign rdx_valid_o     = rd_valid[0];
  assign rdz_valid_o     = rd_valid[1];
  assign rdx_last_o      = rd[0].last;
  assign rdx_layer_o     = rd[0].layer;
  assign rdx_row_o       = rd[0].plaq.i;
  assign rdx_col_o       = rd[0].plaq.jh;
  assign rdz_last_o      = rd[1].last;
  assign rdz_layer_o     = rd[1].layer;
  assign rdz_row_o       = rd[1].plaq.i;
  assign rdz_col_o       = rd[1].plaq.jh;

`ifdef VERILATOR
  // Assertions start at the first clock edge inside reset, because the ports
  // start at random values and the first reset edge can otherwise be checked.
  initial $assertoff;

  // The reset pin is sampled on the clock only to arm the assertions.
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk_i) if (!rst_ni) $asserton;
  /* verilator lint_on SYNCASYNCNET */
`endif

  sbq_round_buffer #(
      .Cfg        (Cfg),
      .rb_wr_t    (rb_wr_t),
      .rb_range_t (rb_range_t),
      .rb_rd_req_t(rb_rd_req_t),
      .defect_t   (defect_t)
  ) u_round_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (wr_valid_i),
      .wr_i          (wr),
      .free_o        (free_o),
      .wr_slot_o     (wr_slot_o),
      .rel_valid_i   (rel_valid_i),
      .rel_i         (rel),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_i      (rd_req),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_o          (rd),
      .used_o        (used_o)
  );

endmodule
