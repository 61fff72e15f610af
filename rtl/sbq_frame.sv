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
    // only the entry and its section count are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  epoch_t                      reserve_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // final window results
    input  logic                        final_valid_i,
    output logic                        final_ready_o,
    input  final_t                      final_i,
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

  logic [Entries-1:0][2:0] expect_q;
  logic [Entries-1:0][2:0] seen_q;
  logic [Entries-1:0][1:0] flip_q;

  // ===========================================================================
  // Section packer
  // ===========================================================================

  typedef enum logic [2:0] {
    PackIdle,
    PackHeader,
    PackData,
    PackCrossLo,
    PackCrossHi,
    PackDone
  } pack_state_e;

  pack_state_e             state_q;
  final_t                  work_q;
  logic        [BeatW-1:0] beat_q;
  logic        [ RowW-1:0] row_q;
  logic        [ AccW-1:0] acc_q;
  logic        [FillW-1:0] fill_q;
  logic        [DistW-1:0] d_q;
  logic                    flip_bit_q;

  logic        [ DMax-1:0] row_bits;
  logic        [FillW-1:0] row_len;
  logic                    row_valid;
  logic        [  Vpl-1:0] cross_vec;
  logic        [ Half-1:0] cross_row;
  logic        [FillW-1:0] cross_len;
  logic        [ AccW-1:0] acc_next;
  logic        [FillW-1:0] fill_next;
  logic                    stage_end;

  assign final_ready_o = state_q == PackIdle;

  // data-mask row r of the D_MAX grid
  always_comb begin
    row_bits = '0;
    for (int c = 0; c < DMax; c++) begin
      if (c < int'(d_q) && row_q < RowW'(DMax)) begin
        row_bits[c] = work_q.data_mask[int'(row_q)*DMax+c];
      end
    end
  end

  // plaquettes of row i of the window's basis, from their half-column range
  always_comb begin
    logic [DistW-1:0] low;
    logic [DistW-1:0] count;
    logic             basis_z;
    basis_z   = work_q.info.basis == BasisZ;
    cross_vec = (state_q == PackCrossLo) ? work_q.cross_lo : work_q.cross_hi;
    if (basis_z) begin
      low   = '0;
      count = (row_q == '0 || row_q == RowW'(d_q)) ? '0 : (d_q + DistW'(1)) >> 1;
    end else begin
      if (row_q == '0) low = DistW'(1);
      else if (row_q == RowW'(d_q) || row_q[0]) low = '0;
      else low = DistW'(1);
      count = (d_q - DistW'(1)) >> 1;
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
      row_valid = row_q < RowW'(d_q);
      row_len   = FillW'(d_q);
      if (row_valid) acc_next = acc_q | (AccW'(row_bits) << fill_q);
    end else if (state_q == PackCrossLo || state_q == PackCrossHi) begin
      row_valid = row_q <= RowW'(d_q);
      row_len   = cross_len;
      if (row_valid) acc_next = acc_q | (AccW'(cross_row) << fill_q);
    end
    fill_next = fill_q + (row_valid ? row_len : '0);
    stage_end = !row_valid;
  end

  // The formatting functions read only the fields they place.
  /* verilator lint_off UNUSEDSIGNAL */

  // logical support: column 0 for X, row 0 for Z
  function automatic logic support_parity(final_t result, logic [DistW-1:0] d);
    logic parity;
    parity = 1'b0;
    for (int k = 0; k < DMax; k++) begin
      if (k < int'(d)) begin
        if (result.info.basis == BasisX) parity ^= result.data_mask[k*DMax];
        else parity ^= result.data_mask[k];
      end
    end
    return parity;
  endfunction

  function automatic logic [DataW-1:0] section_header(final_t result);
    logic       [DataW-1:0] beat;
    win_flags_t             flags;
    flags       = result.flags;
    beat        = '0;
    beat[1:0]   = result.info.kind;
    beat[2]     = result.info.basis;
    beat[17:3]  = result.info.first_round;
    beat[32:18] = result.info.last_round;
    beat[33]    = flags.overflow;
    beat[34]    = flags.not_decoded;
    beat[35]    = flags.duplicated;
    beat[36]    = flags.voted;
    beat[37]    = flags.mismatch;
    beat[38]    = flags.aborted;
    beat[54:39] = result.info.limit;
    return beat;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= PackIdle;
      work_q       <= '0;
      beat_q       <= '0;
      row_q        <= '0;
      acc_q        <= '0;
      fill_q       <= '0;
      d_q          <= '0;
      flip_bit_q   <= 1'b0;
      body_valid_o <= 1'b0;
      body_rel_o   <= '0;
      body_beat_o  <= '0;
      body_data_o  <= '0;
    end else begin
      body_valid_o <= 1'b0;
      unique case (state_q)
        PackIdle: begin
          if (final_valid_i) begin
            work_q <= final_i;
            d_q <= final_i.info.d;
            flip_bit_q <= support_parity(final_i, final_i.info.d);
            beat_q <= section_base(
                final_i.info.d, final_i.info.section, expect_q[final_i.info.rel]
            );
            state_q <= PackHeader;
          end
        end

        PackHeader: begin
          body_valid_o <= 1'b1;
          body_rel_o   <= work_q.info.rel;
          body_beat_o  <= beat_q;
          body_data_o  <= section_header(work_q);
          beat_q       <= beat_q + BeatW'(1);
          row_q        <= '0;
          acc_q        <= '0;
          fill_q       <= '0;
          state_q      <= PackData;
        end

        PackData, PackCrossLo, PackCrossHi: begin
          if (fill_next >= FillW'(DataW) || (stage_end && fill_q != '0)) begin
            body_valid_o <= 1'b1;
            body_rel_o   <= work_q.info.rel;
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
            if (state_q == PackData && work_q.info.kind == WinA) state_q <= PackCrossLo;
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

  logic            complete;
  logic [     1:0] flip_next;
  logic [RelW-1:0] work_rel;

  assign work_rel = work_q.info.rel;
  assign flip_next = flip_q[work_rel] ^ (work_q.info.basis == BasisX ? {1'b0, flip_bit_q}
                                                                       : {flip_bit_q, 1'b0});
  assign complete = (state_q == PackDone) && (seen_q[work_rel] + 3'd1 == expect_q[work_rel]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q     <= '0;
      seen_q       <= '0;
      flip_q       <= '0;
      done_valid_o <= 1'b0;
      done_rel_o   <= '0;
      done_flip_o  <= 2'b00;
    end else begin
      done_valid_o <= 1'b0;
      if (state_q == PackDone) begin
        seen_q[work_rel] <= seen_q[work_rel] + 3'd1;
        flip_q[work_rel] <= flip_next;
        if (complete) begin
          done_valid_o <= 1'b1;
          done_rel_o   <= work_rel;
          done_flip_o  <= flip_next;
        end
      end
      if (reserve_valid_i) begin
        expect_q[reserve_i.rel] <= reserve_i.sections;
        seen_q[reserve_i.rel]   <= '0;
        flip_q[reserve_i.rel]   <= 2'b00;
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
      frame_q[work_q.info.basis] <= frame_q[work_q.info.basis] ^ work_q.data_mask;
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

  a_final_handshake :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   final_valid_i && !final_ready_o |=> final_valid_i && $stable(
      final_i
  ))
  else $error("final result changed while waiting");

  a_expected_epoch :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   final_valid_i && final_ready_o |-> expect_q[final_i.info.rel] != '0)
  else $error("final result for an epoch that was not reserved");

  a_section_count :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   state_q == PackDone |-> seen_q[work_rel] < expect_q[work_rel])
  else $error("more sections than the epoch holds");
`endif

endmodule
