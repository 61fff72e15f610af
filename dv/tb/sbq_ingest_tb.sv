// =============================================================================
// sbq_ingest_tb.sv : syndrome ingest test wrapper
// =============================================================================

`include "sbq_typedef.svh"

module sbq_ingest_tb #(
    parameter int unsigned DMax        = 11,
    parameter int unsigned NumEngines  = 4,
    parameter bit          DecodeFlags = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      s_axis_tvalid_i,
    output logic                      s_axis_tready_o,
    input  logic [sbq_pkg::DataW-1:0] s_axis_tdata_i,
    input  logic                      s_axis_tlast_i,
    input  logic                      s_axis_tuser_i,

    // free-running cycle counter, loaded once by the test
    input logic                         cycle_load_i,
    input logic [  sbq_pkg::CycleW-1:0] cycle_base_i,
    input logic [   sbq_pkg::DistW-1:0] cfg_d_i,
    input logic [   sbq_pkg::DistW-1:0] cfg_c_i,
    input logic [   sbq_pkg::DistW-1:0] cfg_u_i,
    input logic [ sbq_pkg::WeightW-1:0] cfg_w_space_i,
    input logic [ sbq_pkg::WeightW-1:0] cfg_w_time_i,
    input logic [sbq_pkg::LatencyW-1:0] cfg_latency_i,
    input logic [ sbq_pkg::BudgetW-1:0] cfg_budget_i,
    input logic                         cfg_init_basis_i,
    input logic                         cfg_readout_basis_i,
    input logic                         cfg_flags_i,
    // fence, engines ready, rb free, win free, rel freed, spacing ok from bit 0
    input logic [                  5:0] ctrl_i,
    // wide enough for every build, upper bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                 15:0] rb_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // spacing query made two cycles earlier, {valid, time}
    output logic [sbq_pkg::CycleW:0] query_o,

    // round buffer entry, one port per field
    output logic       rb_wr_valid_o,
    output logic       rb_wr_close_o,
    output logic       rb_wr_basis_o,
    output logic [7:0] rb_wr_i_o,
    output logic [7:0] rb_wr_jh_o,
    output logic [1:0] rb_wr_covers_x_o,
    output logic [1:0] rb_wr_covers_z_o,

    // round event, one port per field
    output logic                              evt_valid_o,
    output logic [                       1:0] evt_kind_o,
    output logic                              evt_first_o,
    output logic [       sbq_pkg::RoundW-1:0] evt_round_o,
    output logic [                      15:0] evt_slot_o,
    output logic [       sbq_pkg::CycleW-1:0] evt_cycle_o,
    output logic [       sbq_pkg::StampW-1:0] evt_stamp_o,
    output logic [                      15:0] evt_count_x_o,
    output logic [                      15:0] evt_count_z_o,
    output logic [$bits(sbq_pkg::xcfg_t)-1:0] evt_xcfg_o,

    // tready, holding, active, rb write, event from bit 12 down, status below
    output logic [12:0] flags_o
);

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)

  sbq_pkg::xcfg_t                             xcfg;
  rb_wr_t                                     rb_wr;
  // the release entry field of the event is left to the top level
  /* verilator lint_off UNUSEDSIGNAL */
  round_evt_t                                 evt;
  /* verilator lint_on UNUSEDSIGNAL */
  sbq_pkg::ingest_evt_t                       stat;
  logic                 [sbq_pkg::CycleW-1:0] cycle_q;
  logic                                       spacing_query;
  logic                 [sbq_pkg::CycleW-1:0] spacing_time;
  logic                 [  sbq_pkg::CycleW:0] query_q       [2];
  logic                                       s_axis_tready;
  logic                                       active;
  logic                                       holding;

  always_ff @(posedge clk_i) begin
    cycle_q    <= cycle_load_i ? cycle_base_i : cycle_q + 1'b1;
    query_q[0] <= {spacing_query, spacing_time};
    query_q[1] <= query_q[0];
  end

  assign query_o            = query_q[1];

  assign xcfg.flags         = cfg_flags_i;
  assign xcfg.graph         = sbq_pkg::GraphPhen;
  assign xcfg.weight_bank   = 1'b0;
  assign xcfg.d             = cfg_d_i;
  assign xcfg.c             = cfg_c_i;
  assign xcfg.u             = cfg_u_i;
  assign xcfg.w_space       = cfg_w_space_i;
  assign xcfg.w_time        = cfg_w_time_i;
  assign xcfg.latency       = cfg_latency_i;
  assign xcfg.budget        = cfg_budget_i;
  assign xcfg.init_basis    = sbq_pkg::basis_e'(cfg_init_basis_i);
  assign xcfg.readout_basis = sbq_pkg::basis_e'(cfg_readout_basis_i);

  sbq_ingest #(
      .Cfg        (Cfg),
      .DecodeFlags(DecodeFlags),
      .rb_wr_t    (rb_wr_t),
      .round_evt_t(round_evt_t)
  ) u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .cycle_i        (cycle_q),
      .xcfg_i         (xcfg),
      .apb_fence_i    (ctrl_i[0]),
      .engines_ready_i(ctrl_i[1]),
      .bank_loaded_i  (2'b00),
      .latch_valid_o  (),
      .latch_bank_o   (),
      .unlatch_valid_o(),
      .unlatch_bank_o (),
      .rb_free_i      (ctrl_i[2]),
      .rb_slot_i      (rb_slot_i[Cfg.SLOT_W-1:0]),
      .win_free_i     (ctrl_i[3]),
      .rel_freed_i    (ctrl_i[4]),
      .spacing_query_o(spacing_query),
      .spacing_time_o (spacing_time),
      .spacing_ok_i   (ctrl_i[5]),
      .rb_wr_valid_o  (rb_wr_valid_o),
      .rb_wr_o        (rb_wr),
      .evt_valid_o    (evt_valid_o),
      .evt_o          (evt),
      .stat_o         (stat),
      .active_o       (active),
      .holding_o      (holding)
  );

  assign rb_wr_close_o    = rb_wr.close;
  assign rb_wr_basis_o    = rb_wr.basis;
  assign rb_wr_i_o        = 8'(rb_wr.plaq.i);
  assign rb_wr_jh_o       = 8'(rb_wr.plaq.jh);
  assign rb_wr_covers_x_o = rb_wr.covers_x;
  assign rb_wr_covers_z_o = rb_wr.covers_z;

  assign evt_kind_o       = evt.kind;
  assign evt_first_o      = evt.first;
  assign evt_round_o      = evt.round;
  assign evt_slot_o       = 16'(evt.slot);
  assign evt_cycle_o      = evt.cycle;
  assign evt_stamp_o      = evt.stamp;
  assign evt_count_x_o    = 16'(evt.count_x);
  assign evt_count_z_o    = 16'(evt.count_z);
  assign evt_xcfg_o       = evt.xcfg;

  // status: drop, reject, gap, dup, length, restart, start, closing from bit 7
  assign s_axis_tready_o  = s_axis_tready;
  assign flags_o          = {s_axis_tready, holding, active, rb_wr_valid_o, evt_valid_o, stat};

endmodule
