// =============================================================================
// sbq_checker_cover.sv : duplicate checker cover points
// =============================================================================

module sbq_checker_cover #(
    parameter int unsigned NumEngines = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    // verdict inputs and decisions
    input logic                  valid_i,
    input logic [           1:0] usable_count_i,
    input logic [           2:0] err_i,
    input logic                  split_i,
    input logic [           2:0] outvoted_i,
    input logic [           2:0] lost_i,
    input logic [NumEngines-1:0] checker_retire_i,
    input logic [NumEngines-1:0] sw_retire_i,
    // masks of the compared pairs, one bit per pair
    input logic                  pairs_valid_i,
    input logic [           2:0] mask_diff_i
);

  // ===========================================================================
  // Verdict
  // ===========================================================================

  localparam int unsigned StageGrow = 0;
  localparam int unsigned StageFuse = 1;
  localparam int unsigned StagePeel = 2;

  logic outvote;
  logic lost;

  assign outvote = outvoted_i != '0;
  assign lost    = lost_i != '0;

  covergroup cg_verdict;
    option.per_instance = 0;
    cp_usable: coverpoint usable_count_i {bins one = {1}; bins two = {2}; bins three = {3};}
    cp_grow_mismatch: coverpoint err_i[StageGrow] {bins hit = {1};}
    cp_fuse_mismatch: coverpoint err_i[StageFuse] {bins hit = {1};}
    cp_peel_mismatch: coverpoint err_i[StagePeel] {bins hit = {1};}
    cp_outvote: coverpoint outvote {bins hit = {1};}
    cp_split: coverpoint split_i iff (usable_count_i == 2'd3) {bins hit = {1};}
    cp_lost_copy: coverpoint lost {bins hit = {1};}
  endgroup

  // ===========================================================================
  // Retirement
  // ===========================================================================

  logic by_strikes;
  logic by_software;

  assign by_strikes  = checker_retire_i != '0;
  assign by_software = sw_retire_i != '0;

  covergroup cg_retire;
    option.per_instance = 0;
    cp_strikes: coverpoint by_strikes {bins hit = {1};}
    cp_software: coverpoint by_software {bins hit = {1};}
  endgroup

  // ===========================================================================
  // Masks
  // ===========================================================================

  logic mask_mismatch;

  assign mask_mismatch = mask_diff_i != '0;

  covergroup cg_mask;
    option.per_instance = 0;
    cp_mask_mismatch: coverpoint mask_mismatch {bins hit = {1};}
  endgroup

  cg_verdict verdict_cg = new();
  cg_retire  retire_cg = new();
  cg_mask    mask_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (valid_i) verdict_cg.sample();
      if (by_strikes || by_software) retire_cg.sample();
      if (pairs_valid_i) mask_cg.sample();
    end
  end

endmodule

bind sbq_checker sbq_checker_cover #(
    .NumEngines(NumEngines)
) u_checker_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(c_valid_q),
    .usable_count_i(u_verdict.usable_count),
    .err_i(u_verdict.err),
    .split_i(u_verdict.split),
    .outvoted_i(u_verdict.outvoted),
    .lost_i(u_verdict.lost),
    .checker_retire_i(u_verdict.checker_retire),
    .sw_retire_i(u_verdict.sw_retire),
    .pairs_valid_i(p_valid_q),
    .mask_diff_i({
      slot_valid[1] && slot_valid[2] &&
          {slot_copy[1].data_mask, slot_copy[1].cross_lo, slot_copy[1].cross_hi} !=
          {slot_copy[2].data_mask, slot_copy[2].cross_lo, slot_copy[2].cross_hi},
      slot_valid[0] && slot_valid[2] &&
          {slot_copy[0].data_mask, slot_copy[0].cross_lo, slot_copy[0].cross_hi} !=
          {slot_copy[2].data_mask, slot_copy[2].cross_lo, slot_copy[2].cross_hi},
      slot_valid[0] && slot_valid[1] &&
          {slot_copy[0].data_mask, slot_copy[0].cross_lo, slot_copy[0].cross_hi} !=
          {slot_copy[1].data_mask, slot_copy[1].cross_lo, slot_copy[1].cross_hi}
    })
);
