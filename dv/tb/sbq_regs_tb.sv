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
    output logic                         cfg_graph_o,
    output logic                         cfg_weight_bank_o,
    output logic                         cfg_flags_o,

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

  sbq_pkg::xcfg_t                               xcfg;

  wt_req_t                                      wt_req;
  logic                                         wt_refuse;
  logic                                         wt_read_start;
  logic                                         wt_take;
  logic                                         wt_end;
  logic                                         wt_rvalid;
  logic           [31:0]                        wt_rdata;
  logic           [ 3:0]                        wt_loaded;
  logic           [ 1:0][sbq_pkg::WtCountW-1:0] wt_count;
  logic                                         wt_latched;
  wt_disp_t       [ 1:0]                        wt_disp_addr;
  logic           [ 1:0][ sbq_pkg::WtWordW-1:0] wt_disp_rdata;

  sbq_regs #(
      .Cfg     (Cfg),
      .wt_req_t(wt_req_t)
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
      .last_err_i      (last_err_i),
      .wt_req_o        (wt_req),
      .wt_refuse_i     (wt_refuse),
      .wt_read_start_o (wt_read_start),
      .wt_take_o       (wt_take),
      .wt_end_o        (wt_end),
      .wt_rvalid_i     (wt_rvalid),
      .wt_rdata_i      (wt_rdata),
      .wt_loaded_i     (wt_loaded),
      .wt_count_i      (wt_count),
      .wt_latched_i    (wt_latched)
  );

  // The weight table with its core side idle: no latch, no release and no
  // dispatch read, so its counts stay 0.
  assign wt_disp_addr = '0;

  sbq_weight_table #(
      .Cfg      (Cfg),
      .wt_req_t (wt_req_t),
      .wt_disp_t(wt_disp_t)
  ) u_weight_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_rst_ni      (rst_ni),
      .core_open_i     (core_open_i),
      .apb_req_i       (wt_req),
      .apb_refuse_o    (wt_refuse),
      .apb_read_start_i(wt_read_start),
      .apb_take_i      (wt_take),
      .apb_end_i       (wt_end),
      .apb_rvalid_o    (wt_rvalid),
      .apb_rdata_o     (wt_rdata),
      .apb_latched_o   (wt_latched),
      .loaded_o        (wt_loaded),
      .latch_valid_i   (1'b0),
      .latch_bank_i    (1'b0),
      .unlatch_valid_i (1'b0),
      .unlatch_bank_i  (1'b0),
      .release_valid_i (1'b0),
      .release_bank_i  (1'b0),
      .count_o         (wt_count),
      .disp_re_i       (2'b00),
      .disp_addr_i     (wt_disp_addr),
      .disp_rdata_o    (wt_disp_rdata)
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
  assign cfg_graph_o         = xcfg.graph;
  assign cfg_weight_bank_o   = xcfg.weight_bank;
  assign cfg_flags_o         = xcfg.flags;

endmodule
