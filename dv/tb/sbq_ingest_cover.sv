// =============================================================================
// sbq_ingest_cover.sv : ingest error cover points
// =============================================================================

module sbq_ingest_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic hdr_fire_i,
    input logic pay_fire_i,
    input logic active_i,
    input logic hdr_zero_i,
    input logic hdr_end_i,
    input logic hdr_next_i,
    input logic hdr_dup_i,
    input logic cfg_ok_i,
    input logic tlast_i,
    input logic length_error_i,
    input logic pkt_first_i,
    input logic close_hold_i,
    input logic header_hold_i,
    input logic valid_i,
    input logic stray_fire_i,
    input logic stray_i,
    input logic marked_i
);

  // ===========================================================================
  // Packet errors
  // ===========================================================================

  logic drop_idle;
  logic drop_round0_end;
  logic drop_round0_short;
  logic drop_first_length;
  logic reject;
  logic abort_restart;
  logic abort_dup;
  logic abort_gap;
  logic abort_header_last;
  logic abort_payload_length;
  logic stray_drop;
  logic stray_run;
  logic marked_payload;

  assign drop_idle            = hdr_fire_i && !active_i && !hdr_zero_i;
  assign drop_round0_end      = hdr_fire_i && hdr_zero_i && hdr_end_i;
  assign drop_round0_short    = hdr_fire_i && hdr_zero_i && !hdr_end_i && cfg_ok_i && tlast_i;
  assign drop_first_length    = pay_fire_i && length_error_i && pkt_first_i;
  assign reject               = hdr_fire_i && hdr_zero_i && !hdr_end_i && !cfg_ok_i;
  assign abort_restart        = hdr_fire_i && active_i && hdr_zero_i;
  assign abort_dup            = hdr_fire_i && active_i && !hdr_zero_i && !hdr_next_i && hdr_dup_i;
  assign abort_gap            = hdr_fire_i && active_i && !hdr_zero_i && !hdr_next_i && !hdr_dup_i;
  assign abort_header_last    = hdr_fire_i && active_i && !hdr_zero_i && hdr_next_i && tlast_i;
  assign abort_payload_length = pay_fire_i && length_error_i && !pkt_first_i;
  assign stray_drop           = stray_fire_i && !stray_i;
  assign stray_run            = stray_fire_i && stray_i;
  assign marked_payload       = pay_fire_i && marked_i;

  covergroup cg_ingest_error;
    option.per_instance = 0;
    cp_drop_idle: coverpoint drop_idle {bins hit = {1};}
    cp_drop_round0_end: coverpoint drop_round0_end {bins hit = {1};}
    cp_drop_round0_short: coverpoint drop_round0_short {bins hit = {1};}
    cp_drop_first_length: coverpoint drop_first_length {bins hit = {1};}
    cp_reject: coverpoint reject {bins hit = {1};}
    cp_abort_restart: coverpoint abort_restart {bins hit = {1};}
    cp_abort_dup: coverpoint abort_dup {bins hit = {1};}
    cp_abort_gap: coverpoint abort_gap {bins hit = {1};}
    cp_abort_header_last: coverpoint abort_header_last {bins hit = {1};}
    cp_abort_payload_length: coverpoint abort_payload_length {bins hit = {1};}
    cp_stray_drop: coverpoint stray_drop {bins hit = {1};}
    cp_stray_run: coverpoint stray_run {bins hit = {1};}
    cp_marked_payload: coverpoint marked_payload {bins hit = {1};}
  endgroup

  // ===========================================================================
  // Admission holds
  // ===========================================================================

  covergroup cg_ingest_hold;
    option.per_instance = 0;
    cp_header_hold: coverpoint header_hold_i {bins hit = {1};}
    cp_close_hold: coverpoint close_hold_i {bins hit = {1};}
  endgroup

  cg_ingest_error error_cg = new();
  cg_ingest_hold  hold_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni && (hdr_fire_i || pay_fire_i || stray_fire_i)) error_cg.sample();
    if (rst_ni && valid_i) hold_cg.sample();
  end

endmodule

bind sbq_ingest sbq_ingest_cover u_ingest_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hdr_fire_i    (hdr_fire),
    .pay_fire_i    (pay_fire),
    .active_i      (active_q),
    .hdr_zero_i    (hdr_zero),
    .hdr_end_i     (hdr_end),
    .hdr_next_i    (hdr_next),
    .hdr_dup_i     (hdr_dup),
    .cfg_ok_i      (cfg_ok),
    .tlast_i       (s_axis_tlast_i),
    .length_error_i(length_error),
    .pkt_first_i   (pkt_first_q),
    .close_hold_i  (close_hold),
    .header_hold_i (header_hold),
    .valid_i       (s_axis_tvalid_i),
    .stray_fire_i  (stray_fire),
    .stray_i       (stray_q),
    .marked_i      (marked)
);
