// =============================================================================
// sbq_handoff.sv : A-window crossing masks into B and F slots
// =============================================================================

module sbq_handoff #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    parameter type final_t = logic,
    localparam int unsigned Entries = Cfg.WIN_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Checker
    input logic   final_valid_i,
    // The data mask goes to the frame only.
    /* verilator lint_off UNUSEDSIGNAL */
    input final_t final_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scheduler
    input  logic                                clear_valid_i,
    input  logic                [Cfg.WIN_W-1:0] clear_win_i,
    output logic                [  Entries-1:0] lo_ok_o,
    output logic                [  Entries-1:0] hi_ok_o,
    input  logic                [Cfg.WIN_W-1:0] art_win_i,
    output logic                [  Cfg.VPL-1:0] art_lo_o,
    output logic                [  Cfg.VPL-1:0] art_hi_o,
    output sbq_pkg::win_flags_t                 carry_o
);

  localparam int unsigned WinW = Cfg.WIN_W;
  localparam int unsigned MaskW = Cfg.VPL;

  // ===========================================================================
  // Writes of an A window
  // ===========================================================================

  logic a_window;
  logic write_lo;
  logic write_hi;

  // cross_hi becomes the lower mask of the upper neighbour, and cross_lo the
  // upper mask of the lower neighbour
  assign a_window = final_valid_i && (final_i.info.kind == sbq_pkg::WinA);
  assign write_lo = a_window && final_i.info.hi_target_en;
  assign write_hi = a_window && final_i.info.lo_target_en;

  // ===========================================================================
  // Mask storage
  // ===========================================================================

  logic [MaskW-1:0] art_lo_rdata;
  logic [MaskW-1:0] art_hi_rdata;

  sbq_ram_1r1w #(
      .Depth(Entries),
      .Width(MaskW)
  ) u_art_lo_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (1'b1),
      .raddr_i(art_win_i),
      .rdata_o(art_lo_rdata),
      .we_i   (write_lo),
      .waddr_i(final_i.info.hi_target),
      .wdata_i(final_i.cross_hi)
  );

  sbq_ram_1r1w #(
      .Depth(Entries),
      .Width(MaskW)
  ) u_art_hi_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (1'b1),
      .raddr_i(art_win_i),
      .rdata_o(art_hi_rdata),
      .we_i   (write_hi),
      .waddr_i(final_i.info.lo_target),
      .wdata_i(final_i.cross_lo)
  );

  // ===========================================================================
  // Arrival flags and carried flags
  // ===========================================================================

  logic                [Entries-1:0] lo_ok_q;
  logic                [Entries-1:0] hi_ok_q;
  sbq_pkg::win_flags_t               carry_q [Entries];

  logic                [Entries-1:0] cleared;
  logic                [Entries-1:0] lo_here;
  logic                [Entries-1:0] hi_here;
  // Only flags about the quality of the crossing masks travel to the
  // neighbours. How the A window was run stays with its own section.
  sbq_pkg::win_flags_t               carried;

  always_comb begin
    carried             = '0;
    carried.overflow    = final_i.flags.overflow;
    carried.not_decoded = final_i.flags.not_decoded;
    carried.mismatch    = final_i.flags.mismatch;
  end

  sbq_pkg::win_flags_t carry_d[Entries];

  // A clear and a write of one entry in one cycle keep the write.
  always_comb begin
    for (int unsigned w = 0; w < Entries; w++) begin
      cleared[w] = clear_valid_i && (clear_win_i == WinW'(w));
      lo_here[w] = write_lo && (final_i.info.hi_target == WinW'(w));
      hi_here[w] = write_hi && (final_i.info.lo_target == WinW'(w));
      carry_d[w] = cleared[w] ? '0 : carry_q[w];
      if (lo_here[w] || hi_here[w]) carry_d[w] = carry_d[w] | carried;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_ok_q <= '0;
      hi_ok_q <= '0;
      for (int unsigned w = 0; w < Entries; w++) begin
        carry_q[w] <= '0;
      end
    end else begin
      lo_ok_q <= (lo_ok_q & ~cleared) | lo_here;
      hi_ok_q <= (hi_ok_q & ~cleared) | hi_here;
      for (int unsigned w = 0; w < Entries; w++) begin
        carry_q[w] <= carry_d[w];
      end
    end
  end

  assign lo_ok_o = lo_ok_q;
  assign hi_ok_o = hi_ok_q;

  // ===========================================================================
  // Read port
  // ===========================================================================

  // A mask reads as zero until its A window has written it, because the RAM
  // keeps the mask of an earlier window in the same entry.
  logic                read_lo_ok_q;
  logic                read_hi_ok_q;
  sbq_pkg::win_flags_t read_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_lo_ok_q <= 1'b0;
      read_hi_ok_q <= 1'b0;
      read_carry_q <= '0;
    end else begin
      read_lo_ok_q <= lo_ok_q[art_win_i];
      read_hi_ok_q <= hi_ok_q[art_win_i];
      read_carry_q <= carry_q[art_win_i];
    end
  end

  assign art_lo_o = read_lo_ok_q ? art_lo_rdata : '0;
  assign art_hi_o = read_hi_ok_q ? art_hi_rdata : '0;
  assign carry_o  = read_carry_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The reset qualifies the assertions only.
  /* verilator lint_off SYNCASYNCNET */

  // State before the first reset is random, and a clock edge can come
  // before it, so checks start once the reset has been seen low.
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  logic checking;

  assign checking = rst_ni && reset_seen;

  // entries held by a B or F window, from its clear to its own final result
  logic [Entries-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned w = 0; w < Entries; w++) begin
        if (clear_valid_i && (clear_win_i == WinW'(w))) begin
          held_q[w] <= 1'b1;
        end else if (final_valid_i && (final_i.info.kind != sbq_pkg::WinA) &&
                     (final_i.info.win == WinW'(w))) begin
          held_q[w] <= 1'b0;
        end
      end
    end
  end

  logic lo_target_held;
  logic hi_target_held;

  assign lo_target_held = held_q[final_i.info.lo_target] ||
      (clear_valid_i && (clear_win_i == final_i.info.lo_target));
  assign hi_target_held = held_q[final_i.info.hi_target] ||
      (clear_valid_i && (clear_win_i == final_i.info.hi_target));

  a_lo_mask_once :
  assert property (@(posedge clk_i) disable iff (!checking)
      write_lo |-> hi_target_held &&
      !(lo_ok_q[final_i.info.hi_target] &&
        !(clear_valid_i && clear_win_i == final_i.info.hi_target)));

  a_hi_mask_once :
  assert property (@(posedge clk_i) disable iff (!checking)
      write_hi |-> lo_target_held &&
      !(hi_ok_q[final_i.info.lo_target] &&
        !(clear_valid_i && clear_win_i == final_i.info.lo_target)));

  a_targets_differ :
  assert property (@(posedge clk_i) disable iff (!checking)
      write_lo && write_hi |-> final_i.info.lo_target != final_i.info.hi_target);

  a_target_not_a_window :
  assert property (@(posedge clk_i) disable iff (!checking)
      final_valid_i && final_i.info.kind == sbq_pkg::WinA |->
      !(final_i.info.lo_target_en && final_i.info.lo_target == final_i.info.win) &&
      !(final_i.info.hi_target_en && final_i.info.hi_target == final_i.info.win));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
