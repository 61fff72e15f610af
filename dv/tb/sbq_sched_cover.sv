// =============================================================================
// sbq_sched_cover.sv : withdrawn engine copy cover points
// =============================================================================

module sbq_sched_cover #(
    parameter int unsigned NumEngines = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NumEngines-1:0] deadline_abort_i,
    input logic                  drop_valid_i,
    input logic                  drop_retire_i,
    input logic                  fire_counted_i
);

  logic deadline_abort;
  logic preempt;
  logic retire_drop;

  assign deadline_abort = deadline_abort_i != '0;
  assign preempt        = drop_valid_i && !drop_retire_i;
  assign retire_drop    = drop_valid_i && drop_retire_i;

  // dispatch of a window that the checker sent back after a counted result
  covergroup cg_requeue;
    option.per_instance = 0;
    cp_counted_relaunch: coverpoint fire_counted_i {bins hit = {1};}
  endgroup

  cg_requeue requeue_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni && fire_counted_i) requeue_cg.sample();
  end

  covergroup cg_withdraw;
    option.per_instance = 0;
    cp_deadline_abort: coverpoint deadline_abort {bins hit = {1};}
    cp_preempt: coverpoint preempt {bins hit = {1};}
    cp_retire_drop: coverpoint retire_drop {bins hit = {1};}
  endgroup

  cg_withdraw withdraw_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni && (deadline_abort || drop_valid_i)) withdraw_cg.sample();
  end

endmodule

bind sbq_sched_engines sbq_sched_cover #(
    .NumEngines(NumEngines)
) u_sched_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .deadline_abort_i(deadline_abort),
    .drop_valid_i    (drop_fire),
    .drop_retire_i   (|retire_cand),
    .fire_counted_i  (fire_i && has_result_q[fire_win_i])
);
