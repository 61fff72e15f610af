// =============================================================================
// sbq_round_buffer_syn.sv : round buffer as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build.
module sbq_round_buffer_syn (
    clk_i,
    rst_ni,
    wr_valid_i,
    wr_i,
    free_o,
    wr_slot_o,
    rel_valid_i,
    rel_i,
    rd_req_valid_i,
    rd_req_ready_o,
    rd_req_i,
    rd_valid_o,
    rd_ready_i,
    rd_o,
    used_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic wr_valid_i;
  input rb_wr_t wr_i;
  output logic free_o;
  output logic [Cfg.SLOT_W-1:0] wr_slot_o;
  input logic rel_valid_i;
  input rb_range_t rel_i;
  input logic [1:0] rd_req_valid_i;
  output logic [1:0] rd_req_ready_o;
  input rb_rd_req_t [1:0] rd_req_i;
  output logic [1:0] rd_valid_o;
  input logic [1:0] rd_ready_i;
  output defect_t [1:0] rd_o;
  output logic [Cfg.SLOT_W:0] used_o;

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
      .wr_i          (wr_i),
      .free_o        (free_o),
      .wr_slot_o     (wr_slot_o),
      .rel_valid_i   (rel_valid_i),
      .rel_i         (rel_i),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready_o),
      .rd_req_i      (rd_req_i),
      .rd_valid_o    (rd_valid_o),
      .rd_ready_i    (rd_ready_i),
      .rd_o          (rd_o),
      .used_o        (used_o)
  );

endmodule
