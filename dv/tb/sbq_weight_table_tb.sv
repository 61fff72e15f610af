// =============================================================================
// sbq_weight_table_tb.sv : register file and weight table test wrapper
// =============================================================================

`include "sbq_typedef.svh"

module sbq_weight_table_tb #(
    parameter int unsigned DMax       = 11,
    parameter int unsigned NumEngines = 4
) (
    input logic clk_i,
    input logic core_rst_ni,
    input logic apb_rst_ni,
    input logic fence_i,
    input logic core_open_i,

    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // Core side of the table
    input  logic                          latch_valid_i,
    input  logic                          latch_bank_i,
    input  logic                          unlatch_valid_i,
    input  logic                          unlatch_bank_i,
    input  logic                          release_valid_i,
    input  logic                          release_bank_i,
    output logic [                   3:0] loaded_o,
    output logic [ sbq_pkg::WtCountW-1:0] count0_o,
    output logic [ sbq_pkg::WtCountW-1:0] count1_o,
    input  logic [                   1:0] disp_re_i,
    input  logic [                   1:0] disp_bank_i,
    input  logic [                  15:0] disp_slot_i,
    output logic [2*sbq_pkg::WtWordW-1:0] disp_rdata_o
);

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);

  `SBQ_TYPEDEF_ALL(Cfg)

  // ===========================================================================
  // Register file
  // ===========================================================================

  // The configuration and engine ports are read by the register bench.
  /* verilator lint_off UNUSEDSIGNAL */
  sbq_pkg::xcfg_t                                         xcfg;
  logic           [NumEngines-1:0]                        eng_en;
  logic           [NumEngines-1:0]                        retire;
  logic                                                   irq;
  /* verilator lint_on UNUSEDSIGNAL */

  wt_req_t                                                wt_req;
  logic                                                   wt_refuse;
  logic                                                   wt_read_start;
  logic                                                   wt_take;
  logic                                                   wt_end;
  logic                                                   wt_rvalid;
  logic           [          31:0]                        wt_rdata;
  logic           [           1:0][sbq_pkg::WtCountW-1:0] wt_count;
  logic                                                   wt_latched;
  wt_disp_t       [           1:0]                        wt_disp_addr;
  logic           [           1:0][ sbq_pkg::WtWordW-1:0] wt_disp_rdata;

  sbq_regs #(
      .Cfg     (Cfg),
      .wt_req_t(wt_req_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (apb_rst_ni),
      .pin_rst_ni      (apb_rst_ni),
      .fence_i         (fence_i),
      .core_open_i     (core_open_i),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (3'b000),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq),
      .xcfg_o          (xcfg),
      .eng_en_o        (eng_en),
      .retire_o        (retire),
      .eng_retired_i   ('0),
      .eng_ready_i     ('0),
      .live_i          ('0),
      .status_set_i    ('0),
      .count_i         ('0),
      .last_err_valid_i(1'b0),
      .last_err_i      ('0),
      .wt_req_o        (wt_req),
      .wt_refuse_i     (wt_refuse),
      .wt_read_start_o (wt_read_start),
      .wt_take_o       (wt_take),
      .wt_end_o        (wt_end),
      .wt_rvalid_i     (wt_rvalid),
      .wt_rdata_i      (wt_rdata),
      .wt_loaded_i     (loaded_o),
      .wt_count_i      (wt_count),
      .wt_latched_i    (wt_latched)
  );

  // ===========================================================================
  // Weight table
  // ===========================================================================

  for (genvar b = 0; b < 2; b++) begin : g_disp
    assign wt_disp_addr[b].bank = disp_bank_i[b];
    assign wt_disp_addr[b].slot = Cfg.PLAQ_W'(disp_slot_i[8*b+:8]);
    assign disp_rdata_o[sbq_pkg::WtWordW*b+:sbq_pkg::WtWordW] = wt_disp_rdata[b];
  end

  sbq_weight_table #(
      .Cfg      (Cfg),
      .wt_req_t (wt_req_t),
      .wt_disp_t(wt_disp_t)
  ) u_weight_table (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_ni),
      .apb_rst_ni      (apb_rst_ni),
      .core_open_i     (core_open_i),
      .apb_req_i       (wt_req),
      .apb_refuse_o    (wt_refuse),
      .apb_read_start_i(wt_read_start),
      .apb_take_i      (wt_take),
      .apb_end_i       (wt_end),
      .apb_rvalid_o    (wt_rvalid),
      .apb_rdata_o     (wt_rdata),
      .apb_latched_o   (wt_latched),
      .loaded_o        (loaded_o),
      .latch_valid_i   (latch_valid_i),
      .latch_bank_i    (latch_bank_i),
      .unlatch_valid_i (unlatch_valid_i),
      .unlatch_bank_i  (unlatch_bank_i),
      .release_valid_i (release_valid_i),
      .release_bank_i  (release_bank_i),
      .count_o         (wt_count),
      .disp_re_i       (disp_re_i),
      .disp_addr_i     (wt_disp_addr),
      .disp_rdata_o    (wt_disp_rdata)
  );

  assign count0_o = wt_count[0];
  assign count1_o = wt_count[1];

endmodule
