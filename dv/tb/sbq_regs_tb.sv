// =============================================================================
// sbq_regs_tb.sv : register file test wrapper
// =============================================================================

`include "sbq_typedef.svh"

module sbq_regs_tb #(
    parameter int unsigned DMax       = 11,
    parameter int unsigned NumEngines = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fence_i,
    input logic core_open_i,

    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    output logic irq_o,

    // Configuration shadow, one port per field
    output logic [   sbq_pkg::DistW-1:0] cfg_d_o,
    output logic [   sbq_pkg::DistW-1:0] cfg_c_o,
    output logic [   sbq_pkg::DistW-1:0] cfg_u_o,
    output logic [ sbq_pkg::WeightW-1:0] cfg_w_space_o,
    output logic [ sbq_pkg::WeightW-1:0] cfg_w_time_o,
    output logic [sbq_pkg::LatencyW-1:0] cfg_latency_o,
    output logic [ sbq_pkg::BudgetW-1:0] cfg_budget_o,
    output logic                         cfg_init_basis_o,
    output logic                         cfg_readout_basis_o,

    output logic [NumEngines-1:0] eng_en_o,
    output logic [NumEngines-1:0] retire_o,

    input logic [NumEngines-1:0] eng_retired_i,
    input logic [NumEngines-1:0] eng_ready_i,
    input logic [           2:0] live_i,
    input logic [           8:0] status_set_i,
    input logic [           8:0] count_i,
    input logic                  last_err_valid_i,
    input logic [          16:0] last_err_i
);

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)

  sbq_pkg::xcfg_t xcfg;

  sbq_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pin_rst_ni      (rst_ni),
      .fence_i         (fence_i),
      .core_open_i     (core_open_i),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .xcfg_o          (xcfg),
      .eng_en_o        (eng_en_o),
      .retire_o        (retire_o),
      .eng_retired_i   (eng_retired_i),
      .eng_ready_i     (eng_ready_i),
      .live_i          (live_i),
      .status_set_i    (status_set_i),
      .count_i         (count_i),
      .last_err_valid_i(last_err_valid_i),
      .last_err_i      (last_err_i)
  );

  assign cfg_d_o             = xcfg.d;
  assign cfg_c_o             = xcfg.c;
  assign cfg_u_o             = xcfg.u;
  assign cfg_w_space_o       = xcfg.w_space;
  assign cfg_w_time_o        = xcfg.w_time;
  assign cfg_latency_o       = xcfg.latency;
  assign cfg_budget_o        = xcfg.budget;
  assign cfg_init_basis_o    = xcfg.init_basis;
  assign cfg_readout_basis_o = xcfg.readout_basis;

endmodule
