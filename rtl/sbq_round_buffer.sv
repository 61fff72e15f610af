// =============================================================================
// sbq_round_buffer.sv : per-basis rings of sparse defect lists
// =============================================================================

`include "sbq_assert.svh"

module sbq_round_buffer #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    parameter type rb_wr_t = logic,
    parameter type rb_range_t = logic,
    parameter type rb_rd_req_t = logic,
    parameter type defect_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Rounds from ingest
    input  logic                    wr_valid_i,
    input  rb_wr_t                  wr_i,
    output logic                    free_o,
    output logic   [Cfg.SLOT_W-1:0] wr_slot_o,

    // Window release
    input logic      rel_valid_i,
    input rb_range_t rel_i,

    // Defect streams, indexed by basis
    input  logic       [1:0] rd_req_valid_i,
    output logic       [1:0] rd_req_ready_o,
    input  rb_rd_req_t [1:0] rd_req_i,
    output logic       [1:0] rd_valid_o,
    input  logic       [1:0] rd_ready_i,
    output defect_t    [1:0] rd_o,

    output logic [Cfg.SLOT_W:0] used_o
);

  localparam int unsigned Slots = Cfg.RING_SLOTS;
  localparam int unsigned SlotW = Cfg.SLOT_W;
  localparam int unsigned SMax = Cfg.S_MAX;
  localparam int unsigned EntryW = sbq_pkg::sbq_clog2(SMax);
  localparam int unsigned CountW = $clog2(SMax + 1);
  localparam int unsigned LayerW = Cfg.LAYER_W;
  localparam int unsigned PlaqW = Cfg.ROW_W + Cfg.COL_W;
  localparam int unsigned RamDepth = Slots << EntryW;
  localparam int unsigned RamAddrW = SlotW + EntryW;
  localparam int unsigned CoverW = 2;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [Slots-1:0] slot_mask_t;

  function automatic slot_t slot_inc(slot_t slot);
    return (32'(slot) == Slots - 1) ? '0 : slot + 1'b1;
  endfunction

  // last slot of a range and whether it wraps past the end of the ring
  function automatic logic [SlotW:0] range_end(slot_t first, logic [LayerW-1:0] count);
    logic [SlotW:0] sum;
    sum = {1'b0, first} + (SlotW + 1)'(count) - 1'b1;
    if (32'(sum) >= Slots) return {1'b1, SlotW'(32'(sum) - Slots)};
    return {1'b0, sum[SlotW-1:0]};
  endfunction

  // slots inside first .. last, wrapping when wrap is set
  function automatic slot_mask_t range_mask(slot_t first, slot_t last, logic wrap);
    slot_mask_t mask;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (wrap) mask[s] = (32'(first) <= s) || (s <= 32'(last));
      else mask[s] = (32'(first) <= s) && (s <= 32'(last));
    end
    return mask;
  endfunction

  // lowest set bit as a one-hot mask
  function automatic slot_mask_t lowest_bit(slot_mask_t mask);
    slot_mask_t seen;
    seen = mask;
    for (int unsigned shift = 1; shift < Slots; shift <<= 1) seen |= seen << shift;
    return mask & ~(seen << 1);
  endfunction

  function automatic slot_t onehot_index(slot_mask_t onehot);
    slot_t      index;
    slot_mask_t select;
    for (int unsigned bit_pos = 0; bit_pos < SlotW; bit_pos++) begin
      for (int unsigned s = 0; s < Slots; s++) select[s] = onehot[s] & s[bit_pos];
      index[bit_pos] = |select;
    end
    return index;
  endfunction

  // ===========================================================================
  // Ring pointers
  // ===========================================================================

  slot_t              head_q;
  slot_t              tail_q;
  logic  [   SlotW:0] used_q;
  logic               free_q;
  logic  [CountW-1:0] fill_q    [2];
  logic  [CountW-1:0] count_q   [2] [Slots];
  logic  [CoverW-1:0] cover_q   [2] [Slots];
  logic               close;
  logic               tail_free;
  logic               advance;
  logic  [   SlotW:0] used_d;
  logic  [       1:0] append;

  assign close = wr_valid_i && wr_i.close;
  assign append[0] = wr_valid_i && !wr_i.close && wr_i.basis == sbq_pkg::BasisX;
  assign append[1] = wr_valid_i && !wr_i.close && wr_i.basis == sbq_pkg::BasisZ;

  // the tail passes one free slot per cycle
  assign tail_free = cover_q[0][tail_q] == '0 && cover_q[1][tail_q] == '0;
  assign advance = used_q != '0 && tail_free;
  assign used_d = used_q + (SlotW + 1)'(close) - (SlotW + 1)'(advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
      free_q <= 1'b1;
      fill_q <= '{default: '0};
    end else begin
      if (close) head_q <= slot_inc(head_q);
      if (advance) tail_q <= slot_inc(tail_q);
      used_q <= used_d;
      free_q <= 32'(used_d) < Slots;
      for (int unsigned b = 0; b < 2; b++) begin
        if (close) fill_q[b] <= '0;
        else if (append[b]) fill_q[b] <= fill_q[b] + 1'b1;
      end
    end
  end

  assign free_o = free_q;
  assign wr_slot_o = head_q;
  assign used_o = used_q;

  // ===========================================================================
  // Release
  // ===========================================================================

  logic                      rel_q;
  sbq_pkg::basis_e           rel_basis_q;
  slot_t                     rel_first_q;
  slot_t                     rel_last_q;
  logic                      rel_wrap_q;
  slot_mask_t                rel_hit;
  logic            [SlotW:0] rel_end;

  assign rel_end = range_end(rel_i.first, rel_i.count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_q <= 1'b0;
      rel_basis_q <= sbq_pkg::BasisX;
      rel_first_q <= '0;
      rel_last_q <= '0;
      rel_wrap_q <= 1'b0;
    end else begin
      rel_q <= rel_valid_i;
      if (rel_valid_i) begin
        rel_basis_q <= rel_i.basis;
        rel_first_q <= rel_i.first;
        rel_last_q  <= rel_end[SlotW-1:0];
        rel_wrap_q  <= rel_end[SlotW];
      end
    end
  end

  assign rel_hit = rel_q ? range_mask(rel_first_q, rel_last_q, rel_wrap_q) : '0;

  // ===========================================================================
  // Slot state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '{default: '{default: '0}};
      cover_q <= '{default: '{default: '0}};
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (close && 32'(head_q) == s) begin
          count_q[0][s] <= fill_q[0];
          count_q[1][s] <= fill_q[1];
          cover_q[0][s] <= wr_i.covers_x;
          cover_q[1][s] <= wr_i.covers_z;
        end else if (rel_hit[s]) begin
          cover_q[rel_basis_q][s] <= cover_q[rel_basis_q][s] - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Defect lists and read ports
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
`endif

  for (genvar b = 0; b < 2; b++) begin : g_basis
    // slot pick
    logic                       busy_q;
    logic                       build_q;
    logic                       pick_q;
    slot_t                      first_q;
    slot_t                      last_q;
    logic                       wrap_q;
    logic       [      SlotW:0] req_end;
    slot_mask_t                 pend_hi_q;
    slot_mask_t                 pend_lo_q;
    slot_mask_t                 nonempty;
    slot_mask_t                 upper;
    logic                       pick_upper;
    slot_mask_t                 pick_hi;
    slot_mask_t                 pick_lo;
    slot_t                      pick_slot;
    logic                       pick_any;
    logic                       pick_go;
    // slot stage
    logic                       slot_valid_q;
    logic                       slot_end_q;
    slot_t                      slot_q;
    logic                       slot_go;
    // entry issue
    logic                       issue_valid_q;
    logic                       issue_end_q;
    slot_t                      issue_slot_q;
    logic       [   CountW-1:0] issue_k_q;
    logic       [   CountW-1:0] issue_count_q;
    logic       [   LayerW-1:0] issue_layer_q;
    logic                       issue_last_k;
    logic                       issue_free;
    logic                       issue_go;
    logic       [   LayerW-1:0] slot_layer;
    // read data
    logic                       read_q;
    logic                       read_end_q;
    logic       [   LayerW-1:0] read_layer_q;
    logic       [    PlaqW-1:0] ram_rdata;
    defect_t                    beat;
    logic       [OutCountW-1:0] out_count;
    logic                       out_push_ready;
    logic                       end_done;
    logic                       ram_re;
    logic       [ RamAddrW-1:0] ram_raddr;

    sbq_ram_1r1w #(
        .Depth(RamDepth),
        .Width(PlaqW)
    ) u_list (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (ram_re),
        .raddr_i(ram_raddr),
        .rdata_o(ram_rdata),
        .we_i   (append[b]),
        .waddr_i({head_q, fill_q[b][EntryW-1:0]}),
        .wdata_i(wr_i.plaq)
    );

    // ---- request --------------------------------------------------------------

    assign rd_req_ready_o[b] = !busy_q;
    assign req_end = range_end(rd_req_i[b].first, rd_req_i[b].count);
    assign end_done = rd_valid_o[b] && rd_ready_i[b] && rd_o[b].last;

    for (genvar s = 0; s < Slots; s++) begin : g_slot
      assign nonempty[s] = count_q[b][s] != '0;
      assign upper[s] = 32'(first_q) <= s;
    end

    // Pending slots are split at the first slot, so the lowest set bit of the
    // upper half and then of the lower half gives the window order.
    assign pick_upper = pend_hi_q != '0;
    assign pick_any = pick_upper || pend_lo_q != '0;
    assign pick_hi = lowest_bit(pend_hi_q);
    assign pick_lo = lowest_bit(pend_lo_q);
    assign pick_slot = pick_upper ? onehot_index(pick_hi) : onehot_index(pick_lo);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q    <= 1'b0;
        build_q   <= 1'b0;
        pick_q    <= 1'b0;
        first_q   <= '0;
        last_q    <= '0;
        wrap_q    <= 1'b0;
        pend_hi_q <= '0;
        pend_lo_q <= '0;
      end else begin
        if (rd_req_valid_i[b] && !busy_q) begin
          busy_q  <= 1'b1;
          build_q <= 1'b1;
          first_q <= rd_req_i[b].first;
          last_q  <= req_end[SlotW-1:0];
          wrap_q  <= req_end[SlotW];
        end else if (end_done) begin
          busy_q <= 1'b0;
        end

        if (build_q) begin
          build_q   <= 1'b0;
          pick_q    <= 1'b1;
          pend_hi_q <= range_mask(first_q, last_q, wrap_q) & nonempty & upper;
          pend_lo_q <= range_mask(first_q, last_q, wrap_q) & nonempty & ~upper;
        end else if (pick_go) begin
          if (!pick_any) pick_q <= 1'b0;
          if (pick_upper) pend_hi_q <= pend_hi_q & ~pick_hi;
          else pend_lo_q <= pend_lo_q & ~pick_lo;
        end
      end
    end

    // ---- slot stage: one token per nonempty slot, then an end token ----------

    assign issue_free = !issue_valid_q || (issue_go && (issue_end_q || issue_last_k));
    assign slot_go = slot_valid_q && issue_free;
    assign pick_go = pick_q && (!slot_valid_q || slot_go);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q <= 1'b0;
        slot_end_q   <= 1'b0;
        slot_q       <= '0;
      end else begin
        if (pick_go) begin
          slot_valid_q <= 1'b1;
          slot_end_q   <= !pick_any;
          slot_q       <= pick_slot;
        end else if (slot_go) begin
          slot_valid_q <= 1'b0;
        end
      end
    end

    // window layer of a slot, with wrap
    always_comb begin
      if (slot_q >= first_q) slot_layer = LayerW'(slot_q - first_q);
      else slot_layer = LayerW'(32'(slot_q) + Slots - 32'(first_q));
    end

    // ---- entry issue ----------------------------------------------------------

    // A read is issued only when the output FIFO has a place for it, counting
    // the read still in flight. Three places keep one beat per cycle.
    assign issue_go = issue_valid_q && 32'(out_count) + 32'(read_q) < OutDepth;
    assign issue_last_k = issue_k_q == issue_count_q - 1'b1;
    assign ram_re = issue_go && !issue_end_q;
    assign ram_raddr = {issue_slot_q, issue_k_q[EntryW-1:0]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issue_valid_q <= 1'b0;
        issue_end_q   <= 1'b0;
        issue_slot_q  <= '0;
        issue_k_q     <= '0;
        issue_count_q <= '0;
        issue_layer_q <= '0;
      end else begin
        if (slot_go) begin
          issue_valid_q <= 1'b1;
          issue_end_q   <= slot_end_q;
          issue_slot_q  <= slot_q;
          issue_k_q     <= '0;
          issue_count_q <= count_q[b][slot_q];
          issue_layer_q <= slot_layer;
        end else if (issue_go) begin
          if (issue_end_q || issue_last_k) issue_valid_q <= 1'b0;
          else issue_k_q <= issue_k_q + 1'b1;
        end
      end
    end

    // ---- read data into the output FIFO ---------------------------------------

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q       <= 1'b0;
        read_end_q   <= 1'b0;
        read_layer_q <= '0;
      end else begin
        read_q <= issue_go;
        if (issue_go) begin
          read_end_q   <= issue_end_q;
          read_layer_q <= issue_layer_q;
        end
      end
    end

    always_comb begin
      beat = '0;
      beat.last = read_end_q;
      if (!read_end_q) begin
        beat.layer = read_layer_q;
        beat.plaq  = ram_rdata;
      end
    end

    sbq_fifo #(
        .Depth (OutDepth),
        .data_t(defect_t)
    ) u_out (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(read_q),
        .push_ready_o(out_push_ready),
        .push_data_i (beat),
        .pop_valid_o (rd_valid_o[b]),
        .pop_ready_i (rd_ready_i[b]),
        .pop_data_o  (rd_o[b]),
        .count_o     (out_count)
    );

`ifndef SYNTHESIS
    // ---- per-port assertions ----------------------------------------------------
    // The disable of an assertion is sampled on the clock in simulation
    /* verilator lint_off SYNCASYNCNET */

    request_stable :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
        rd_req_valid_i[b] && !rd_req_ready_o[b] |=> rd_req_valid_i[b] && $stable(
        rd_req_i[b]
    ));

    beat_stable :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
        rd_valid_o[b] && !rd_ready_i[b] |=> rd_valid_o[b] && $stable(
        rd_o[b]
    ));

    request_basis :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
        rd_req_valid_i[b] && rd_req_ready_o[b] |-> rd_req_i[b].basis == sbq_pkg::basis_e'(b));

    request_count :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
        rd_req_valid_i[b] && rd_req_ready_o[b] |->
        rd_req_i[b].count != '0 && 32'(rd_req_i[b].count) <= Slots &&
        32'(rd_req_i[b].first) < Slots);

    out_room :
    assert property (@(posedge clk_i) disable iff (!sbq_checking) read_q |-> out_push_ready);

    issue_nonempty :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
        issue_valid_q && !issue_end_q |-> issue_count_q != '0);

    slot_full :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
                     append[b] |-> 32'(fill_q[b]) < SMax);
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The disable of an assertion is sampled on the clock in simulation
  /* verilator lint_off SYNCASYNCNET */
  slot_mask_t             in_use;
  logic       [PlaqW-1:0] last_plaq_q [2];
  logic       [      1:0] have_last_q;

  // slots from the tail up to the head, the head itself not yet closed
  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      if (32'(tail_q) <= s) in_use[s] = s - 32'(tail_q) < 32'(used_q);
      else in_use[s] = s + Slots - 32'(tail_q) < 32'(used_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_last_q <= '0;
      last_plaq_q <= '{default: '0};
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (close) begin
          have_last_q[b] <= 1'b0;
        end else if (append[b]) begin
          have_last_q[b] <= 1'b1;
          last_plaq_q[b] <= wr_i.plaq;
        end
      end
    end
  end

  write_not_full :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) wr_valid_i |-> 32'(used_q) < Slots);

  write_ascending :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
      wr_valid_i && !wr_i.close && have_last_q[wr_i.basis] |->
      PlaqW'(wr_i.plaq) > last_plaq_q[wr_i.basis]);

  for (genvar b = 0; b < 2; b++) begin : g_read_assert
    logic [SlotW:0] read_end;

    assign read_end = range_end(rd_req_i[b].first, rd_req_i[b].count);

    read_in_use :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
        rd_req_valid_i[b] && rd_req_ready_o[b] |->
        (range_mask(
        rd_req_i[b].first, read_end[SlotW-1:0], read_end[SlotW]
    ) & ~in_use) == '0);
  end

  release_count :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
      rel_valid_i |-> rel_i.count != '0 && 32'(rel_i.count) <= Slots &&
      32'(rel_i.first) < Slots);

  release_in_use :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) (rel_hit & ~in_use) == '0);

  for (genvar s = 0; s < Slots; s++) begin : g_slot_assert
    release_no_underflow :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
        rel_hit[s] |-> cover_q[rel_basis_q][s] != '0);
  end

  used_in_range :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) 32'(used_q) <= Slots);

  head_after_tail :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
      32'(head_q) == (32'(tail_q) + 32'(used_q) >= Slots ?
      32'(tail_q) + 32'(used_q) - Slots : 32'(tail_q) + 32'(used_q)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
