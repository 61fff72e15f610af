// =============================================================================
// sbq_weight_table_syn.sv : weight table as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build.
module sbq_weight_table_syn (
    clk_i,
    rst_ni,
    apb_rst_ni,
    core_open_i,
    apb_req_i,
    apb_refuse_o,
    apb_read_start_i,
    apb_take_i,
    apb_end_i,
    apb_rvalid_o,
    apb_rdata_o,
    apb_latched_o,
    loaded_o,
    latch_valid_i,
    latch_bank_i,
    unlatch_valid_i,
    unlatch_bank_i,
    release_valid_i,
    release_bank_i,
    count_o,
    disp_re_i,
    disp_addr_i,
    disp_rdata_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);
  localparam int unsigned WordW = 32;
  localparam int unsigned NumBases = 2;
  localparam int unsigned NumBanks = 2;

  `SBQ_TYPEDEF_ALL(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic apb_rst_ni;
  input logic core_open_i;
  input wt_req_t apb_req_i;
  output logic apb_refuse_o;
  input logic apb_read_start_i;
  input logic apb_take_i;
  input logic apb_end_i;
  output logic apb_rvalid_o;
  output logic [WordW-1:0] apb_rdata_o;
  output logic apb_latched_o;
  output logic [NumBases*NumBanks-1:0] loaded_o;
  input logic latch_valid_i;
  input logic latch_bank_i;
  input logic unlatch_valid_i;
  input logic unlatch_bank_i;
  input logic release_valid_i;
  input logic release_bank_i;
  output logic [NumBanks-1:0][sbq_pkg::WtCountW-1:0] count_o;
  input logic [NumBases-1:0] disp_re_i;
  input wt_disp_t [NumBases-1:0] disp_addr_i;
  output logic [NumBases-1:0][sbq_pkg::WtWordW-1:0] disp_rdata_o;

  sbq_weight_table #(
      .Cfg      (Cfg),
      .wt_req_t (wt_req_t),
      .wt_disp_t(wt_disp_t)
  ) u_weight_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_rst_ni      (apb_rst_ni),
      .core_open_i     (core_open_i),
      .apb_req_i       (apb_req_i),
      .apb_refuse_o    (apb_refuse_o),
      .apb_read_start_i(apb_read_start_i),
      .apb_take_i      (apb_take_i),
      .apb_end_i       (apb_end_i),
      .apb_rvalid_o    (apb_rvalid_o),
      .apb_rdata_o     (apb_rdata_o),
      .apb_latched_o   (apb_latched_o),
      .loaded_o        (loaded_o),
      .latch_valid_i   (latch_valid_i),
      .latch_bank_i    (latch_bank_i),
      .unlatch_valid_i (unlatch_valid_i),
      .unlatch_bank_i  (unlatch_bank_i),
      .release_valid_i (release_valid_i),
      .release_bank_i  (release_bank_i),
      .count_o         (count_o),
      .disp_re_i       (disp_re_i),
      .disp_addr_i     (disp_addr_i),
      .disp_rdata_o    (disp_rdata_o)
  );

endmodule
