// =============================================================================
// sbq_ingest_unpack.sv : round staging, row walk and defect emission
// =============================================================================

module sbq_ingest_unpack #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    parameter type rb_wr_t = logic,
    localparam int unsigned StageBeats = sbq_pkg::sbq_ceil64(Cfg.DQ_BITS),
    localparam int unsigned BeatW = sbq_pkg::sbq_clog2(StageBeats),
    localparam int unsigned CountW = Cfg.PLAQ_W + 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // payload beats
    input  logic                                 beat_valid_i,
    input  logic            [         BeatW-1:0] beat_index_i,
    input  logic            [sbq_pkg::DataW-1:0] beat_data_i,
    // round launch
    input  logic                                 start_i,
    input  logic                                 first_i,
    input  logic                                 closing_i,
    input  logic                                 cover3_i,
    input  logic            [sbq_pkg::DistW-1:0] d_i,
    input  sbq_pkg::basis_e                      init_basis_i,
    input  sbq_pkg::basis_e                      readout_basis_i,
    // round buffer writes
    output logic                                 rb_wr_valid_o,
    output rb_wr_t                               rb_wr_o,
    // progress
    output logic                                 busy_o,
    output logic                                 done_o,
    output logic            [        CountW-1:0] count_x_o,
    output logic            [        CountW-1:0] count_z_o
);

  import sbq_pkg::*;

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned DMax = Cfg.D_MAX;
  localparam int unsigned Half = Cfg.HALF;
  localparam int unsigned Rows = DMax + 1;
  localparam int unsigned RowW = Cfg.ROW_W;
  localparam int unsigned ColW = Cfg.COL_W;
  localparam int unsigned StageW = StageBeats * DataW;

  typedef logic [Half-1:0] half_row_t;
  typedef logic [DMax-1:0] bit_row_t;
  typedef logic [DMax:0] pos_row_t;

  function automatic logic [ColW-1:0] low_index(half_row_t value);
    logic [ColW-1:0] index;
    index = '0;
    for (int k = Half - 1; k >= 0; k--) begin
      if (value[k]) index = ColW'(k);
    end
    return index;
  endfunction

  // ===========================================================================
  // Round settings, captured at launch
  // ===========================================================================

  logic                  first_q;
  logic                  closing_q;
  logic                  cover3_q;
  basis_e                init_basis_q;
  basis_e                readout_basis_q;
  logic      [DistW-1:0] dist_q;
  logic      [DistW-1:0] half_dist_q;
  bit_row_t              dist_mask_q;
  half_row_t             upto_half_q;
  half_row_t             below_half_q;

  bit_row_t              dist_mask_d;
  half_row_t             upto_half_d;
  half_row_t             below_half_d;
  logic      [DistW-1:0] half_dist_d;

  assign half_dist_d = d_i >> 1;

  for (genvar k = 0; k < DMax; k++) begin : g_dist_mask
    assign dist_mask_d[k] = DistW'(k) < d_i;
  end

  assign upto_half_d[0]  = 1'b1;
  assign below_half_d[0] = half_dist_d != '0;
  for (genvar jh = 1; jh < Half; jh++) begin : g_half_mask
    assign upto_half_d[jh]  = DistW'(jh) <= half_dist_d;
    assign below_half_d[jh] = DistW'(jh) < half_dist_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q         <= 1'b0;
      closing_q       <= 1'b0;
      cover3_q        <= 1'b0;
      init_basis_q    <= BasisX;
      readout_basis_q <= BasisX;
      dist_q          <= '0;
      half_dist_q     <= '0;
      dist_mask_q     <= '0;
      upto_half_q     <= '0;
      below_half_q    <= '0;
    end else if (start_i) begin
      first_q         <= first_i;
      closing_q       <= closing_i;
      cover3_q        <= cover3_i;
      init_basis_q    <= init_basis_i;
      readout_basis_q <= readout_basis_i;
      dist_q          <= d_i;
      half_dist_q     <= half_dist_d;
      dist_mask_q     <= dist_mask_d;
      upto_half_q     <= upto_half_d;
      below_half_q    <= below_half_d;
    end
  end

  // ===========================================================================
  // Row walk
  // ===========================================================================

  logic                   walking_q;
  logic      [  RowW-1:0] row_q;
  logic      [StageW-1:0] stage_q;
  bit_row_t               data_prev_q;
  half_row_t [  Rows-1:0] ref_x_q;
  half_row_t [  Rows-1:0] ref_z_q;

  logic                   load;
  logic                   row_first;
  logic                   row_last;
  logic                   row_odd;
  logic                   edge_row;
  bit_row_t               row_bits;
  logic      [ DistW-1:0] shift_amount;

  assign row_first = row_q == '0;
  assign row_last = row_q == RowW'(dist_q);
  assign row_odd = row_q[0];
  assign edge_row = row_first | row_last;
  assign row_bits = stage_q[DMax-1:0];

  // Edge rows hold (d-1)/2 ancillas and the other rows d. Data rows hold d.
  assign shift_amount = (edge_row && !closing_q) ? half_dist_q : dist_q;

  // Ancilla scatter by row kind
  half_row_t x_top;
  half_row_t x_bottom;
  half_row_t x_odd;
  half_row_t x_even;
  half_row_t z_inner;

  for (genvar jh = 0; jh < Half; jh++) begin : g_scatter
    if (jh >= 1) begin : g_top
      assign x_top[jh] = row_bits[jh-1];
    end else begin : g_top_none
      assign x_top[jh] = 1'b0;
    end
    assign x_bottom[jh] = row_bits[jh];
    if (2 * jh + 1 < DMax) begin : g_odd
      assign x_odd[jh] = row_bits[2*jh+1];
    end else begin : g_odd_none
      assign x_odd[jh] = 1'b0;
    end
    if (jh >= 1) begin : g_even
      assign x_even[jh] = row_bits[2*jh-1];
    end else begin : g_even_none
      assign x_even[jh] = 1'b0;
    end
    assign z_inner[jh] = row_bits[2*jh];
  end

  // Readout parities of data rows i-1 and i
  bit_row_t  data_cur;
  pos_row_t  data_pad_cur;
  pos_row_t  data_pad_prev;
  pos_row_t  parity;
  half_row_t x_parity;
  half_row_t z_parity;

  assign data_cur      = row_last ? '0 : (row_bits & dist_mask_q);
  assign data_pad_cur  = {1'b0, data_cur};
  assign data_pad_prev = {1'b0, data_prev_q};

  assign parity[0]     = data_pad_cur[0] ^ data_pad_prev[0];
  for (genvar j = 1; j <= DMax; j++) begin : g_parity
    assign parity[j] = data_pad_cur[j-1] ^ data_pad_cur[j] ^ data_pad_prev[j-1] ^ data_pad_prev[j];
  end

  for (genvar jh = 0; jh < Half; jh++) begin : g_parity_split
    assign x_parity[jh] = row_odd ? parity[2*jh+1] : parity[2*jh];
    assign z_parity[jh] = row_odd ? parity[2*jh] : parity[2*jh+1];
  end

  // Plaquettes present in this row
  half_row_t x_present;
  half_row_t z_present;

  assign x_present = row_odd ? below_half_q : (upto_half_q & ~half_row_t'(1));
  assign z_present = edge_row ? '0 : upto_half_q;

  // Syndrome and detection events of the row
  half_row_t syn_x;
  half_row_t syn_z;
  half_row_t syn_x_round;
  half_row_t syn_z_round;
  half_row_t ref_x_row;
  half_row_t ref_z_row;
  half_row_t defect_x;
  half_row_t defect_z;

  always_comb begin
    if (row_first) syn_x_round = x_top;
    else if (row_last) syn_x_round = x_bottom;
    else if (row_odd) syn_x_round = x_odd;
    else syn_x_round = x_even;
    syn_z_round = z_inner;
  end

  assign syn_x     = (closing_q ? x_parity : syn_x_round) & x_present;
  assign syn_z     = (closing_q ? z_parity : syn_z_round) & z_present;
  assign ref_x_row = ref_x_q[row_q];
  assign ref_z_row = ref_z_q[row_q];

  always_comb begin
    if (closing_q) begin
      defect_x = (readout_basis_q == BasisX) ? (syn_x ^ ref_x_row) : '0;
      defect_z = (readout_basis_q == BasisZ) ? (syn_z ^ ref_z_row) : '0;
    end else if (first_q) begin
      defect_x = (init_basis_q == BasisX) ? syn_x : '0;
      defect_z = (init_basis_q == BasisZ) ? syn_z : '0;
    end else begin
      defect_x = syn_x ^ ref_x_row;
      defect_z = syn_z ^ ref_z_row;
    end
  end

  // Staging and walk state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= 1'b0;
      row_q     <= '0;
    end else if (start_i) begin
      walking_q <= 1'b1;
      row_q     <= '0;
    end else if (load) begin
      walking_q <= !row_last;
      row_q     <= row_q + 1'b1;
    end
  end

  // Staging, references and the data row have no reset, because every word
  // is rewritten before use.
  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      stage_q[beat_index_i*DataW+:DataW] <= beat_data_i;
    end else if (load) begin
      stage_q <= stage_q >> shift_amount;
    end
    if (start_i) begin
      data_prev_q <= '0;
    end else if (load) begin
      data_prev_q <= data_cur;
    end
    if (load && !closing_q) begin
      ref_x_q[row_q] <= syn_x;
      ref_z_q[row_q] <= syn_z;
    end
  end

  // ===========================================================================
  // Emission, lowest set bit first, X before Z within a row
  // ===========================================================================

  logic                 emit_valid_q;
  logic      [RowW-1:0] emit_row_q;
  half_row_t            emit_x_q;
  half_row_t            emit_z_q;
  logic                 close_pend_q;

  half_row_t            low_x;
  half_row_t            low_z;
  logic                 has_x;
  logic                 has_z;
  logic                 emit;
  half_row_t            next_x;
  half_row_t            next_z;
  logic                 drained;
  logic                 close_issue;

  assign has_x       = |emit_x_q;
  assign has_z       = |emit_z_q;
  assign low_x       = emit_x_q & (~emit_x_q + 1'b1);
  assign low_z       = emit_z_q & (~emit_z_q + 1'b1);
  assign emit        = emit_valid_q && (has_x || has_z);
  assign next_x      = has_x ? (emit_x_q & ~low_x) : emit_x_q;
  assign next_z      = has_x ? emit_z_q : (emit_z_q & ~low_z);
  assign drained     = !emit_valid_q || (next_x == '0 && next_z == '0);

  assign load        = walking_q && drained;
  assign close_issue = close_pend_q && !emit_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_valid_q <= 1'b0;
      emit_row_q   <= '0;
      emit_x_q     <= '0;
      emit_z_q     <= '0;
      close_pend_q <= 1'b0;
    end else begin
      if (load) begin
        emit_valid_q <= 1'b1;
        emit_row_q   <= row_q;
        emit_x_q     <= defect_x;
        emit_z_q     <= defect_z;
      end else if (drained) begin
        emit_valid_q <= 1'b0;
      end else begin
        emit_x_q <= next_x;
        emit_z_q <= next_z;
      end
      if (load && row_last) begin
        close_pend_q <= 1'b1;
      end else if (close_issue) begin
        close_pend_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Output register and counts
  // ===========================================================================

  logic                out_valid_q;
  rb_wr_t              out_q;
  rb_wr_t              out_d;
  logic   [CountW-1:0] count_x_q;
  logic   [CountW-1:0] count_z_q;
  logic   [       1:0] cover_round;

  assign cover_round = cover3_q ? 2'd3 : 2'd1;

  always_comb begin
    out_d         = '0;
    out_d.plaq.i  = emit_row_q;
    out_d.plaq.jh = has_x ? low_index(low_x) : low_index(low_z);
    out_d.basis   = has_x ? BasisX : BasisZ;
    if (close_issue) begin
      out_d       = '0;
      out_d.close = 1'b1;
      if (closing_q) begin
        out_d.covers_x = (readout_basis_q == BasisX) ? 2'd1 : 2'd0;
        out_d.covers_z = (readout_basis_q == BasisZ) ? 2'd1 : 2'd0;
      end else begin
        out_d.covers_x = cover_round;
        out_d.covers_z = cover_round;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      count_x_q   <= '0;
      count_z_q   <= '0;
    end else begin
      out_valid_q <= emit || close_issue;
      if (start_i) begin
        count_x_q <= '0;
        count_z_q <= '0;
      end else if (emit && has_x) begin
        count_x_q <= count_x_q + 1'b1;
      end else if (emit) begin
        count_z_q <= count_z_q + 1'b1;
      end
    end
  end

  // entry payload, qualified by out_valid_q
  always_ff @(posedge clk_i) begin
    if (emit || close_issue) out_q <= out_d;
  end

  assign rb_wr_valid_o = out_valid_q;
  assign rb_wr_o       = out_q;
  assign done_o        = out_valid_q && out_q.close;
  assign count_x_o     = count_x_q;
  assign count_z_o     = count_z_q;
  assign busy_o        = walking_q || emit_valid_q || close_pend_q || out_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The reset qualifies the checks only
  /* verilator lint_off SYNCASYNCNET */

  // Checks start at the first clock edge inside a reset, because the
  // simulator's random initial state can show a clock edge at time zero.
  /* verilator lint_off PROCASSINIT */
  bit checks_on = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) checks_on <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  logic checks_off;
  assign checks_off = !rst_ni || !checks_on;

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (checks_off) start_i |-> !busy_o);

  a_beat_not_walking :
  assert property (@(posedge clk_i) disable iff (checks_off) beat_valid_i |-> !walking_q);

  if (StageBeats < (1 << BeatW)) begin : g_beat_range
    a_beat_in_stage :
    assert property (@(posedge clk_i) disable iff (checks_off)
                   beat_valid_i |-> 32'(beat_index_i) < StageBeats);
  end

  a_one_entry :
  assert property (@(posedge clk_i) disable iff (checks_off) !(emit && close_issue));

  a_row_in_range :
  assert property (@(posedge clk_i) disable iff (checks_off) walking_q |-> row_q <= RowW'(dist_q));

  a_count_x_bound :
  assert property (@(posedge clk_i) disable iff (checks_off) count_x_q <= CountW'(Cfg.S_MAX));

  a_count_z_bound :
  assert property (@(posedge clk_i) disable iff (checks_off) count_z_q <= CountW'(Cfg.S_MAX));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
