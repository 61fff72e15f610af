// =============================================================================
// sbq_regs_syn.sv : APB4 register file as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build.
module sbq_regs_syn (
    clk_i,
    rst_ni,
    fence_i,
    core_open_i,
    pin_rst_ni,
    paddr_i,
    psel_i,
    penable_i,
    pwrite_i,
    pwdata_i,
    pstrb_i,
    pprot_i,
    prdata_o,
    pready_o,
    pslverr_o,
    irq_o,
    xcfg_o,
    eng_en_o,
    retire_o,
    eng_retired_i,
    eng_ready_i,
    live_i,
    status_set_i,
    count_i,
    last_err_valid_i,
    last_err_i,
    wt_req_o,
    wt_refuse_i,
    wt_read_start_o,
    wt_take_o,
    wt_end_o,
    wt_rvalid_i,
    wt_rdata_i,
    wt_loaded_i,
    wt_count_i,
    wt_latched_i
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);
  localparam int unsigned AddrW = 12;
  localparam int unsigned WordW = 32;
  localparam int unsigned StrbW = WordW / 8;
  localparam int unsigned ProtW = 3;

  `SBQ_TYPEDEF_ALL(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic fence_i;
  input logic core_open_i;
  input logic pin_rst_ni;
  input logic [AddrW-1:0] paddr_i;
  input logic psel_i;
  input logic penable_i;
  input logic pwrite_i;
  input logic [WordW-1:0] pwdata_i;
  input logic [StrbW-1:0] pstrb_i;
  input logic [ProtW-1:0] pprot_i;
  output logic [WordW-1:0] prdata_o;
  output logic pready_o;
  output logic pslverr_o;
  output logic irq_o;
  output sbq_pkg::xcfg_t xcfg_o;
  output logic [NumEngines-1:0] eng_en_o;
  output logic [NumEngines-1:0] retire_o;
  input logic [NumEngines-1:0] eng_retired_i;
  input logic [NumEngines-1:0] eng_ready_i;
  input logic [sbq_pkg::LiveW-1:0] live_i;
  input logic [sbq_pkg::StatusW-1:0] status_set_i;
  input logic [sbq_pkg::NumCounters-1:0] count_i;
  input logic last_err_valid_i;
  input logic [sbq_pkg::LastErrW-1:0] last_err_i;
  output wt_req_t wt_req_o;
  input logic wt_refuse_i;
  output logic wt_read_start_o;
  output logic wt_take_o;
  output logic wt_end_o;
  input logic wt_rvalid_i;
  input logic [WordW-1:0] wt_rdata_i;
  input logic [3:0] wt_loaded_i;
  input logic [1:0][sbq_pkg::WtCountW-1:0] wt_count_i;
  input logic wt_latched_i;

  sbq_regs #(
      .Cfg     (Cfg),
      .wt_req_t(wt_req_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fence_i         (fence_i),
      .core_open_i     (core_open_i),
      .pin_rst_ni      (pin_rst_ni),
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
      .xcfg_o          (xcfg_o),
      .eng_en_o        (eng_en_o),
      .retire_o        (retire_o),
      .eng_retired_i   (eng_retired_i),
      .eng_ready_i     (eng_ready_i),
      .live_i          (live_i),
      .status_set_i    (status_set_i),
      .count_i         (count_i),
      .last_err_valid_i(last_err_valid_i),
      .last_err_i      (last_err_i),
      .wt_req_o        (wt_req_o),
      .wt_refuse_i     (wt_refuse_i),
      .wt_read_start_o (wt_read_start_o),
      .wt_take_o       (wt_take_o),
      .wt_end_o        (wt_end_o),
      .wt_rvalid_i     (wt_rvalid_i),
      .wt_rdata_i      (wt_rdata_i),
      .wt_loaded_i     (wt_loaded_i),
      .wt_count_i      (wt_count_i),
      .wt_latched_i    (wt_latched_i)
  );

endmodule
