// =============================================================================
// sbq_grow_weight.sv : slab weight store and incident-edge weights
// =============================================================================

`include "sbq_assert.svh"

module sbq_grow_weight #(
    parameter sbq_pkg::sbq_cfg_t Cfg    = sbq_pkg::SbqCfgDefault,
    parameter type               plaq_t = logic                  [Cfg.ROW_W+Cfg.COL_W-1:0]
) (
    input logic clk_i,
    input logic rst_ni,

    // window
    input logic            [sbq_pkg::DistW-1:0] d_i,
    input sbq_pkg::basis_e                      basis_i,

    // slab words, one plaquette a beat
    input logic                           slab_valid_i,
    input plaq_t                          slab_plaq_i,
    input logic  [9*sbq_pkg::WeightW-1:0] slab_word_i,

    // reads of one visit, in the two read cycles of its owner words
    input logic  read_first_i,
    input plaq_t read_plaq_i,
    input logic  read_second_i,

    // weights of the incident directions in ascending code order, two cycles
    // after the second read cycle
    output logic                              weight_valid_o,
    output logic [11:0][sbq_pkg::WeightW-1:0] weight_o
);

  import sbq_pkg::*;

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned RowW = Cfg.ROW_W;
  localparam int unsigned ColW = Cfg.COL_W;
  localparam int unsigned Half = Cfg.HALF;
  localparam int unsigned Qh = (Half + 1) / 2;
  localparam int unsigned Depth = Half * Qh;
  localparam int unsigned IndexW = sbq_clog2(Depth);
  localparam int unsigned KeyW = IndexW + 2;
  localparam int unsigned PosW = ((RowW > ColW + 1) ? RowW : ColW + 1) + 2;
  localparam int unsigned SlabWordW = 9 * WeightW;

  // words of a visit, the first four read in the first cycle
  localparam int unsigned WordOwn = 0;
  localparam int unsigned WordUpLeft = 1;
  localparam int unsigned WordUpRight = 2;
  localparam int unsigned WordHook = 3;
  localparam int unsigned WordDownRight = 4;
  localparam int unsigned WordDownLeft = 5;
  localparam int unsigned Words = 6;
  localparam bit WordLate[Words] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1};

  // fields of a plaquette word
  localparam int unsigned FieldDr = 0;
  localparam int unsigned FieldDl = 1;
  localparam int unsigned FieldTd = 3;
  localparam int unsigned FieldAd = 4;
  localparam int unsigned FieldBd = 5;
  localparam int unsigned FieldHd = 6;
  localparam int unsigned FieldUl = 7;
  localparam int unsigned FieldUr = 8;

  // lanes in ascending code order
  localparam int unsigned LaneUl = 0;
  localparam int unsigned LaneUr = 1;
  localparam int unsigned LaneTu = 2;
  localparam int unsigned LaneAu = 3;
  localparam int unsigned LaneBu = 4;
  localparam int unsigned LaneHu = 5;
  localparam int unsigned LaneDr = 6;
  localparam int unsigned LaneDl = 7;
  localparam int unsigned LaneTd = 8;
  localparam int unsigned LaneAd = 9;
  localparam int unsigned LaneBd = 10;
  localparam int unsigned LaneHd = 11;

  typedef logic [PosW-1:0] pos_t;
  typedef logic [SlabWordW-1:0] word_t;

  typedef struct packed {
    logic [Words-1:0]           used;
    logic [Words-1:0][KeyW-1:0] key;
    logic                       ul_boundary;
    logic                       ur_boundary;
  } info_t;

  // ===========================================================================
  // Positions
  // ===========================================================================

  // bank of a position, one parity class of (a, b) numbered alike in both
  // bases, and its word in the bank
  function automatic logic [KeyW-1:0] key_of(pos_t i, pos_t j);
    return {i[0], i[1] ^ j[1], IndexW'(i >> 1) * IndexW'(Qh) + IndexW'(j >> 2)};
  endfunction

  function automatic logic on_grid(pos_t i, pos_t j, pos_t d);
    return i <= d && j <= d;
  endfunction

  function automatic logic is_plaquette(pos_t i, pos_t j, pos_t d, sbq_pkg::basis_e basis);
    if (basis == BasisX) return on_grid(i, j, d) && j != '0 && j != d;
    return on_grid(i, j, d) && i != '0 && i != d;
  endfunction

  function automatic logic [WeightW-1:0] field_of(word_t word, int unsigned field);
    return word[field*WeightW+:WeightW];
  endfunction

  // Words of a visit: its own plaquette, the UL and UR owners, the HU owner
  // (across the hook), and the AU and BU owners below, which the Z basis
  // reads in its UR word.
  function automatic info_t info_of(plaq_t plaq, pos_t d, sbq_pkg::basis_e basis);
    info_t info;
    pos_t  i;
    pos_t  j;
    pos_t  hook_i;
    pos_t  hook_j;
    i = PosW'(plaq[RowW+ColW-1:ColW]);
    j = PosW'({plaq[ColW-1:0], (basis == BasisX) ? plaq[ColW] : !plaq[ColW]});
    hook_i = (basis == BasisX) ? i + PosW'(2) : i;
    hook_j = (basis == BasisX) ? j : j + PosW'(2);
    info.key[WordOwn] = key_of(i, j);
    info.key[WordUpLeft] = key_of(i - PosW'(1), j - PosW'(1));
    info.key[WordUpRight] = key_of(i - PosW'(1), j + PosW'(1));
    info.key[WordHook] = key_of(hook_i, hook_j);
    info.key[WordDownRight] = key_of(i + PosW'(1), j + PosW'(1));
    info.key[WordDownLeft] = key_of(i + PosW'(1), j - PosW'(1));
    info.used[WordOwn] = 1'b1;
    info.used[WordUpLeft] = is_plaquette(i - PosW'(1), j - PosW'(1), d, basis);
    info.used[WordUpRight] = is_plaquette(i - PosW'(1), j + PosW'(1), d, basis);
    info.used[WordHook] = is_plaquette(hook_i, hook_j, d, basis);
    info.used[WordDownRight] = is_plaquette(i + PosW'(1), j + PosW'(1), d, basis);
    info.used[WordDownLeft] = basis == BasisX && is_plaquette(i + PosW'(1), j - PosW'(1), d, basis);
    info.ul_boundary = !info.used[WordUpLeft];
    info.ur_boundary = !info.used[WordUpRight];
    for (int unsigned w = 0; w < Words; w++) begin
      if (!info.used[w]) info.key[w] = '0;
    end
    return info;
  endfunction

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic  [     3:0]             bank_re;
  logic  [     3:0][IndexW-1:0] bank_raddr;
  word_t [     3:0]             bank_rdata;
  word_t [     3:0]             bank_rdata_q;
  logic  [     3:0]             bank_we;
  logic  [KeyW-1:0]             slab_key;

  assign slab_key = key_of(
      PosW'(slab_plaq_i[RowW+ColW-1:ColW]), PosW'({slab_plaq_i[ColW-1:0], 1'b0})
  );

  for (genvar b = 0; b < 4; b++) begin : g_bank
    assign bank_we[b] = slab_valid_i && slab_key[KeyW-1-:2] == 2'(b);

    sbq_ram_1r1w #(
        .Depth(Depth),
        .Width(SlabWordW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (bank_re[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b]),
        .we_i   (bank_we[b]),
        .waddr_i(slab_key[IndexW-1:0]),
        .wdata_i(slab_word_i)
    );
  end

  // read data registered before use, as in the owner-word banks
  always_ff @(posedge clk_i) begin
    bank_rdata_q <= bank_rdata;
  end

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  info_t             read_info;
  info_t             second_q;
  info_t             data_q;
  // the read flags are not needed past the reads
  /* verilator lint_off UNUSEDSIGNAL */
  info_t             eval_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              second_valid_q;
  logic              data_valid_q;
  logic              eval_valid_q;
  word_t [Words-1:0] early_q;

  assign read_info = info_of(read_plaq_i, PosW'(d_i), basis_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_valid_q <= 1'b0;
      data_valid_q   <= 1'b0;
      eval_valid_q   <= 1'b0;
    end else begin
      second_valid_q <= read_first_i;
      data_valid_q   <= read_second_i && second_valid_q;
      eval_valid_q   <= data_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_first_i) second_q <= read_info;
    if (read_second_i) data_q <= second_q;
    if (data_valid_q) eval_q <= data_q;
  end

  // first-cycle words, captured while the second ones pass the register
  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      for (int unsigned w = 0; w < Words; w++) begin
        if (!WordLate[w]) early_q[w] <= bank_rdata_q[data_q.key[w][KeyW-1-:2]];
      end
    end
  end

  // each cycle reads one word per bank at most
  always_comb begin
    logic [1:0] bank;
    bank_re    = '0;
    bank_raddr = '0;
    for (int unsigned w = 0; w < Words; w++) begin
      bank = read_first_i ? read_info.key[w][KeyW-1-:2] : second_q.key[w][KeyW-1-:2];
      if (!WordLate[w] && read_first_i && read_info.used[w]) begin
        bank_re[bank]    = 1'b1;
        bank_raddr[bank] = read_info.key[w][IndexW-1:0];
      end
      if (WordLate[w] && read_second_i && second_q.used[w]) begin
        bank_re[bank]    = 1'b1;
        bank_raddr[bank] = second_q.key[w][IndexW-1:0];
      end
    end
  end

  // ===========================================================================
  // Weights
  // ===========================================================================

  always_comb begin
    word_t [Words-1:0] word;
    word = early_q;
    for (int unsigned w = 0; w < Words; w++) begin
      if (WordLate[w]) word[w] = bank_rdata_q[eval_q.key[w][KeyW-1-:2]];
    end

    weight_o[LaneUl] = eval_q.ul_boundary ? field_of(word[WordOwn], FieldUl) :
        field_of(word[WordUpLeft], FieldDr);
    weight_o[LaneUr] = eval_q.ur_boundary ? field_of(word[WordOwn], FieldUr) :
        field_of(word[WordUpRight], FieldDl);
    weight_o[LaneTu] = field_of(word[WordOwn], FieldTd);
    weight_o[LaneAu] = field_of(word[WordDownRight], FieldAd);
    weight_o[LaneBu] = (basis_i == BasisX) ? field_of(word[WordDownLeft], FieldBd) :
        field_of(word[WordUpRight], FieldBd);
    weight_o[LaneHu] = field_of(word[WordHook], FieldHd);
    weight_o[LaneDr] = field_of(word[WordOwn], FieldDr);
    weight_o[LaneDl] = field_of(word[WordOwn], FieldDl);
    weight_o[LaneTd] = field_of(word[WordOwn], FieldTd);
    weight_o[LaneAd] = field_of(word[WordOwn], FieldAd);
    weight_o[LaneBd] = field_of(word[WordOwn], FieldBd);
    weight_o[LaneHd] = field_of(word[WordOwn], FieldHd);
  end

  assign weight_valid_o = eval_valid_q;

  // d is at most D_MAX, so its upper bits are zero
  if (PosW < DistW) begin : g_short_distance
    logic unused_distance_high;
    assign unused_distance_high = ^d_i[DistW-1:PosW];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
  default disable iff (!sbq_checking);

  // the two read cycles of a visit follow each other
  second_after_first :
  assert property (@(posedge clk_i) read_second_i |-> second_valid_q);

  first_alone :
  assert property (@(posedge clk_i) read_first_i |-> !read_second_i);

  // the words of one cycle sit in distinct banks
  for (genvar w = 0; w < Words; w++) begin : g_apart
    for (genvar m = w + 1; m < Words; m++) begin : g_other
      if (WordLate[w] == WordLate[m]) begin : g_same_cycle
        words_apart :
        assert property (@(posedge clk_i) read_first_i && read_info.used[w] &&
            read_info.used[m] |-> read_info.key[w][KeyW-1-:2] != read_info.key[m][KeyW-1-:2]);
      end
    end
  end

  slab_in_store :
  assert property (@(posedge clk_i) slab_valid_i |-> 32'(slab_key[IndexW-1:0]) < Depth);
`endif

endmodule
