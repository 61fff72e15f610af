// =============================================================================
// sbq_slab_feed_tb.sv : slab stream wrapper with one table RAM
// =============================================================================

`include "sbq_typedef.svh"

module sbq_slab_feed_tb
  import sbq_pkg::*;
#(
    parameter  int unsigned DMax       = 11,
    parameter  int unsigned NumEngines = 4,
    localparam sbq_cfg_t    Cfg        = sbq_cfg(DMax, NumEngines),
    localparam int unsigned AddrW      = sbq_clog2(2 * Cfg.VPL)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // request
    input  logic                  take_i,
    input  logic                  graph_i,
    input  logic                  bank_i,
    input  logic [     DistW-1:0] d_i,
    input  logic [NumEngines-1:0] owners_i,
    output logic                  ready_o,
    output logic [NumEngines-1:0] owners_o,
    // table load
    input  logic                  we_i,
    input  logic [     AddrW-1:0] waddr_i,
    input  logic [   WtWordW-1:0] wdata_i,
    // table reads
    output logic                  re_o,
    output logic                  read_bank_o,
    output logic [Cfg.PLAQ_W-1:0] read_slot_o,
    // beats
    output logic [NumEngines-1:0] valid_o,
    output logic [ Cfg.ROW_W-1:0] slab_i_o,
    output logic [ Cfg.COL_W-1:0] slab_jh_o,
    output logic [   WtWordW-1:0] slab_word_o
);

  `SBQ_TYPEDEF_ALL(Cfg)

  wt_disp_t               addr;
  slab_t                  slab;
  logic     [  AddrW-1:0] raddr;
  logic     [WtWordW-1:0] rdata;

  // bank 1 follows bank 0, as in the weight table
  assign raddr       = addr.bank ? AddrW'(addr.slot) + AddrW'(Cfg.VPL) : AddrW'(addr.slot);
  assign read_bank_o = addr.bank;
  assign read_slot_o = addr.slot;
  assign slab_i_o    = slab.plaq.i;
  assign slab_jh_o   = slab.plaq.jh;
  assign slab_word_o = slab.word;

  // Inputs hold random values before the first reset, so assertions start
  // with the first reset release.
  initial $assertoff;

  always @(posedge rst_ni) $asserton;

  sbq_ram_1r1w #(
      .Depth(2 * Cfg.VPL),
      .Width(WtWordW)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_o),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i)
  );

  sbq_slab_feed #(
      .Cfg      (Cfg),
      .slab_t   (slab_t),
      .wt_disp_t(wt_disp_t)
  ) u_feed (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .take_i  (take_i),
      .graph_i (graph_e'(graph_i)),
      .bank_i  (bank_i),
      .d_i     (d_i),
      .owners_i(owners_i),
      .ready_o (ready_o),
      .owners_o(owners_o),
      .re_o    (re_o),
      .addr_o  (addr),
      .rdata_i (rdata),
      .valid_o (valid_o),
      .slab_o  (slab)
  );

endmodule
