// =============================================================================
// M12_env.sv : growth evaluation in its engine environment, for eqy
// =============================================================================

// The engine drives the evaluation stage under these rules, which its own
// assertions check: a vertex is accepted only in its evaluation cycle, a pass
// starts only when the stage is idle, scrub and load writes never meet a
// growth write, and the window tag changes only when the stage is idle.
// A clear that cuts a write-back belongs to an abort, after which the window
// tag moves on, so the proof keeps clears out of write-back cycles.
//
// The proof starts from the state after a reset and the full memory scrub
// that follows it, in which every flop and memory word is zero (the scrub
// writes tag 0, the tag after reset, and a zero value). A later reset is
// followed by the same scrub and returns to that state, so the reset pin is
// held high here.

module m12_env
  import sbq_pkg::*;
#(
    localparam sbq_cfg_t    Cfg  = sbq_cfg(3, 2),
    localparam int unsigned VtxW = Cfg.LAYER_W + Cfg.ROW_W + Cfg.COL_W
) (
    input  logic                     clk_i,
    // requests, gated by the rules above
    input  logic                     clear_req_i,
    input  logic   [       TagW-1:0] tag_req_i,
    input  logic                     scrub_req_i,
    input  logic                     load_req_i,
    input  logic                     pass_req_i,
    input  logic                     accept_req_i,
    // window and vertices
    input  logic   [      DistW-1:0] d_i,
    input  basis_e                   basis_i,
    input  logic   [Cfg.LAYER_W-1:0] layers_i,
    input  logic                     lower_open_i,
    input  logic                     upper_open_i,
    input  logic   [    WeightW-1:0] w_space_i,
    input  logic   [    WeightW-1:0] w_time_i,
    input  logic   [       VtxW-1:0] scrub_vtx_i,
    input  logic   [       VtxW-1:0] load_vtx_i,
    input  logic                     halted_i,
    input  logic                     pend_valid_i,
    input  logic   [       VtxW-1:0] pend_vtx_i,
    input  logic                     pend_active_i,
    // stage outputs
    output logic                     busy_o,
    output logic                     write_busy_o,
    output logic                     pend_pop_o,
    output logic                     eval_valid_o,
    output logic   [            2:0] eval_inc_count_o,
    output logic   [            2:0] eval_full_count_o,
    output logic                     record_valid_o,
    output logic   [       VtxW-1:0] record_x_o,
    output logic   [      DirDr-1:0] record_take_o,
    output logic                     record_self_o,
    output logic   [      DirDr-1:0] record_full_o
);

  logic [TagW-1:0] tag_q;
  logic            clear;
  logic            scrub;
  logic            load;
  logic            pass_start;
  logic            accept;

  always_ff @(posedge clk_i) begin
    if (!busy_o) tag_q <= tag_req_i;
  end

  assign clear      = clear_req_i && !write_busy_o;
  assign scrub      = scrub_req_i && !busy_o;
  assign load       = load_req_i && !scrub_req_i && !busy_o;
  assign pass_start = pass_req_i && !busy_o;
  assign accept     = accept_req_i && eval_valid_o;

  sbq_grow_eval #(
      .Cfg(Cfg)
  ) u_eval (
      .clk_i            (clk_i),
      .rst_ni           (1'b1),
      .clear_i          (clear),
      .tag_i            (tag_q),
      .d_i              (d_i),
      .basis_i          (basis_i),
      .layers_i         (layers_i),
      .lower_open_i     (lower_open_i),
      .upper_open_i     (upper_open_i),
      .w_space_i        (w_space_i),
      .w_time_i         (w_time_i),
      .scrub_valid_i    (scrub),
      .scrub_vtx_i      (scrub_vtx_i),
      .load_valid_i     (load),
      .load_vtx_i       (load_vtx_i),
      .pass_start_i     (pass_start),
      .halted_i         (halted_i),
      .busy_o           (busy_o),
      .write_busy_o     (write_busy_o),
      .pend_valid_i     (pend_valid_i),
      .pend_vtx_i       (pend_vtx_i),
      .pend_active_i    (pend_active_i),
      .pend_pop_o       (pend_pop_o),
      .eval_valid_o     (eval_valid_o),
      .eval_accept_i    (accept),
      .eval_inc_count_o (eval_inc_count_o),
      .eval_full_count_o(eval_full_count_o),
      .record_valid_o   (record_valid_o),
      .record_x_o       (record_x_o),
      .record_take_o    (record_take_o),
      .record_self_o    (record_self_o),
      .record_full_o    (record_full_o)
  );

endmodule
