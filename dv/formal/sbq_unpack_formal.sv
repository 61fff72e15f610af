// =============================================================================
// sbq_unpack_formal.sv : unpack latency bound proof harness
// =============================================================================

`include "sbq_typedef.svh"

module sbq_unpack_formal (
    input logic clk_i,
    input logic rst_ni,

    // free stimulus
    input logic                      beat_valid_i,
    input logic [sbq_pkg::DataW-1:0] beat_data_i,
    input logic                      start_i,
    input logic                      first_i,
    input logic                      closing_i,
    input logic                      cover3_i,
    input logic [sbq_pkg::DistW-1:0] d_i,
    input logic                      init_basis_i,
    input logic                      readout_basis_i
);

  import sbq_pkg::*;

  localparam sbq_cfg_t Cfg = sbq_cfg(3, 2);

  `SBQ_TYPEDEF_ALL(Cfg)

  // cycles from a start to the end of its emission, at the latest
  localparam int unsigned UnpackMax = 18;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic rb_wr_valid;
  rb_wr_t rb_wr;
  logic busy;
  logic done;
  logic [Cfg.PLAQ_W:0] count_x;
  logic [Cfg.PLAQ_W:0] count_z;

  sbq_ingest_unpack #(
      .Cfg    (Cfg),
      .rb_wr_t(rb_wr_t)
  ) u_unpack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid_i),
      .beat_index_i   ('0),
      .beat_data_i    (beat_data_i),
      .start_i        (start_i),
      .first_i        (first_i),
      .closing_i      (closing_i),
      .cover3_i       (cover3_i),
      .d_i            (d_i),
      .init_basis_i   (basis_e'(init_basis_i)),
      .readout_basis_i(basis_e'(readout_basis_i)),
      .rb_wr_valid_o  (rb_wr_valid),
      .rb_wr_o        (rb_wr),
      .busy_o         (busy),
      .done_o         (done),
      .count_x_o      (count_x),
      .count_z_o      (count_z)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Ingest starts a round only while the unit is idle, with the payload beat
  // in the same cycle, and holds the packet fields until the next header.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_ni);
    if (!first_q) assume (rst_ni);
    if (busy) assume (!start_i && !beat_valid_i);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // cycles the unit has been busy, the same count the epoch proof assumes
  logic [4:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) age_q <= '0;
    else if (!busy) age_q <= '0;
    else if (age_q != '1) age_q <= age_q + 5'd1;
  end

  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      busy_bound : assert (!busy || age_q <= 5'(UnpackMax));
      reach_long : cover (done && age_q == 5'(UnpackMax));
    end
  end

endmodule
