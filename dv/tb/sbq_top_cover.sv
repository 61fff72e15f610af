// =============================================================================
// sbq_top_cover.sv : decoder cover points of the test plan
// =============================================================================

module sbq_top_cover #(
    parameter int unsigned NumEngines = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  presetn_i,
    // dispatch
    input logic [NumEngines-1:0] dispatch_valid_i,
    input logic [           1:0] dispatch_kind_i,
    input logic                  dispatch_basis_i,
    input logic                  dispatch_graph_i,
    input logic                  dispatch_bank_i,
    input logic [NumEngines-1:0] engine_idle_i,
    // slab streams
    input logic [           1:0] stream_take_i,
    input logic [           1:0] stream_busy_i,
    // final results
    input logic                  final_valid_i,
    input logic [           5:0] final_flags_i,
    // commit stream
    input logic                  strobe_i,
    input logic                  cmt_tready_i,
    // ingest parser
    input logic [           1:0] ingest_state_i,
    input logic                  ingest_active_i,
    // weight table
    input logic                  table_judge_i,
    input logic                  table_refuse_i,
    input logic                  table_write_i,
    input logic                  table_half_i,
    input logic                  table_bank_i,
    input logic                  table_open_i,
    input logic                  table_low_zero_i,
    input logic                  table_high_zero_i,
    input logic                  table_held_i,
    input logic [           1:0] table_live_i,
    input logic                  latch_valid_i,
    input logic                  latch_bank_i,
    input logic                  release_valid_i,
    input logic                  release_bank_i,
    input logic                  round0_i,
    input logic                  round0_graph_i
);

  // ===========================================================================
  // Encodings
  // ===========================================================================

  localparam logic [1:0] KindA = 2'd0;
  localparam logic [1:0] KindB = 2'd1;
  localparam logic [1:0] KindF = 2'd2;

  localparam logic [1:0] StPayload = 2'd1;
  localparam logic [1:0] StDrop = 2'd2;

  // flag positions of a final result
  localparam int unsigned FlagOverflow = 0;
  localparam int unsigned FlagNotDecoded = 1;
  localparam int unsigned FlagDuplicated = 2;
  localparam int unsigned FlagVoted = 3;
  localparam int unsigned FlagMismatch = 4;
  localparam int unsigned FlagAborted = 5;

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  logic [3:0] copies;

  assign copies = 4'($countones(dispatch_valid_i));

  covergroup cg_dispatch;
    option.per_instance = 0;
    cp_kind: coverpoint dispatch_kind_i {bins a = {KindA}; bins b = {KindB}; bins f = {KindF};}
    cp_basis: coverpoint dispatch_basis_i {bins x = {1'b0}; bins z = {1'b1};}
    cp_copies: coverpoint copies {bins one = {1}; bins two = {2}; bins three = {3};}
    x_kind_basis: cross cp_kind, cp_basis;
  endgroup

  // ===========================================================================
  // Final results
  // ===========================================================================

  covergroup cg_final;
    option.per_instance = 0;
    cp_overflow: coverpoint final_flags_i[FlagOverflow] {bins hit = {1};}
    cp_not_decoded: coverpoint final_flags_i[FlagNotDecoded] {bins hit = {1};}
    cp_duplicated: coverpoint final_flags_i[FlagDuplicated] {bins hit = {1};}
    cp_voted: coverpoint final_flags_i[FlagVoted] {bins hit = {1};}
    cp_mismatch: coverpoint final_flags_i[FlagMismatch] {bins hit = {1};}
    cp_aborted: coverpoint final_flags_i[FlagAborted] {bins hit = {1};}
  endgroup

  // ===========================================================================
  // Commit stream at the release cycle
  // ===========================================================================

  covergroup cg_release;
    option.per_instance = 0;
    cp_ready: coverpoint cmt_tready_i {bins ready = {1'b1}; bins stalled = {1'b0};}
  endgroup

  // ===========================================================================
  // Resets against the ingest parser
  // ===========================================================================

  // The parser state is the one of the cycle before the pin fell, because the
  // core reset clears the parser a few cycles after it.
  typedef enum logic [1:0] {
    ResetCore = 2'd0,
    ResetApb  = 2'd1
  } reset_kind_e;

  typedef enum logic [1:0] {
    SeenIdle    = 2'd0,
    SeenHeader  = 2'd1,
    SeenPayload = 2'd2,
    SeenDrop    = 2'd3
  } parse_seen_e;

  reset_kind_e reset_kind;
  parse_seen_e parse_seen;
  logic        armed;
  logic        core_pin_q;
  logic        apb_pin_q;

  covergroup cg_reset;
    option.per_instance = 0;
    cp_kind: coverpoint reset_kind {bins core = {ResetCore}; bins apb = {ResetApb};}
    cp_state: coverpoint parse_seen {
      bins header_idle = {SeenIdle};
      bins header_active = {SeenHeader};
      bins payload = {SeenPayload};
      bins drop = {SeenDrop};
    }
    x_kind_state: cross cp_kind, cp_state;
  endgroup

  // ===========================================================================
  // Weight table
  // ===========================================================================

  // Reasons of a refused WT_DATA access, judged in its setup phase
  logic table_closed;
  logic table_zero;
  logic table_unpaired;
  logic table_live;
  logic table_latch_cycle;

  assign table_closed = !table_open_i;
  assign table_zero = table_write_i && (table_half_i ? table_high_zero_i : table_low_zero_i);
  assign table_unpaired = table_write_i && table_half_i && !table_held_i;
  assign table_live = table_write_i && table_live_i[table_bank_i];
  assign table_latch_cycle = table_write_i && !table_live_i[table_bank_i] && latch_valid_i &&
      (latch_bank_i == table_bank_i);

  covergroup cg_table_refusal;
    option.per_instance = 0;
    cp_closed: coverpoint table_closed {bins hit = {1'b1};}
    cp_zero: coverpoint table_zero {bins hit = {1'b1};}
    cp_unpaired: coverpoint table_unpaired {bins hit = {1'b1};}
    cp_live: coverpoint table_live {bins hit = {1'b1};}
    cp_latch_cycle: coverpoint table_latch_cycle {bins hit = {1'b1};}
    cp_bank: coverpoint table_bank_i {bins bank0 = {1'b0}; bins bank1 = {1'b1};}
    x_live_bank: cross cp_live, cp_bank;
    x_latch_cycle_bank: cross cp_latch_cycle, cp_bank;
  endgroup

  // GRAPH of each round-0 header against the one before it
  logic       graph_seen_q;
  logic       graph_prev_q;
  logic [1:0] graph_change;

  assign graph_change = {graph_prev_q, round0_graph_i};

  covergroup cg_graph;
    option.per_instance = 0;
    cp_change: coverpoint graph_change iff (graph_seen_q) {
      bins to_circuit = {2'b01}; bins to_phenomenological = {2'b10};
    }
  endgroup

  // ===========================================================================
  // Weight banks and slab streams
  // ===========================================================================

  typedef enum logic [1:0] {
    BankLatch   = 2'd0,
    BankStream  = 2'd1,
    BankRelease = 2'd2
  } bank_use_e;

  bank_use_e bank_use;
  logic      bank_used;
  logic      stream_basis;

  covergroup cg_bank;
    option.per_instance = 0;
    cp_use: coverpoint bank_use {
      bins latch = {BankLatch}; bins stream = {BankStream}; bins release_bank = {BankRelease};
    }
    cp_bank: coverpoint bank_used {bins bank0 = {1'b0}; bins bank1 = {1'b1};}
    x_use_bank: cross cp_use, cp_bank;
  endgroup

  covergroup cg_stream_start;
    option.per_instance = 0;
    cp_basis: coverpoint stream_basis {bins x = {1'b0}; bins z = {1'b1};}
  endgroup

  covergroup cg_streams;
    option.per_instance = 0;
    cp_open: coverpoint stream_busy_i {
      bins x_only = {2'b01}; bins z_only = {2'b10}; bins both = {2'b11};
    }
  endgroup

  // ===========================================================================
  // Modes of the windows in flight
  // ===========================================================================

  // An engine holds a window from its dispatch until it is idle again. Its
  // own busy state is not used, because it also spans the scrub after reset.
  logic [NumEngines-1:0] engine_circuit_q;
  logic [NumEngines-1:0] engine_held_q;
  logic [NumEngines-1:0] engine_idle_q;
  logic [           1:0] modes_busy;

  assign modes_busy = {
    (engine_held_q & engine_circuit_q) != '0, (engine_held_q & ~engine_circuit_q) != '0
  };

  covergroup cg_modes;
    option.per_instance = 0;
    cp_busy: coverpoint modes_busy {
      bins phenomenological = {2'b01}; bins circuit = {2'b10}; bins both = {2'b11};
    }
  endgroup

  cg_dispatch      dispatch_cg = new();
  cg_final         final_cg = new();
  cg_release       release_cg = new();
  cg_reset         reset_cg = new();
  cg_table_refusal table_refusal_cg = new();
  cg_graph         graph_cg = new();
  cg_bank          bank_cg = new();
  cg_stream_start  stream_start_cg = new();
  cg_streams       streams_cg = new();
  cg_modes         modes_cg = new();

  // Testbench state: armed once both resets have been seen high, so that the
  // reset at power-up is not counted.
  initial begin
    armed      = 1'b0;
    core_pin_q = 1'b0;
    apb_pin_q  = 1'b0;
  end

  // The reset kind is set just before each sample, so it is assigned at once.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    core_pin_q <= rst_ni;
    apb_pin_q  <= presetn_i;
    if (rst_ni && presetn_i) armed <= 1'b1;
    if (armed && core_pin_q && !rst_ni) begin
      reset_kind = ResetCore;
      reset_cg.sample();
    end
    if (armed && apb_pin_q && !presetn_i) begin
      reset_kind = ResetApb;
      reset_cg.sample();
    end
    if (rst_ni && latch_valid_i) begin
      bank_use  = BankLatch;
      bank_used = latch_bank_i;
      bank_cg.sample();
    end
    if (rst_ni && release_valid_i) begin
      bank_use  = BankRelease;
      bank_used = release_bank_i;
      bank_cg.sample();
    end
    for (int b = 0; b < 2; b++) begin
      if (rst_ni && stream_take_i[b] && dispatch_graph_i) begin
        bank_use     = BankStream;
        bank_used    = dispatch_bank_i;
        stream_basis = b[0];
        bank_cg.sample();
        stream_start_cg.sample();
      end
    end
    unique case (ingest_state_i)
      StPayload: parse_seen <= SeenPayload;
      StDrop:    parse_seen <= SeenDrop;
      default:   parse_seen <= ingest_active_i ? SeenHeader : SeenIdle;
    endcase
  end
  /* verilator lint_on BLKSEQ */

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (dispatch_valid_i != '0) dispatch_cg.sample();
      if (final_valid_i) final_cg.sample();
      if (strobe_i) release_cg.sample();
      if (round0_i) graph_cg.sample();
      if (stream_busy_i != '0) streams_cg.sample();
      if (engine_held_q != '0) modes_cg.sample();
    end
    if (presetn_i && table_judge_i && table_refuse_i) table_refusal_cg.sample();
  end

  initial graph_seen_q = 1'b0;
  initial begin
    engine_circuit_q = '0;
    engine_held_q    = '0;
    engine_idle_q    = '1;
  end

  always @(posedge clk_i) begin
    engine_idle_q <= engine_idle_i;
    for (int e = 0; e < NumEngines; e++) begin
      if (!rst_ni) begin
        engine_held_q[e] <= 1'b0;
      end else if (dispatch_valid_i[e]) begin
        engine_held_q[e]    <= 1'b1;
        engine_circuit_q[e] <= dispatch_graph_i;
      end else if (engine_idle_i[e] && !engine_idle_q[e]) begin
        engine_held_q[e] <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (round0_i) begin
      graph_seen_q <= 1'b1;
      graph_prev_q <= round0_graph_i;
    end
  end

endmodule

bind sbq_top sbq_top_cover #(
    .NumEngines(NumEngines)
) u_top_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .presetn_i        (presetn_i),
    .dispatch_valid_i (dispatch_valid),
    .dispatch_kind_i  (dispatch.kind),
    .dispatch_basis_i (dispatch.basis),
    .dispatch_graph_i (dispatch.graph == sbq_pkg::GraphCircuit),
    .dispatch_bank_i  (dispatch_bank),
    .engine_idle_i    (sched_idle),
    .stream_take_i    (rd_req_valid & rd_req_ready),
    .stream_busy_i    ({slab_owners[1] != '0, slab_owners[0] != '0}),
    .final_valid_i    (final_valid),
    .final_flags_i    (final_result.flags),
    .strobe_i         (flip_strobe_o),
    .cmt_tready_i     (m_axis_cmt_tready),
    .ingest_state_i   (u_ingest.state_q),
    .ingest_active_i  (u_ingest.active_q),
    .table_judge_i    (u_regs.capture && u_regs.table_data),
    .table_refuse_i   (wt_refuse),
    .table_write_i    (wt_req.write),
    .table_half_i     (wt_req.half),
    .table_bank_i     (wt_req.bank),
    .table_open_i     (u_weight_table.core_open_i),
    .table_low_zero_i (u_weight_table.low_zero),
    .table_high_zero_i(u_weight_table.high_zero),
    .table_held_i     (u_weight_table.stage_valid_q),
    .table_live_i     ({wt_count_core[1] != '0, wt_count_core[0] != '0}),
    .latch_valid_i    (wt_latch_valid),
    .latch_bank_i     (wt_latch_bank),
    .release_valid_i  (wt_release_valid),
    .release_bank_i   (wt_release_bank),
    .round0_i         (u_ingest.hdr_fire && u_ingest.hdr_zero),
    .round0_graph_i   (u_ingest.xcfg_i.graph)
);
