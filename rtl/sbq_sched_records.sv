// =============================================================================
// sbq_sched_records.sv : window records in one RAM per basis
// =============================================================================

`include "sbq_assert.svh"

module sbq_sched_records
  import sbq_pkg::*;
#(
    parameter  sbq_cfg_t    Cfg      = SbqCfgDefault,
    parameter  type         record_t = logic,
    localparam int unsigned Entries  = Cfg.WIN_ENTRIES,
    localparam int unsigned WinW     = Cfg.WIN_W
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // A and F records, one per basis
    input  logic    [     1:0]           write_valid_i,
    input  logic    [     1:0][WinW-1:0] write_win_i,
    input  record_t [     1:0]           write_i,
    // B records in the cycle after their close, one per basis
    input  logic    [     1:0]           late_valid_i,
    input  logic    [     1:0][WinW-1:0] late_win_i,
    input  record_t [     1:0]           late_i,
    // read port, data in the next cycle
    input  logic    [WinW-1:0]           read_win_i,
    input  basis_e                       read_basis_i,
    output record_t                      read_o
);

  localparam int unsigned RecordW = $bits(record_t);

  // ===========================================================================
  // RAMs
  // ===========================================================================

  // An A close brings two records per basis, so the B record is written a
  // cycle later. A B window is read only after its epoch, well after that.
  // Only an F window can take its entry in that cycle, and then the F record
  // is written instead.
  logic   [1:0]              ram_we;
  logic   [1:0][   WinW-1:0] ram_waddr;
  logic   [1:0][RecordW-1:0] ram_wdata;
  logic   [1:0][RecordW-1:0] ram_rdata;
  basis_e                    read_basis_q;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ram_we[b] = write_valid_i[b] || late_valid_i[b];
      if (write_valid_i[b]) begin
        ram_waddr[b] = write_win_i[b];
        ram_wdata[b] = write_i[b];
      end else begin
        ram_waddr[b] = late_win_i[b];
        ram_wdata[b] = late_i[b];
      end
    end
  end

  // Every reader takes its data in the cycle after its read, so the RAMs read
  // in every cycle and the wrapper keeps no read hold.
  for (genvar b = 0; b < 2; b++) begin : g_basis
    sbq_ram_1r1w #(
        .Depth     (Entries),
        .Width     (RecordW),
        .ReadAlways(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (1'b1),
        .raddr_i(read_win_i),
        .rdata_o(ram_rdata[b]),
        .we_i   (ram_we[b]),
        .waddr_i(ram_waddr[b]),
        .wdata_i(ram_wdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_basis_q <= BasisX;
    end else begin
      read_basis_q <= read_basis_i;
    end
  end

  assign read_o = record_t'(ram_rdata[read_basis_q]);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  for (genvar b = 0; b < 2; b++) begin : g_assert
    // a late record gives way only to the F record of its own entry
    a_late_replaced :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      write_valid_i[b] && late_valid_i[b] |-> write_win_i[b] == late_win_i[b]);
  end
`endif

endmodule
