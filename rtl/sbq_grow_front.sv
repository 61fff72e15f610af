// =============================================================================
// sbq_grow_front.sv : frontier lists, reader and activity lookups
// =============================================================================

`include "sbq_assert.svh"

module sbq_grow_front #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    parameter type vtx_t = logic [Cfg.LAYER_W+Cfg.ROW_W+Cfg.COL_W-1:0],
    parameter int unsigned HeightW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // window
    input logic                                 clear_i,
    input sbq_pkg::graph_e                      graph_i,
    input logic            [sbq_pkg::DistW-1:0] d_i,
    input sbq_pkg::basis_e                      basis_i,
    input logic            [   Cfg.LAYER_W-1:0] layers_i,
    input logic                                 lower_open_i,
    input logic                                 upper_open_i,

    // pass control
    input  logic pass_start_i,
    input  logic growing_i,
    input  logic halted_i,
    input  logic flush_i,
    input  logic swap_i,
    output logic front_empty_o,
    output vtx_t front_head_o,
    output logic finds_idle_o,
    output logic lookup_busy_o,

    // loaded defects, appended to the frontier
    input logic load_valid_i,
    input vtx_t load_vtx_i,

    // evaluated vertex, appended to the next frontier
    input logic                            record_valid_i,
    input vtx_t                            record_x_i,
    input logic [sbq_pkg::CircuitDirs-1:0] record_take_i,
    input logic                            record_self_i,

    // root lookup for the activity test
    output logic find_valid_o,
    input logic find_ready_i,
    output vtx_t find_vtx_o,
    input logic find_rsp_valid_i,
    input logic find_rsp_parity_i,
    input logic find_rsp_flag_i,
    input logic [HeightW-1:0] find_rsp_height_i,

    // answered vertices toward the evaluation
    output logic pend_valid_o,
    output logic pend_any_o,
    output vtx_t pend_vtx_o,
    output logic pend_active_o,
    output logic [HeightW-1:0] pend_height_o,
    input logic pend_pop_i
);

  import sbq_pkg::*;

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned Dirs = CircuitDirs;
  localparam int unsigned FrontDepth = Cfg.LAYERS_MAX * Cfg.S_MAX;
  localparam int unsigned FrontAW = sbq_clog2(FrontDepth);
  localparam int unsigned CountW = sbq_clog2(FrontDepth + 1);
  localparam int unsigned PendDepth = 8;
  localparam int unsigned PendW = 3;
  localparam int unsigned VfDepth = 4;
  localparam int unsigned VfW = 2;

  // next-frontier record: far ends taken, then the vertex itself
  typedef struct packed {
    vtx_t            x;
    logic [Dirs-1:0] take;
    logic            self;
  } front_rec_t;

  function automatic logic [Dirs-1:0] lowest_one(logic [Dirs-1:0] bits);
    return bits & (~bits + Dirs'(1));
  endfunction

  // code of a one-hot lane in the growth order of the mode
  function automatic dir_e dir_of(logic [Dirs-1:0] onehot, sbq_pkg::graph_e graph);
    dir_e dir;
    dir = DirNone;
    for (int unsigned k = 0; k < Dirs; k++) begin
      if (onehot[k] && graph == GraphCircuit) dir = CircuitLaneDir[k];
    end
    for (int unsigned k = 0; k < PhenDirs; k++) begin
      if (onehot[k] && graph != GraphCircuit) dir = PhenLaneDir[k];
    end
    return dir;
  endfunction

  // ===========================================================================
  // Frontier lists, ping-pong
  // ===========================================================================

  logic                     front_buf_q;
  logic       [ CountW-1:0] front_count_q;
  logic       [ CountW-1:0] next_count_q;

  logic       [        1:0] front_re;
  logic       [FrontAW-1:0] front_raddr;
  front_rec_t [        1:0] front_rdata;
  logic       [        1:0] front_we;
  logic       [FrontAW-1:0] front_waddr;
  front_rec_t               front_wdata;

  for (genvar b = 0; b < 2; b++) begin : g_front
    sbq_ram_1r1w #(
        .Depth(FrontDepth),
        .Width($bits(front_rec_t))
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (front_re[b]),
        .raddr_i(front_raddr),
        .rdata_o(front_rdata[b]),
        .we_i   (front_we[b]),
        .waddr_i(front_waddr),
        .wdata_i(front_wdata)
    );
  end

  // loads fill list 0, evaluated vertices the list of the next pass
  always_comb begin
    front_we    = '0;
    front_waddr = FrontAW'(next_count_q);
    front_wdata = '{x: record_x_i, take: record_take_i, self: record_self_i};
    if (load_valid_i) begin
      front_we[0] = 1'b1;
      front_waddr = FrontAW'(front_count_q);
      front_wdata = '{x: load_vtx_i, take: '0, self: 1'b1};
    end else if (record_valid_i) begin
      front_we[!front_buf_q] = (record_take_i != '0) || record_self_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_buf_q   <= 1'b0;
      front_count_q <= '0;
      next_count_q  <= '0;
    end else if (clear_i) begin
      front_buf_q   <= 1'b0;
      front_count_q <= '0;
      next_count_q  <= '0;
    end else if (pass_start_i) begin
      next_count_q <= '0;
    end else begin
      if (load_valid_i) front_count_q <= front_count_q + CountW'(1);
      if (record_valid_i && !load_valid_i && ((record_take_i != '0) || record_self_i)) begin
        next_count_q <= next_count_q + CountW'(1);
      end
      if (swap_i) begin
        front_buf_q   <= !front_buf_q;
        front_count_q <= next_count_q;
      end
    end
  end

  assign front_empty_o = front_count_q == '0;

  // ===========================================================================
  // First vertex of each list
  // ===========================================================================

  // A pass that the reservation stops before its first vertex expands no
  // list entry, so the first vertex of each list is kept aside for the growth
  // signature. It is the first far end taken by the first record, or the
  // record's own vertex when it took none.
  vtx_t            head_q;
  vtx_t            next_head_q;
  vtx_t            record_far;
  logic [Dirs-1:0] record_pick;

  assign record_pick = lowest_one(record_take_i);

  sbq_edge_geo #(
      .Cfg  (Cfg),
      .vtx_t(vtx_t)
  ) u_head_geo (
      .circuit_i     (graph_i == GraphCircuit),
      .d_i           (d_i),
      .basis_i       (basis_i),
      .layers_i      (layers_i),
      .lower_open_i  (lower_open_i),
      .upper_open_i  (upper_open_i),
      .vtx_i         (record_x_i),
      .code_i        (dir_of(record_pick, graph_i)),
      .far_o         (record_far),
      // edge outputs are not needed for a far end
      // verilator lint_off PINCONNECTEMPTY
      .exists_o      (),
      .far_boundary_o(),
      .owner_o       (),
      .slot_o        (),
      .inter_o       (),
      .data_valid_o  (),
      .data_r_o      (),
      .data_c_o      ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      next_head_q <= '0;
    end else if (!clear_i && !pass_start_i) begin
      if (load_valid_i && front_count_q == '0) head_q <= load_vtx_i;
      if (record_valid_i && !load_valid_i && ((record_take_i != '0) || record_self_i) &&
          next_count_q == '0) begin
        next_head_q <= (record_take_i != '0) ? record_far : record_x_i;
      end
      if (swap_i) head_q <= next_head_q;
    end
  end

  assign front_head_o = head_q;

  // ===========================================================================
  // Reader and expander
  // ===========================================================================

  logic       [ CountW-1:0] rd_index_q;
  logic                     rd_pending_q;
  logic                     rd_buf_q;
  logic                     land_valid_q;
  front_rec_t [        1:0] front_rdata_q;
  front_rec_t               land_rec;
  logic                     rec_valid;
  front_rec_t               rec;
  front_rec_t               rec_step;
  logic                     rec_done;
  logic                     rec_issue;
  logic                     first_issue;
  logic                     first_read;
  logic                     rec_flush;
  logic       [        1:0] rec_held;
  logic                     reader_done;
  logic       [   Dirs-1:0] rec_pick;
  vtx_t                     expand_far;

  logic       [      VfW:0] vf_count_q;
  vtx_t       [VfDepth-1:0] vf_q;
  logic       [    VfW-1:0] vf_head_q;
  logic       [    VfW-1:0] vf_tail_q;
  logic                     vf_push;
  logic                     vf_pop;
  vtx_t                     vf_push_vtx;

  assign rec_pick = lowest_one(rec.take);
  assign vf_push = rec_valid && (vf_count_q < (VfW + 1)'(VfDepth)) && !halted_i;
  assign rec_done = vf_push && ((rec.take == '0) || (rec.take == rec_pick && !rec.self));

  // A read is started only when its word has a register to land in. Two
  // reads are in flight behind the read data register, so a spare register
  // keeps one record per cycle while the expander keeps up.
  assign rec_issue = growing_i && !halted_i && (rd_index_q < front_count_q) &&
      3'(rec_held) + 3'(rd_pending_q) + 3'(land_valid_q) <= 3'd2;

  // The first record is read in the cycle the pass starts, a cycle ahead of
  // the reader, which makes up for the read data register. It is read in
  // every cycle between passes, so that the pass start stays off the list
  // address, and the words that no pass start follows are never used.
  assign first_issue = pass_start_i && !clear_i && front_count_q != '0;
  assign first_read = !growing_i && front_count_q != '0;
  assign reader_done = rd_index_q == front_count_q && !rd_pending_q && !land_valid_q &&
      rec_held == '0 && !rec_valid && vf_count_q == '0;

  sbq_edge_geo #(
      .Cfg  (Cfg),
      .vtx_t(vtx_t)
  ) u_expand_geo (
      .circuit_i     (graph_i == GraphCircuit),
      .d_i           (d_i),
      .basis_i       (basis_i),
      .layers_i      (layers_i),
      .lower_open_i  (lower_open_i),
      .upper_open_i  (upper_open_i),
      .vtx_i         (rec.x),
      .code_i        (dir_of(rec_pick, graph_i)),
      .far_o         (expand_far),
      // edge outputs are not needed for a far end
      // verilator lint_off PINCONNECTEMPTY
      .exists_o      (),
      .far_boundary_o(),
      .owner_o       (),
      .slot_o        (),
      .inter_o       (),
      .data_valid_o  (),
      .data_r_o      (),
      .data_c_o      ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign vf_push_vtx = (rec.take != '0) ? expand_far : rec.x;

  always_comb begin
    front_re    = '0;
    front_raddr = FrontAW'(rd_index_q);
    if (first_read) begin
      front_raddr           = '0;
      front_re[front_buf_q] = 1'b1;
    end else begin
      front_re[rd_buf_q] = rec_issue;
    end
  end

  // read data registers, both lists
  always_ff @(posedge clk_i) begin
    front_rdata_q <= front_rdata;
  end

  assign land_rec = front_rdata_q[rd_buf_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_index_q   <= '0;
      rd_pending_q <= 1'b0;
      rd_buf_q     <= 1'b0;
      land_valid_q <= 1'b0;
    end else if (rec_flush) begin
      rd_index_q   <= CountW'(first_issue);
      rd_pending_q <= first_issue;
      rd_buf_q     <= clear_i ? 1'b0 : front_buf_q;
      land_valid_q <= 1'b0;
    end else begin
      rd_pending_q <= rec_issue;
      land_valid_q <= rd_pending_q;
      if (rec_issue) rd_index_q <= rd_index_q + CountW'(1);
    end
  end

  // expanding record
  assign rec_flush = clear_i || pass_start_i || halted_i;
  assign rec_step  = '{x: rec.x, take: rec.take & ~rec_pick, self: rec.self};

  sbq_grow_land #(
      .rec_t(front_rec_t)
  ) u_land (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (rec_flush),
      .land_valid_i   (land_valid_q),
      .land_rec_i     (land_rec),
      .rec_valid_o    (rec_valid),
      .rec_o          (rec),
      .rec_done_i     (rec_done),
      .rec_step_i     (vf_push),
      .rec_step_data_i(rec_step),
      .held_o         (rec_held)
  );

  // vertex FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vf_count_q <= '0;
      vf_head_q  <= '0;
      vf_tail_q  <= '0;
    end else if (clear_i || pass_start_i) begin
      vf_count_q <= '0;
      vf_head_q  <= '0;
      vf_tail_q  <= '0;
    end else begin
      if (vf_push) vf_tail_q <= vf_tail_q + VfW'(1);
      if (vf_pop) vf_head_q <= vf_head_q + VfW'(1);
      vf_count_q <= vf_count_q + (VfW + 1)'(vf_push) - (VfW + 1)'(vf_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (vf_push) vf_q[vf_tail_q] <= vf_push_vtx;
  end

  // ===========================================================================
  // Activity lookups
  // ===========================================================================

  logic                              find_hold_q;
  logic                              find_fire;
  logic [      PendW:0]              pend_count_q;
  logic [      PendW:0]              out_count_q;
  vtx_t [PendDepth-1:0]              pend_vtx_q;
  logic [PendDepth-1:0]              pend_active_q;
  logic [PendDepth-1:0][HeightW-1:0] pend_height_q;
  logic [    PendW-1:0]              pend_head_q;
  logic [    PendW-1:0]              pend_tail_q;
  logic [    PendW-1:0]              pend_rsp_q;
  logic [      PendW:0]              pend_ready_q;

  // A request once shown is held until taken. A stop flushes the fusion
  // unit's jobs, so the request and every answer still owed are dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      find_hold_q <= 1'b0;
    end else if (clear_i || flush_i) begin
      find_hold_q <= 1'b0;
    end else begin
      find_hold_q <= find_valid_o && !find_ready_i;
    end
  end

  assign find_valid_o = find_hold_q || growing_i && !halted_i && (vf_count_q != '0) &&
      (pend_count_q < (PendW + 1)'(PendDepth));
  assign find_vtx_o = vf_q[vf_head_q];
  assign find_fire = find_valid_o && find_ready_i;
  assign vf_pop = find_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_count_q <= '0;
      out_count_q  <= '0;
      pend_head_q  <= '0;
      pend_tail_q  <= '0;
      pend_rsp_q   <= '0;
      pend_ready_q <= '0;
    end else if (clear_i) begin
      pend_count_q <= '0;
      out_count_q  <= '0;
      pend_head_q  <= '0;
      pend_tail_q  <= '0;
      pend_rsp_q   <= '0;
      pend_ready_q <= '0;
    end else begin
      out_count_q <= flush_i ? '0 :
          out_count_q + (PendW + 1)'(find_fire) - (PendW + 1)'(find_rsp_valid_i);
      if (halted_i) begin
        // owed answers dropped, pointers restart
        pend_count_q <= '0;
        pend_ready_q <= '0;
      end else begin
        if (find_fire) pend_tail_q <= pend_tail_q + PendW'(1);
        if (find_rsp_valid_i) pend_rsp_q <= pend_rsp_q + PendW'(1);
        if (pend_pop_i) pend_head_q <= pend_head_q + PendW'(1);
        pend_count_q <= pend_count_q + (PendW + 1)'(find_fire) - (PendW + 1)'(pend_pop_i);
        pend_ready_q <= pend_ready_q + (PendW + 1)'(find_rsp_valid_i) - (PendW + 1)'(pend_pop_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (find_fire) pend_vtx_q[pend_tail_q] <= vf_q[vf_head_q];
    if (find_rsp_valid_i) begin
      pend_active_q[pend_rsp_q] <= find_rsp_parity_i && !find_rsp_flag_i;
      pend_height_q[pend_rsp_q] <= find_rsp_height_i;
    end
  end

  assign pend_valid_o = pend_ready_q != '0 && !halted_i;
  assign pend_any_o = pend_ready_q != '0;
  assign pend_vtx_o = pend_vtx_q[pend_head_q];
  assign pend_active_o = pend_active_q[pend_head_q];
  assign pend_height_o = pend_height_q[pend_head_q];

  assign finds_idle_o = !growing_i ||
      !find_hold_q && (halted_i || reader_done && out_count_q == '0);
  assign lookup_busy_o = out_count_q != '0 || find_hold_q || pend_ready_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
  default disable iff (!sbq_checking);

  // lookups and lists
  response_expected :
  assert property (@(posedge clk_i) find_rsp_valid_i |-> out_count_q != '0);

  next_list_fits :
  assert property (@(posedge clk_i) 32'(next_count_q) <= FrontDepth);

  pop_has_answer :
  assert property (@(posedge clk_i) pend_pop_i |-> pend_valid_o);

  find_request_stable :
  assert property (@(posedge clk_i)
      find_valid_o && !find_ready_i && !halted_i && !clear_i && !flush_i |=>
      flush_i || find_valid_o && $stable(
      find_vtx_o
  ));

  // a pass starts between passes, where its first record is read
  first_read_at_start :
  assert property (@(posedge clk_i) first_issue |-> first_read);

  // the kept first vertex is the first one the reader expands
  logic first_push_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_push_q <= 1'b0;
    end else if (clear_i) begin
      first_push_q <= 1'b0;
    end else if (pass_start_i) begin
      first_push_q <= 1'b1;
    end else if (vf_push) begin
      first_push_q <= 1'b0;
    end
  end

  head_is_first_vertex :
  assert property (@(posedge clk_i) vf_push && first_push_q |-> vf_push_vtx == head_q);
`endif

endmodule
