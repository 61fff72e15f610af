// =============================================================================
// sbq_weight_table.sv : slab weight banks, loaded state and live counts
// =============================================================================

module sbq_weight_table #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    parameter type wt_req_t = logic,
    parameter type wt_disp_t = logic,
    localparam int unsigned WordW = 32,
    localparam int unsigned NumBases = 2,
    localparam int unsigned NumBanks = 2
) (
    input logic clk_i,
    // core reset: live counts
    input logic rst_ni,
    // register file reset: written bits, held half and APB read
    input logic apb_rst_ni,
    input logic core_open_i,

    // Register file side. The request is judged in the setup phase of a
    // WT_DATA transfer and applied when it completes.
    input  wt_req_t             apb_req_i,
    output logic                apb_refuse_o,
    input  logic                apb_read_start_i,
    input  logic                apb_take_i,
    input  logic                apb_end_i,
    output logic                apb_rvalid_o,
    output logic    [WordW-1:0] apb_rdata_o,
    // a round 0 latches the bank of the request in this cycle
    output logic                apb_latched_o,

    // Loaded state, bit 2 * basis + bank
    output logic [NumBases*NumBanks-1:0] loaded_o,

    // Live counts
    input  logic                                       latch_valid_i,
    input  logic                                       latch_bank_i,
    input  logic                                       unlatch_valid_i,
    input  logic                                       unlatch_bank_i,
    input  logic                                       release_valid_i,
    input  logic                                       release_bank_i,
    output logic [NumBanks-1:0][sbq_pkg::WtCountW-1:0] count_o,

    // Dispatch read ports, one per basis, data in the next cycle
    input  logic     [NumBases-1:0]                       disp_re_i,
    input  wt_disp_t [NumBases-1:0]                       disp_addr_i,
    output logic     [NumBases-1:0][sbq_pkg::WtWordW-1:0] disp_rdata_o
);

  import sbq_pkg::*;

  localparam int unsigned Slots = Cfg.VPL;
  localparam int unsigned Depth = NumBanks * Slots;
  localparam int unsigned RamAddrW = sbq_clog2(Depth);
  localparam int unsigned PlaqW = Cfg.PLAQ_W;
  localparam int unsigned HalfLowW = WordW;
  localparam int unsigned HalfHighW = WtWordW - WordW;
  localparam int unsigned CountMax = Cfg.REL_ENTRIES + 1;

  function automatic logic [RamAddrW-1:0] ram_addr(logic bank, logic [PlaqW-1:0] slot);
    return bank ? RamAddrW'(slot) + RamAddrW'(Slots) : RamAddrW'(slot);
  endfunction

  // ===========================================================================
  // Request checks
  // ===========================================================================

  logic [NumBanks-1:0]               in_use;
  logic                              slot_ok;
  logic                              low_zero;
  logic                              high_zero;
  logic                              held_ok;
  logic                              write_ok;
  logic [   PlaqW-1:0]               req_slot;

  logic [NumBanks-1:0][WtCountW-1:0] count_q;
  logic                              stage_valid_q;
  logic [HalfLowW-1:0]               stage_q;

  // Ingest presents the latch from a flop in the cycle after the round-0
  // header, and a write judged in that cycle is refused.
  always_comb begin
    for (int unsigned k = 0; k < NumBanks; k++) begin
      in_use[k] = (count_q[k] != '0) || (latch_valid_i && (latch_bank_i == 1'(k)));
    end
  end

  // weights of fields 0 to 7, field 2 unused
  always_comb begin
    low_zero = 1'b0;
    for (int unsigned f = 0; f < HalfLowW / WeightW; f++) begin
      if (f != WtUnusedField && apb_req_i.data[f*WeightW+:WeightW] == '0) low_zero = 1'b1;
    end
  end

  assign high_zero = apb_req_i.data[WeightW-1:0] == '0;
  assign slot_ok = apb_req_i.slot < WtSlotW'(Slots);
  assign req_slot = PlaqW'(apb_req_i.slot);

  assign held_ok = apb_req_i.half ? (stage_valid_q && !high_zero) : !low_zero;
  assign write_ok = !in_use[apb_req_i.bank] && apb_req_i.strobe_full && held_ok;

  assign apb_refuse_o = !core_open_i || !slot_ok || apb_req_i.held ||
      (apb_req_i.write && !write_ok);

  // A write judged in the cycle of the round-0 header completes in the latch
  // cycle, and the register file refuses it then.
  assign apb_latched_o = latch_valid_i && (latch_bank_i == apb_req_i.bank);

  // ===========================================================================
  // Held half and written bits
  // ===========================================================================

  logic write_low;
  logic write_high;

  assign write_low  = apb_take_i && apb_req_i.write && !apb_req_i.half;
  assign write_high = apb_take_i && apb_req_i.write && apb_req_i.half;

  always_ff @(posedge clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_q       <= '0;
    end else begin
      if (apb_end_i) stage_valid_q <= write_low;
      if (write_low) stage_q <= apb_req_i.data;
    end
  end

  logic [NumBases-1:0][NumBanks-1:0][Slots-1:0] written_q;
  logic [NumBases-1:0][NumBanks-1:0][Slots-1:0] written_d;
  logic [NumBases-1:0][NumBanks-1:0]            loaded_q;

  always_comb begin
    written_d = written_q;
    if (write_low) written_d[apb_req_i.basis][apb_req_i.bank][req_slot] = 1'b0;
    if (write_high) written_d[apb_req_i.basis][apb_req_i.bank][req_slot] = 1'b1;
  end

  // The bank flags are taken from the next state, so a round 0 sees every
  // write that completed before its cycle.
  always_ff @(posedge clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      written_q <= '0;
      loaded_q  <= '0;
    end else begin
      written_q <= written_d;
      for (int unsigned b = 0; b < NumBases; b++) begin
        for (int unsigned k = 0; k < NumBanks; k++) begin
          loaded_q[b][k] <= &written_d[b][k];
        end
      end
    end
  end

  assign loaded_o = loaded_q;

  // ===========================================================================
  // Live counts
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumBanks; k++) begin
        count_q[k] <= count_q[k] + WtCountW'(latch_valid_i && (latch_bank_i == 1'(k))) -
            WtCountW'(unlatch_valid_i && (unlatch_bank_i == 1'(k))) -
            WtCountW'(release_valid_i && (release_bank_i == 1'(k)));
      end
    end
  end

  assign count_o = count_q;

  // ===========================================================================
  // APB read arbitration
  // ===========================================================================

  // Dispatch reads go first. A read of the register file waits in pend_q for
  // a cycle in which its basis has no dispatch read.
  logic pend_q;
  logic want;
  logic issue;
  logic issue_q;
  logic issue_basis_q;
  logic issue_half_q;
  logic issue_written_q;

  assign want  = apb_read_start_i || pend_q;
  assign issue = want && !disp_re_i[apb_req_i.basis];

  always_ff @(posedge clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      pend_q          <= 1'b0;
      issue_q         <= 1'b0;
      issue_basis_q   <= 1'b0;
      issue_half_q    <= 1'b0;
      issue_written_q <= 1'b0;
    end else begin
      pend_q          <= want && !issue;
      issue_q         <= issue;
      issue_basis_q   <= apb_req_i.basis;
      issue_half_q    <= apb_req_i.half;
      issue_written_q <= written_q[apb_req_i.basis][apb_req_i.bank][req_slot];
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [NumBases-1:0][WtWordW-1:0] ram_rdata;
  logic [ WtWordW-1:0]              write_word;
  logic [RamAddrW-1:0]              write_addr;
  logic [RamAddrW-1:0]              apb_addr;

  assign write_word = {apb_req_i.data[HalfHighW-1:0], stage_q};
  assign write_addr = ram_addr(apb_req_i.bank, req_slot);
  assign apb_addr   = write_addr;

  for (genvar b = 0; b < NumBases; b++) begin : g_basis
    logic                re;
    logic [RamAddrW-1:0] raddr;
    logic                we;

    assign re    = disp_re_i[b] || (issue && (apb_req_i.basis == basis_e'(b)));
    assign raddr = disp_re_i[b] ? ram_addr(disp_addr_i[b].bank, disp_addr_i[b].slot) : apb_addr;
    assign we    = write_high && (apb_req_i.basis == basis_e'(b));

    sbq_ram_1r1w #(
        .Depth(Depth),
        .Width(WtWordW)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (apb_rst_ni),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(ram_rdata[b]),
        .we_i   (we),
        .waddr_i(write_addr),
        .wdata_i(write_word)
    );

    assign disp_rdata_o[b] = ram_rdata[b];
  end

  logic [WtWordW-1:0] read_word;

  assign read_word = issue_written_q ? ram_rdata[issue_basis_q] : '0;
  assign apb_rvalid_o = issue_q;
  assign apb_rdata_o  = issue_half_q ? WordW'(read_word[WtWordW-1:HalfLowW]) :
      read_word[HalfLowW-1:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The resets qualify the assertions only.
  /* verilator lint_off SYNCASYNCNET */

  // State before the first reset is random, and a clock edge can come
  // before it, so checks start once both resets have been seen low.
  bit core_seen;
  bit apb_seen;

  initial core_seen = 1'b0;
  initial apb_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) core_seen <= 1'b1;
  end

  always @(posedge clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) apb_seen <= 1'b1;
  end

  logic checking;
  logic apb_checking;

  assign checking     = rst_ni && apb_rst_ni && core_seen && apb_seen;
  assign apb_checking = apb_rst_ni && apb_seen;

  // Dispatch bursts of one basis, which bound the wait of an APB read
  int unsigned burst_q[NumBases];
  int unsigned wait_q;

  always @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBases; b++) begin
      burst_q[b] <= disp_re_i[b] ? burst_q[b] + 1 : 0;
    end
    wait_q <= (pend_q && !issue) ? wait_q + 1 : 0;
  end

  for (genvar b = 0; b < NumBases; b++) begin : g_checks
    a_burst_bounded :
    assert property (@(posedge clk_i) disable iff (!checking) disp_re_i[b] |-> burst_q[b] < Slots);

    // a dispatch reads the bank of a live experiment only
    a_dispatch_live_bank :
    assert property (@(posedge clk_i) disable iff (!checking)
        disp_re_i[b] |-> count_q[disp_addr_i[b].bank] != '0);

    a_dispatch_slot_range :
    assert property (@(posedge clk_i) disable iff (!checking)
        disp_re_i[b] |-> 32'(disp_addr_i[b].slot) < Slots);
  end

  a_read_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!apb_checking) wait_q <= Slots);

  // one APB read at a time
  a_read_start_idle :
  assert property (@(posedge clk_i) disable iff (!apb_checking)
      apb_read_start_i |-> !pend_q && !issue_q && !apb_req_i.write);

  // no write of either half reaches a latched bank or one latched now
  a_write_free_bank :
  assert property (@(posedge clk_i) disable iff (!checking)
      write_low || write_high |-> count_q[apb_req_i.bank] == '0 && !apb_latched_o);

  a_write_high_held :
  assert property (@(posedge clk_i) disable iff (!apb_checking) write_high |-> stage_valid_q);

  // ingest latches a loaded bank only
  a_latch_loaded :
  assert property (@(posedge clk_i) disable iff (!checking)
      latch_valid_i |-> loaded_q[BasisX][latch_bank_i] && loaded_q[BasisZ][latch_bank_i]);

  for (genvar k = 0; k < NumBanks; k++) begin : g_count_checks
    logic latch;
    logic unlatch;
    logic release_one;

    assign latch       = latch_valid_i && latch_bank_i == 1'(k);
    assign unlatch     = unlatch_valid_i && unlatch_bank_i == 1'(k);
    assign release_one = release_valid_i && release_bank_i == 1'(k);

    a_count_no_underflow :
    assert property (@(posedge clk_i) disable iff (!checking)
        32'(unlatch) + 32'(release_one) <= 32'(count_q[k]) + 32'(latch));

    a_count_bounded :
    assert property (@(posedge clk_i) disable iff (!checking) count_q[k] <= WtCountW'(CountMax));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
