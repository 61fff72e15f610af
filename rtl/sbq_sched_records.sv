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
    // records written in this cycle, one per basis
    input  logic    [     1:0]           write_valid_i,
    input  logic    [     1:0][WinW-1:0] write_win_i,
    input  record_t [     1:0]           write_i,
    // records written in the next cycle, one per basis
    input  logic    [     1:0]           defer_valid_i,
    input  logic    [     1:0][WinW-1:0] defer_win_i,
    input  record_t [     1:0]           defer_i,
    // read port, data in the next cycle
    input  logic                         read_valid_i,
    input  logic    [WinW-1:0]           read_win_i,
    input  basis_e                       read_basis_i,
    output record_t                      read_o
);

  localparam int unsigned RecordW = $bits(record_t);

  // ===========================================================================
  // Deferred writes
  // ===========================================================================

  // An A close brings two records per basis. The B window's record waits a
  // cycle, which is safe because a B window is read only after its epoch.
  // Only an F window can take its entry in that cycle, and then the F record
  // replaces it.
  logic    [1:0]           defer_valid_q;
  logic    [1:0][WinW-1:0] defer_win_q;
  record_t [1:0]           defer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_valid_q <= '0;
    end else begin
      defer_valid_q <= defer_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < 2; b++) begin
      if (defer_valid_i[b]) begin
        defer_win_q[b] <= defer_win_i[b];
        defer_q[b]     <= defer_i[b];
      end
    end
  end

  // ===========================================================================
  // RAMs
  // ===========================================================================

  basis_e                    read_basis_q;
  logic   [1:0]              ram_we;
  logic   [1:0][   WinW-1:0] ram_waddr;
  logic   [1:0][RecordW-1:0] ram_wdata;
  logic   [1:0][RecordW-1:0] ram_rdata;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ram_we[b] = write_valid_i[b] || defer_valid_q[b];
      if (write_valid_i[b]) begin
        ram_waddr[b] = write_win_i[b];
        ram_wdata[b] = write_i[b];
      end else begin
        ram_waddr[b] = defer_win_q[b];
        ram_wdata[b] = defer_q[b];
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_basis
    sbq_ram_1r1w #(
        .Depth(Entries),
        .Width(RecordW)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (read_valid_i),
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
    end else if (read_valid_i) begin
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
    // a deferred record gives way only to the F record of its own entry
    a_defer_replaced :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      write_valid_i[b] && defer_valid_q[b] |-> write_win_i[b] == defer_win_q[b]);

    // no record is read before it is written
    a_read_written :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      read_valid_i && read_basis_i == basis_e'(b) && defer_valid_q[b] |->
        read_win_i != defer_win_q[b]);

    a_write_pair :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
      write_valid_i[b] && defer_valid_i[b] |-> write_win_i[b] != defer_win_i[b]);
  end
`endif

endmodule
