// =============================================================================
// sbq_fifo.sv : synchronous FIFO with registered flags
// =============================================================================

`include "sbq_assert.svh"

module sbq_fifo #(
    parameter  int unsigned Depth  = 4,
    parameter  type         data_t = logic,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic  push_valid_i,
    output logic  push_ready_o,
    input  data_t push_data_i,

    output logic  pop_valid_o,
    input  logic  pop_ready_i,
    output data_t pop_data_o,

    output logic [CountW-1:0] count_o
);

  localparam int unsigned DataW = $bits(data_t);
  localparam int unsigned PtrW = sbq_pkg::sbq_clog2(Depth);
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseRam = Depth * DataW > FlopMaxBits;

  logic              push;
  logic              pop;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              full_q;

  function automatic logic [PtrW-1:0] ptr_inc(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  // A push in a flush cycle is kept: ready is a registered flag, so the
  // pusher already saw it accepted.
  assign push = push_valid_i && !full_q;
  assign pop  = pop_valid_o && pop_ready_i;

  always_comb begin
    if (flush_i) count_d = CountW'(push);
    else count_d = count_q + CountW'(push) - CountW'(pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      full_q  <= 1'b0;
    end else begin
      count_q <= count_d;
      full_q  <= 32'(count_d) == Depth;
    end
  end

  assign push_ready_o = !full_q;
  assign count_o = count_q;

  // ===========================================================================
  // Storage
  // ===========================================================================

  if (!UseRam) begin : g_flops
    data_t            mem_q   [Depth];
    logic  [PtrW-1:0] wptr_q;
    logic  [PtrW-1:0] rptr_q;
    logic             empty_q;

    always_ff @(posedge clk_i) begin
      if (push) mem_q[wptr_q] <= push_data_i;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wptr_q  <= '0;
        rptr_q  <= '0;
        empty_q <= 1'b1;
      end else begin
        if (push) wptr_q <= ptr_inc(wptr_q);
        if (flush_i) rptr_q <= wptr_q;
        else if (pop) rptr_q <= ptr_inc(rptr_q);
        empty_q <= count_d == '0;
      end
    end

    assign pop_valid_o = !empty_q;
    assign pop_data_o  = mem_q[rptr_q];

  end else begin : g_ram
    // Bulk in the RAM, head in a three-word prefetch buffer. Three words let
    // a read be issued every cycle without looking at pop_ready_i.
    localparam int unsigned OutDepth = 3;

    logic  [  PtrW-1:0] ram_wptr_q;
    logic  [  PtrW-1:0] ram_rptr_q;
    logic  [CountW-1:0] ram_count_q;
    logic               ram_write;
    logic               ram_read;
    logic               read_q;
    data_t              ram_rdata;
    logic               bypass;
    logic               out_push;
    data_t              out_data;
    data_t              out_q       [OutDepth];
    logic  [       1:0] out_wptr_q;
    logic  [       1:0] out_rptr_q;
    logic  [       1:0] out_count_q;

    function automatic logic [1:0] out_inc(logic [1:0] ptr);
      return (ptr == 2'(OutDepth - 1)) ? 2'd0 : ptr + 2'd1;
    endfunction

    assign bypass    = push && ram_count_q == '0 && !read_q && 32'(out_count_q) < OutDepth;
    assign ram_write = push && !bypass;
    assign ram_read  = !flush_i && ram_count_q != '0 && 32'(out_count_q) + 32'(read_q) < OutDepth;
    assign out_push  = !flush_i && (read_q || bypass);
    assign out_data  = (read_q && !flush_i) ? ram_rdata : push_data_i;

    sbq_ram_1r1w #(
        .Depth(Depth),
        .Width(DataW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (ram_read),
        .raddr_i(ram_rptr_q),
        .rdata_o(ram_rdata),
        .we_i   (ram_write),
        .waddr_i(ram_wptr_q),
        .wdata_i(push_data_i)
    );

    always_ff @(posedge clk_i) begin
      if (out_push || (flush_i && push)) out_q[out_wptr_q] <= out_data;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_wptr_q  <= '0;
        ram_rptr_q  <= '0;
        ram_count_q <= '0;
        read_q      <= 1'b0;
        out_wptr_q  <= '0;
        out_rptr_q  <= '0;
        out_count_q <= '0;
      end else if (flush_i) begin
        // a push in the flush cycle becomes the only word, in the buffer
        ram_rptr_q  <= ram_wptr_q;
        ram_count_q <= '0;
        read_q      <= 1'b0;
        out_rptr_q  <= out_wptr_q;
        out_wptr_q  <= push ? out_inc(out_wptr_q) : out_wptr_q;
        out_count_q <= 2'(push);
      end else begin
        if (ram_write) ram_wptr_q <= ptr_inc(ram_wptr_q);
        if (ram_read) ram_rptr_q <= ptr_inc(ram_rptr_q);
        ram_count_q <= ram_count_q + CountW'(ram_write) - CountW'(ram_read);
        read_q      <= ram_read;
        if (out_push) out_wptr_q <= out_inc(out_wptr_q);
        if (pop) out_rptr_q <= out_inc(out_rptr_q);
        out_count_q <= out_count_q + 2'(out_push) - 2'(pop);
      end
    end

    assign pop_valid_o = out_count_q != '0;
    assign pop_data_o  = out_q[out_rptr_q];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  // The disable of an assertion is sampled on the clock in simulation
  /* verilator lint_off SYNCASYNCNET */
  push_not_full :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) push |-> 32'(count_q) < Depth);

  pop_not_empty :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) pop |-> count_q != '0);

  count_in_range :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) 32'(count_q) <= Depth);

  full_flag :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) full_q == (32'(count_q) == Depth));

  pop_valid_implies_count :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) pop_valid_o |-> count_q != '0);

  pop_stable :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
      pop_valid_o && !pop_ready_i && !flush_i |=> pop_valid_o && $stable(
      pop_data_o
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
