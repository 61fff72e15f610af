// =============================================================================
// sbq_wrappers_tb.sv : RAM, FIFO and reset controller test wrapper
// =============================================================================

module sbq_wrappers_tb #(
    parameter int unsigned RamDepth     = 48,
    parameter int unsigned RamWidth     = 12,
    parameter int unsigned FifoDepth    = 5,
    parameter int unsigned FifoWidth    = 16,
    parameter int unsigned BigFifoDepth = 70,
    parameter int unsigned BigFifoWidth = 64,
    parameter int unsigned RamAddrW     = sbq_pkg::sbq_clog2(RamDepth),
    parameter int unsigned FifoCountW   = $clog2(FifoDepth + 1),
    parameter int unsigned BigCountW    = $clog2(BigFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Single-port RAM
    input  logic                sp_req_i,
    input  logic                sp_we_i,
    input  logic [RamAddrW-1:0] sp_addr_i,
    input  logic [RamWidth-1:0] sp_wdata_i,
    output logic [RamWidth-1:0] sp_rdata_o,

    // One-read one-write RAM
    input  logic                dp_re_i,
    input  logic [RamAddrW-1:0] dp_raddr_i,
    output logic [RamWidth-1:0] dp_rdata_o,
    input  logic                dp_we_i,
    input  logic [RamAddrW-1:0] dp_waddr_i,
    input  logic [RamWidth-1:0] dp_wdata_i,

    // Flop FIFO
    input  logic                  ff_flush_i,
    input  logic                  ff_push_valid_i,
    output logic                  ff_push_ready_o,
    input  logic [ FifoWidth-1:0] ff_push_data_i,
    output logic                  ff_pop_valid_o,
    input  logic                  ff_pop_ready_i,
    output logic [ FifoWidth-1:0] ff_pop_data_o,
    output logic [FifoCountW-1:0] ff_count_o,

    // RAM FIFO
    input  logic                    rf_flush_i,
    input  logic                    rf_push_valid_i,
    output logic                    rf_push_ready_o,
    input  logic [BigFifoWidth-1:0] rf_push_data_i,
    output logic                    rf_pop_valid_o,
    input  logic                    rf_pop_ready_i,
    output logic [BigFifoWidth-1:0] rf_pop_data_o,
    output logic [   BigCountW-1:0] rf_count_o,

    // Reset controller
    input  logic pin_ni,
    output logic rst_no,
    output logic fence_o,
    output logic run_o
);

  typedef logic [FifoWidth-1:0] fifo_word_t;
  typedef logic [BigFifoWidth-1:0] big_word_t;

`ifdef VERILATOR
  // Assertions start at the first clock edge inside reset, because the ports
  // start at random values and the first reset edge can otherwise be checked.
  initial $assertoff;

  // The reset pin is sampled on the clock only to arm the assertions.
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk_i) if (!rst_ni) $asserton;
  /* verilator lint_on SYNCASYNCNET */
`endif

  sbq_ram_1rw #(
      .Depth(RamDepth),
      .Width(RamWidth)
  ) u_ram_1rw (
      .clk_i  (clk_i),
      .req_i  (sp_req_i),
      .we_i   (sp_we_i),
      .addr_i (sp_addr_i),
      .wdata_i(sp_wdata_i),
      .rdata_o(sp_rdata_o)
  );

  sbq_ram_1r1w #(
      .Depth(RamDepth),
      .Width(RamWidth)
  ) u_ram_1r1w (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (dp_re_i),
      .raddr_i(dp_raddr_i),
      .rdata_o(dp_rdata_o),
      .we_i   (dp_we_i),
      .waddr_i(dp_waddr_i),
      .wdata_i(dp_wdata_i)
  );

  sbq_fifo #(
      .Depth (FifoDepth),
      .data_t(fifo_word_t)
  ) u_fifo_flops (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (ff_flush_i),
      .push_valid_i(ff_push_valid_i),
      .push_ready_o(ff_push_ready_o),
      .push_data_i (ff_push_data_i),
      .pop_valid_o (ff_pop_valid_o),
      .pop_ready_i (ff_pop_ready_i),
      .pop_data_o  (ff_pop_data_o),
      .count_o     (ff_count_o)
  );

  sbq_fifo #(
      .Depth (BigFifoDepth),
      .data_t(big_word_t)
  ) u_fifo_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (rf_flush_i),
      .push_valid_i(rf_push_valid_i),
      .push_ready_o(rf_push_ready_o),
      .push_data_i (rf_push_data_i),
      .pop_valid_o (rf_pop_valid_o),
      .pop_ready_i (rf_pop_ready_i),
      .pop_data_o  (rf_pop_data_o),
      .count_o     (rf_count_o)
  );

  sbq_rst_sync u_rst_sync (
      .clk_i  (clk_i),
      .rst_ni (pin_ni),
      .rst_no (rst_no),
      .fence_o(fence_o),
      .run_o  (run_o)
  );

endmodule
