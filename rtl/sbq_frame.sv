// =============================================================================
// sbq_frame.sv : Pauli frame, logical flips and record sections
// =============================================================================

`include "sbq_assert.svh"

module sbq_frame #(
    parameter sbq_pkg::sbq_cfg_t Cfg     = sbq_pkg::SbqCfgDefault,
    parameter type               final_t = logic,
    parameter type               epoch_t = logic,
    parameter int unsigned       BeatW   = Cfg.BEAT_W
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // epochs as they are reserved
    input  logic                        reserve_valid_i,
    // only the entry, its release cycle and its section count are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  epoch_t                      reserve_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // final window results, taken in every cycle
    input  logic                        final_valid_i,
    // only the section fields are stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  final_t                      final_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // record body toward the release timer
    output logic                        body_valid_o,
    output logic   [     Cfg.REL_W-1:0] body_rel_o,
    output logic   [         BeatW-1:0] body_beat_o,
    output logic   [sbq_pkg::DataW-1:0] body_data_o,
    output logic                        done_valid_o,
    output logic   [     Cfg.REL_W-1:0] done_rel_o,
    output logic   [               1:0] done_flip_o,
    // frame parity per basis, for status
    output logic   [               1:0] frame_parity_o
);

  import sbq_pkg::*;

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Entries = Cfg.REL_ENTRIES;
  localparam int unsigned RelW = Cfg.REL_W;
  localparam int unsigned DMax = Cfg.D_MAX;
  localparam int unsigned Half = Cfg.HALF;
  localparam int unsigned Vpl = Cfg.VPL;
  // A row of at most D_MAX bits joins a part beat of at most DataW - 1 bits.
  localparam int unsigned AccW = DataW + DMax;
  localparam int unsigned FillW = $clog2(AccW + 1);
  localparam int unsigned RowW = $clog2(DMax + 2);
  localparam int unsigned Sections = 4;
  localparam int unsigned SectionW = 2;
  localparam int unsigned Slots = Entries * Sections;
  localparam int unsigned SlotW = $clog2(Slots);

  // ===========================================================================
  // Types
  // ===========================================================================

  // fields of a final result that its record section holds
  typedef struct packed {
    win_kind_e              kind;
    basis_e                 basis;
    logic [RoundW-1:0]      first_round;
    logic [RoundW-1:0]      last_round;
    logic [DistW-1:0]       d;
    logic [BudgetW-1:0]     limit;
    win_flags_t             flags;
    logic [Cfg.DQ_BITS-1:0] data_mask;
    logic [Vpl-1:0]         cross_lo;
    logic [Vpl-1:0]         cross_hi;
  } section_t;

  localparam int unsigned SlotBits = $bits(section_t);

  // ===========================================================================
  // Section layout
  // ===========================================================================

  function automatic logic [BeatW-1:0] mask_beats(logic [DistW-1:0] d);
    return BeatW'(record_mask_beats(d));
  endfunction

  function automatic logic [BeatW-1:0] cross_beats(logic [DistW-1:0] d);
    return BeatW'(record_cross_beats(d));
  endfunction

  // first beat of a section within its record
  function automatic logic [BeatW-1:0] section_base(logic [DistW-1:0] d, logic [1:0] section,
                                                    logic [2:0] sections);
    logic [BeatW-1:0] b_section;
    logic [BeatW-1:0] a_section;
    b_section = BeatW'(1) + mask_beats(d);
    a_section = b_section + BeatW'(2) * cross_beats(d);
    unique case (section)
      2'd0: return BeatW'(2);
      2'd1: return BeatW'(2) + b_section;
      2'd2: return (sections == 3'd4) ? BeatW'(2) + BeatW'(2) * b_section : BeatW'(2);
      default: begin
        return (sections == 3'd4) ? BeatW'(2) + BeatW'(2) * b_section + a_section
                                  : BeatW'(2) + a_section;
      end
    endcase
  endfunction

  // ===========================================================================
  // Epoch table
  // ===========================================================================

  logic     [ Entries-1:0][         2:0] expect_q;
  logic     [ Entries-1:0][         2:0] seen_q;
  logic     [ Entries-1:0][         1:0] flip_q;
  logic     [ Entries-1:0][  CycleW-1:0] due_q;
  // earlier_q[a][b]: entry a is released before entry b
  logic     [ Entries-1:0][ Entries-1:0] earlier_q;
  logic     [ Entries-1:0][Sections-1:0] waiting_q;

  // ===========================================================================
  // Section slots
  // ===========================================================================

  // Every section has a slot of its own, addressed by release entry and
  // section index, so a final result never waits.
  section_t                              slot_wdata;
  logic     [   SlotW-1:0]               slot_waddr;
  logic                                  slot_re;
  logic     [   SlotW-1:0]               slot_raddr;
  logic     [SlotBits-1:0]               slot_rdata;

  always_comb begin
    slot_wdata             = '0;
    slot_wdata.kind        = final_i.info.kind;
    slot_wdata.basis       = final_i.info.basis;
    slot_wdata.first_round = final_i.info.first_round;
    slot_wdata.last_round  = final_i.info.last_round;
    slot_wdata.d           = final_i.info.d;
    slot_wdata.limit       = final_i.info.limit;
    slot_wdata.flags       = final_i.flags;
    slot_wdata.data_mask   = final_i.data_mask;
    slot_wdata.cross_lo    = final_i.cross_lo;
    slot_wdata.cross_hi    = final_i.cross_hi;
  end

  assign slot_waddr = {final_i.info.rel, final_i.info.section};

  sbq_ram_1r1w #(
      .Depth(Slots),
      .Width(SlotBits)
  ) u_slots (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (slot_re),
      .raddr_i(slot_raddr),
      .rdata_o(slot_rdata),
      .we_i   (final_valid_i),
      .waddr_i(slot_waddr),
      .wdata_i(slot_wdata)
  );

  // ===========================================================================
  // Release order
  // ===========================================================================

  // The waiting section of the entry released first goes next, so a section
  // waits only for sections of records due no later than its own.
  logic [ Entries-1:0] candidate;
  logic [ Entries-1:0] blocked;
  logic [ Entries-1:0] first_due;
  logic                pick_any;
  logic [    RelW-1:0] pick_rel;
  logic [SectionW-1:0] pick_section;

  always_comb begin
    for (int e = 0; e < Entries; e++) candidate[e] = waiting_q[e] != '0;
    for (int e = 0; e < Entries; e++) begin
      blocked[e] = 1'b0;
      for (int j = 0; j < Entries; j++) begin
        if (candidate[j] && earlier_q[j][e]) blocked[e] = 1'b1;
      end
      first_due[e] = candidate[e] && !blocked[e];
    end
  end

  always_comb begin
    pick_rel = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (first_due[e]) pick_rel = RelW'(e);
    end
    pick_section = '0;
    for (int k = Sections - 1; k >= 0; k--) begin
      if (waiting_q[pick_rel][k]) pick_section = SectionW'(k);
    end
  end

  // ===========================================================================
  // Section packer
  // ===========================================================================

  typedef enum logic [2:0] {
    PackIdle,
    PackLoad,
    PackHeader,
    PackData,
    PackCrossLo,
    PackCrossHi,
    PackDone
  } pack_state_e;

  pack_state_e                state_q;
  section_t                   work_q;
  logic        [    RelW-1:0] work_rel_q;
  logic        [SectionW-1:0] work_section_q;
  logic        [   BeatW-1:0] beat_q;
  logic        [    RowW-1:0] row_q;
  logic        [    AccW-1:0] acc_q;
  logic        [   FillW-1:0] fill_q;

  logic        [    DMax-1:0] row_bits;
  logic        [   FillW-1:0] row_len;
  logic                       row_valid;
  logic        [     Vpl-1:0] cross_vec;
  logic        [    Half-1:0] cross_row;
  logic        [   FillW-1:0] cross_len;
  logic        [    AccW-1:0] acc_next;
  logic        [   FillW-1:0] fill_next;
  logic                       stage_end;

  assign pick_any   = state_q == PackIdle && candidate != '0;
  assign slot_re    = pick_any;
  assign slot_raddr = {pick_rel, pick_section};

  // data-mask row r of the D_MAX grid
  always_comb begin
    row_bits = '0;
    for (int c = 0; c < DMax; c++) begin
      if (c < int'(work_q.d) && row_q < RowW'(DMax)) begin
        row_bits[c] = work_q.data_mask[int'(row_q)*DMax+c];
      end
    end
  end

  // plaquettes of row i of the window's basis, from their half-column range
  always_comb begin
    logic [DistW-1:0] low;
    logic [DistW-1:0] count;
    logic             basis_z;
    basis_z   = work_q.basis == BasisZ;
    cross_vec = (state_q == PackCrossLo) ? work_q.cross_lo : work_q.cross_hi;
    if (basis_z) begin
      low   = '0;
      count = (row_q == '0 || row_q == RowW'(work_q.d)) ? '0 : (work_q.d + DistW'(1)) >> 1;
    end else begin
      if (row_q == '0) low = DistW'(1);
      else if (row_q == RowW'(work_q.d) || row_q[0]) low = '0;
      else low = DistW'(1);
      count = (work_q.d - DistW'(1)) >> 1;
    end
    cross_row = '0;
    for (int k = 0; k < Half; k++) begin
      if (k < int'(count)) cross_row[k] = cross_vec[int'(row_q)*Half+int'(low)+k];
    end
    cross_len = FillW'(count);
  end

  always_comb begin
    row_valid = 1'b0;
    row_len   = '0;
    acc_next  = acc_q;
    if (state_q == PackData) begin
      row_valid = row_q < RowW'(work_q.d);
      row_len   = FillW'(work_q.d);
      if (row_valid) acc_next = acc_q | (AccW'(row_bits) << fill_q);
    end else if (state_q == PackCrossLo || state_q == PackCrossHi) begin
      row_valid = row_q <= RowW'(work_q.d);
      row_len   = cross_len;
      if (row_valid) acc_next = acc_q | (AccW'(cross_row) << fill_q);
    end
    fill_next = fill_q + (row_valid ? row_len : '0);
    stage_end = !row_valid;
  end

  // The formatting functions read only the fields they place.
  /* verilator lint_off UNUSEDSIGNAL */

  // logical support: column 0 for X, row 0 for Z
  function automatic logic support_parity(section_t section);
    logic parity;
    parity = 1'b0;
    for (int k = 0; k < DMax; k++) begin
      if (k < int'(section.d)) begin
        if (section.basis == BasisX) parity ^= section.data_mask[k*DMax];
        else parity ^= section.data_mask[k];
      end
    end
    return parity;
  endfunction

  function automatic logic [DataW-1:0] section_header(section_t section);
    logic [DataW-1:0] beat;
    beat        = '0;
    beat[1:0]   = section.kind;
    beat[2]     = section.basis;
    beat[17:3]  = section.first_round;
    beat[32:18] = section.last_round;
    beat[33]    = section.flags.overflow;
    beat[34]    = section.flags.not_decoded;
    beat[35]    = section.flags.duplicated;
    beat[36]    = section.flags.voted;
    beat[37]    = section.flags.mismatch;
    beat[38]    = section.flags.aborted;
    beat[54:39] = section.limit;
    return beat;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [BeatW-1:0] header_beat;

  assign header_beat = section_base(work_q.d, work_section_q, expect_q[work_rel_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= PackIdle;
      work_q         <= '0;
      work_rel_q     <= '0;
      work_section_q <= '0;
      beat_q         <= '0;
      row_q          <= '0;
      acc_q          <= '0;
      fill_q         <= '0;
      body_valid_o   <= 1'b0;
      body_rel_o     <= '0;
      body_beat_o    <= '0;
      body_data_o    <= '0;
    end else begin
      body_valid_o <= 1'b0;
      unique case (state_q)
        PackIdle: begin
          if (pick_any) begin
            work_rel_q     <= pick_rel;
            work_section_q <= pick_section;
            state_q        <= PackLoad;
          end
        end

        PackLoad: begin
          work_q  <= section_t'(slot_rdata);
          state_q <= PackHeader;
        end

        PackHeader: begin
          body_valid_o <= 1'b1;
          body_rel_o   <= work_rel_q;
          body_beat_o  <= header_beat;
          body_data_o  <= section_header(work_q);
          beat_q       <= header_beat + BeatW'(1);
          row_q        <= '0;
          acc_q        <= '0;
          fill_q       <= '0;
          state_q      <= PackData;
        end

        PackData, PackCrossLo, PackCrossHi: begin
          if (fill_next >= FillW'(DataW) || (stage_end && fill_q != '0)) begin
            body_valid_o <= 1'b1;
            body_rel_o   <= work_rel_q;
            body_beat_o  <= beat_q;
            body_data_o  <= acc_next[DataW-1:0];
            beat_q       <= beat_q + BeatW'(1);
            acc_q        <= acc_next >> DataW;
            fill_q       <= (fill_next >= FillW'(DataW)) ? fill_next - FillW'(DataW) : '0;
          end else begin
            acc_q  <= acc_next;
            fill_q <= fill_next;
          end
          if (row_valid) begin
            row_q <= row_q + RowW'(1);
          end else if (fill_q == '0 || fill_next < FillW'(DataW)) begin
            // the stage ends once its last partial beat has been written
            row_q  <= '0;
            acc_q  <= '0;
            fill_q <= '0;
            if (state_q == PackData && work_q.kind == WinA) state_q <= PackCrossLo;
            else if (state_q == PackCrossLo) state_q <= PackCrossHi;
            else state_q <= PackDone;
          end
        end

        PackDone: begin
          state_q <= PackIdle;
        end

        default: state_q <= PackIdle;
      endcase
    end
  end

  // ===========================================================================
  // Epoch completion
  // ===========================================================================

  logic       complete;
  logic       flip_bit;
  logic [1:0] flip_next;

  assign flip_bit = support_parity(work_q);
  assign flip_next = flip_q[work_rel_q] ^ (work_q.basis == BasisX ? {1'b0, flip_bit}
                                                                    : {flip_bit, 1'b0});
  assign complete = (state_q == PackDone) && (seen_q[work_rel_q] + 3'd1 == expect_q[work_rel_q]);

  // release order of a new entry against every other one
  logic [Entries-1:0] reserve_first;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      reserve_first[e] = reserve_i.release_cycle - due_q[e] >= CycleW'(1) << (CycleW - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q     <= '0;
      seen_q       <= '0;
      flip_q       <= '0;
      due_q        <= '0;
      earlier_q    <= '0;
      waiting_q    <= '0;
      done_valid_o <= 1'b0;
      done_rel_o   <= '0;
      done_flip_o  <= 2'b00;
    end else begin
      done_valid_o <= 1'b0;
      if (state_q == PackDone) begin
        seen_q[work_rel_q] <= seen_q[work_rel_q] + 3'd1;
        flip_q[work_rel_q] <= flip_next;
        if (complete) begin
          done_valid_o <= 1'b1;
          done_rel_o   <= work_rel_q;
          done_flip_o  <= flip_next;
        end
      end
      if (pick_any) waiting_q[pick_rel][pick_section] <= 1'b0;
      if (final_valid_i) waiting_q[final_i.info.rel][final_i.info.section] <= 1'b1;
      if (reserve_valid_i) begin
        expect_q[reserve_i.rel] <= reserve_i.sections;
        seen_q[reserve_i.rel]   <= '0;
        flip_q[reserve_i.rel]   <= 2'b00;
        due_q[reserve_i.rel]    <= reserve_i.release_cycle;
        for (int e = 0; e < Entries; e++) begin
          if (RelW'(e) != reserve_i.rel) begin
            earlier_q[reserve_i.rel][e] <= reserve_first[e];
            earlier_q[e][reserve_i.rel] <= !reserve_first[e];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Pauli frame
  // ===========================================================================

  logic [1:0][Cfg.DQ_BITS-1:0] frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
    end else if (state_q == PackDone) begin
      frame_q[work_q.basis] <= frame_q[work_q.basis] ^ work_q.data_mask;
    end
  end

  always_comb begin
    frame_parity_o = '0;
    for (int k = 0; k < DMax; k++) begin
      frame_parity_o[0] ^= frame_q[0][k*DMax];
      frame_parity_o[1] ^= frame_q[1][k];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  a_expected_epoch :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   final_valid_i |-> expect_q[final_i.info.rel] != '0)
  else $error("final result for an epoch that was not reserved");

  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   final_valid_i |-> !waiting_q[final_i.info.rel][final_i.info.section])
  else $error("final result for a section slot already waiting");

  a_reserve_empty :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   reserve_valid_i |-> waiting_q[reserve_i.rel] == '0)
  else $error("epoch reserved over waiting sections");

  a_section_count :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   state_q == PackDone |-> seen_q[work_rel_q] < expect_q[work_rel_q])
  else $error("more sections than the epoch holds");

  a_pick_waiting :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   pick_any |-> waiting_q[pick_rel][pick_section])
  else $error("section picked from an empty slot");

  a_one_first_due :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) $onehot0(first_due))
  else $error("two entries first in release order");
`endif

endmodule
