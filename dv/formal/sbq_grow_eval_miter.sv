// =============================================================================
// sbq_grow_eval_miter.sv : growth evaluation against its M12 mutant
// =============================================================================

// The mutant copy is the same module renamed sbq_grow_eval_mutant. Both copies
// take the same inputs and start from the same state. They may differ only in
// the visited words written by the vertex whose second write-back cycle is
// running, and in visited read data that the forwarding history overrides.

module sbq_grow_eval_miter
  import sbq_pkg::*;
#(
    localparam sbq_cfg_t    Cfg    = sbq_cfg(3, 2),
    localparam int unsigned LayerW = Cfg.LAYER_W,
    localparam int unsigned RowW   = Cfg.ROW_W,
    localparam int unsigned ColW   = Cfg.COL_W,
    localparam int unsigned VtxW   = LayerW + RowW + ColW
) (
    input logic clk_i,

    // free stimulus
    input logic                 clear_i,
    input graph_e               graph_next_i,
    input logic   [   TagW-1:0] tag_next_i,
    input logic   [  DistW-1:0] d_next_i,
    input basis_e               basis_next_i,
    input logic   [ LayerW-1:0] layers_next_i,
    input logic                 lower_open_next_i,
    input logic                 upper_open_next_i,
    input logic   [WeightW-1:0] w_space_next_i,
    input logic   [WeightW-1:0] w_time_next_i,
    input logic                 scrub_valid_i,
    input logic   [   VtxW-1:0] scrub_vtx_i,
    input logic                 load_valid_i,
    input logic   [   VtxW-1:0] load_vtx_i,
    input logic                 pass_start_i,
    input logic                 halted_i,
    input logic                 pend_valid_i,
    input logic   [   VtxW-1:0] pend_vtx_i,
    input logic                 pend_active_i,
    input logic   [        3:0] pend_height_i,

    // slab weights of the evaluated vertex
    input logic [CircuitDirs-1:0][WeightW-1:0] weight_i
);

  // ===========================================================================
  // Sizes, as in sbq_grow_eval
  // ===========================================================================

  localparam int unsigned Half = Cfg.HALF;
  localparam int unsigned SupDepth = (Cfg.LAYERS_MAX + 1) * Half * ((Half + 1) / 2);
  localparam int unsigned Qh = (Half + 1) / 2;
  localparam int unsigned VisBanks = 8;
  localparam int unsigned VisDepth = (Cfg.LAYERS_MAX + 2) / 2 * Half * Qh;

  typedef struct packed {
    logic [LayerW-1:0] layer;
    logic [RowW-1:0]   i;
    logic [ColW-1:0]   jh;
  } vertex_t;

  // ===========================================================================
  // Reset and window
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // The engine latches the window at dispatch, with a clear, while the stage
  // is idle. The vertex offered in that cycle is dropped by the clear.
  graph_e               graph_q;
  logic   [   TagW-1:0] tag_q;
  logic   [  DistW-1:0] d_q;
  basis_e               basis_q;
  logic   [ LayerW-1:0] layers_q;
  logic                 lower_open_q;
  logic                 upper_open_q;
  logic   [WeightW-1:0] w_space_q;
  logic   [WeightW-1:0] w_time_q;
  logic                 busy;
  logic                 write_busy;

  always_ff @(posedge clk_i) begin
    if (clear_i && !busy) begin
      graph_q      <= graph_next_i;
      tag_q        <= tag_next_i;
      d_q          <= d_next_i;
      basis_q      <= basis_next_i;
      layers_q     <= layers_next_i;
      lower_open_q <= lower_open_next_i;
      upper_open_q <= upper_open_next_i;
      w_space_q    <= w_space_next_i;
      w_time_q     <= w_time_next_i;
    end
  end

  // ===========================================================================
  // The two copies
  // ===========================================================================

  logic                   gold_busy;
  logic                   gold_read_busy;
  logic                   gold_write_busy;
  logic                   gold_pend_pop;
  logic                   gold_eval_valid;
  logic [            3:0] gold_full_count;
  logic [            3:0] gold_eval_links;
  logic                   gold_record_valid;
  logic [       VtxW-1:0] gold_record_x;
  logic [CircuitDirs-1:0] gold_record_take;
  logic                   gold_record_self;
  logic [CircuitDirs-1:0] gold_record_full;

  logic                   mutant_busy;
  logic                   mutant_read_busy;
  logic                   mutant_write_busy;
  logic                   mutant_pend_pop;
  logic                   mutant_eval_valid;
  logic [            3:0] mutant_full_count;
  logic [            3:0] mutant_eval_links;
  logic                   mutant_record_valid;
  logic [       VtxW-1:0] mutant_record_x;
  logic [CircuitDirs-1:0] mutant_record_take;
  logic                   mutant_record_self;
  logic [CircuitDirs-1:0] mutant_record_full;

  assign busy       = gold_busy;
  assign write_busy = gold_write_busy;

  // the growth unit accepts every evaluated vertex
  sbq_grow_eval #(
      .Cfg(Cfg)
  ) u_gold (
      .clk_i              (clk_i),
      .rst_ni             (!first_q),
      .clear_i            (clear_i),
      .graph_i            (graph_q),
      .tag_i              (tag_q),
      .d_i                (d_q),
      .basis_i            (basis_q),
      .layers_i           (layers_q),
      .lower_open_i       (lower_open_q),
      .upper_open_i       (upper_open_q),
      .w_space_i          (w_space_q),
      .w_time_i           (w_time_q),
      .scrub_valid_i      (scrub_valid_i),
      .scrub_vtx_i        (scrub_vtx_i),
      .load_valid_i       (load_valid_i),
      .load_vtx_i         (load_vtx_i),
      .pass_start_i       (pass_start_i),
      .halted_i           (halted_i),
      .busy_o             (gold_busy),
      .read_busy_o        (gold_read_busy),
      .write_busy_o       (gold_write_busy),
      .pend_valid_i       (pend_valid_i),
      .pend_vtx_i         (pend_vtx_i),
      .pend_active_i      (pend_active_i),
      .pend_height_i      (pend_height_i),
      .pend_pop_o         (gold_pend_pop),
      // weight reads are the same in both copies
      // verilator lint_off PINCONNECTEMPTY
      .weight_first_o     (),
      .weight_second_o    (),
      .weight_plaq_o      (),
      // verilator lint_on PINCONNECTEMPTY
      .weight_i           (weight_i),
      .eval_valid_o       (gold_eval_valid),
      .eval_accept_i      (gold_eval_valid),
      .eval_links_o       (gold_eval_links),
      .record_valid_o     (gold_record_valid),
      .record_x_o         (gold_record_x),
      .record_take_o      (gold_record_take),
      .record_self_o      (gold_record_self),
      .record_full_o      (gold_record_full),
      .record_full_count_o(gold_full_count)
  );

  sbq_grow_eval_mutant #(
      .Cfg(Cfg)
  ) u_mutant (
      .clk_i              (clk_i),
      .rst_ni             (!first_q),
      .clear_i            (clear_i),
      .graph_i            (graph_q),
      .tag_i              (tag_q),
      .d_i                (d_q),
      .basis_i            (basis_q),
      .layers_i           (layers_q),
      .lower_open_i       (lower_open_q),
      .upper_open_i       (upper_open_q),
      .w_space_i          (w_space_q),
      .w_time_i           (w_time_q),
      .scrub_valid_i      (scrub_valid_i),
      .scrub_vtx_i        (scrub_vtx_i),
      .load_valid_i       (load_valid_i),
      .load_vtx_i         (load_vtx_i),
      .pass_start_i       (pass_start_i),
      .halted_i           (halted_i),
      .busy_o             (mutant_busy),
      .read_busy_o        (mutant_read_busy),
      .write_busy_o       (mutant_write_busy),
      .pend_valid_i       (pend_valid_i),
      .pend_vtx_i         (pend_vtx_i),
      .pend_active_i      (pend_active_i),
      .pend_height_i      (pend_height_i),
      .pend_pop_o         (mutant_pend_pop),
      // weight reads are the same in both copies
      // verilator lint_off PINCONNECTEMPTY
      .weight_first_o     (),
      .weight_second_o    (),
      .weight_plaq_o      (),
      // verilator lint_on PINCONNECTEMPTY
      .weight_i           (weight_i),
      .eval_valid_o       (mutant_eval_valid),
      .eval_accept_i      (mutant_eval_valid),
      .eval_links_o       (mutant_eval_links),
      .record_valid_o     (mutant_record_valid),
      .record_x_o         (mutant_record_x),
      .record_take_o      (mutant_record_take),
      .record_self_o      (mutant_record_self),
      .record_full_o      (mutant_record_full),
      .record_full_count_o(mutant_full_count)
  );

  // ===========================================================================
  // State of the two copies
  // ===========================================================================

  logic ports_same;
  logic regs_same;
  logic support_same;
  logic visited_same;
  logic all_same;

  assign ports_same = {
    gold_busy,
    gold_read_busy,
    gold_write_busy,
    gold_pend_pop,
    gold_eval_valid,
    gold_full_count,
    gold_eval_links,
    gold_record_valid,
    gold_record_x,
    gold_record_take,
    gold_record_self,
    gold_record_full
  } == {
    mutant_busy,
    mutant_read_busy,
    mutant_write_busy,
    mutant_pend_pop,
    mutant_eval_valid,
    mutant_full_count,
    mutant_eval_links,
    mutant_record_valid,
    mutant_record_x,
    mutant_record_take,
    mutant_record_self,
    mutant_record_full
  };

  // every register except the visited read data and first-cycle words
  assign regs_same = u_gold.read_valid_q == u_mutant.read_valid_q &&
      u_gold.read_phase_q == u_mutant.read_phase_q &&
      u_gold.data_valid_q == u_mutant.data_valid_q && u_gold.data_q == u_mutant.data_q &&
      u_gold.sup_rdata_q == u_mutant.sup_rdata_q &&
      u_gold.eval_valid_q == u_mutant.eval_valid_q && u_gold.read_q == u_mutant.read_q &&
      u_gold.eval_q == u_mutant.eval_q && u_gold.early_sup_q == u_mutant.early_sup_q &&
      u_gold.hist_q == u_mutant.hist_q && u_gold.hist_old_q == u_mutant.hist_old_q &&
      u_gold.forward_q == u_mutant.forward_q && u_gold.vis_fwd_q == u_mutant.vis_fwd_q &&
      u_gold.write_valid_q == u_mutant.write_valid_q &&
      u_gold.write_phase_q == u_mutant.write_phase_q;

  logic [         3:0][SupDepth-1:0] owner_word_same;
  logic [VisBanks-1:0][VisDepth-1:0] visit_word_same;
  logic [         3:0]               support_rdata_same;
  logic [         3:0]               owner_buffer_same;
  logic [VisBanks-1:0]               visit_rdata_same;

  for (genvar b = 0; b < 4; b++) begin : g_owner_same
    for (genvar w = 0; w < SupDepth; w++) begin : g_word
      assign owner_word_same[b][w] = u_gold.g_sup_bank[b].u_ram.g_flops.mem_q[w] ==
          u_mutant.g_sup_bank[b].u_ram.g_flops.mem_q[w];
    end
    // the support banks are macro-shaped at D_MAX 3, with a write buffer
    assign owner_buffer_same[b] =
        u_gold.g_sup_bank[b].u_ram.g_buffer.buffer_valid_q ==
        u_mutant.g_sup_bank[b].u_ram.g_buffer.buffer_valid_q &&
        u_gold.g_sup_bank[b].u_ram.g_buffer.buffer_word_q ==
        u_mutant.g_sup_bank[b].u_ram.g_buffer.buffer_word_q &&
        u_gold.g_sup_bank[b].u_ram.g_buffer.buffer_lanes_q ==
        u_mutant.g_sup_bank[b].u_ram.g_buffer.buffer_lanes_q &&
        u_gold.g_sup_bank[b].u_ram.g_buffer.buffer_data_q ==
        u_mutant.g_sup_bank[b].u_ram.g_buffer.buffer_data_q &&
        u_gold.g_sup_bank[b].u_ram.g_buffer.overlay_select_q ==
        u_mutant.g_sup_bank[b].u_ram.g_buffer.overlay_select_q &&
        u_gold.g_sup_bank[b].u_ram.g_buffer.overlay_q ==
        u_mutant.g_sup_bank[b].u_ram.g_buffer.overlay_q &&
        u_gold.g_sup_bank[b].u_ram.g_flops.rdata_q ==
        u_mutant.g_sup_bank[b].u_ram.g_flops.rdata_q;
    assign support_rdata_same[b] = u_gold.sup_rdata[b] == u_mutant.sup_rdata[b];
  end

  for (genvar b = 0; b < VisBanks; b++) begin : g_visit_same
    for (genvar w = 0; w < VisDepth; w++) begin : g_word
      assign visit_word_same[b][w] = u_gold.g_visit_bank[b].u_ram.g_flops.mem_q[w] ==
          u_mutant.g_visit_bank[b].u_ram.g_flops.mem_q[w];
    end
    assign visit_rdata_same[b] = u_gold.vis_rdata[b] == u_mutant.vis_rdata[b];
  end

  assign support_same = (&owner_word_same) && (&owner_buffer_same) && (&support_rdata_same);
  assign visited_same = &visit_word_same;
  assign all_same = regs_same && support_same && visited_same && (&visit_rdata_same) &&
      u_gold.vis_rdata_q == u_mutant.vis_rdata_q && u_gold.early_vis_q == u_mutant.early_vis_q;

  // ===========================================================================
  // Geometry of the stored vertices
  // ===========================================================================

  // Forwarding matches far ends by vertex offsets while the memories match
  // them by bank and index, so every stored vertex must carry the far ends of
  // its own coordinates. Without this the induction starts from a history
  // entry whose visited addresses disagree with its offsets.
  localparam int unsigned Dirs = CircuitDirs;
  localparam int unsigned Stores = 5;
  localparam int unsigned VisAW = sbq_clog2(VisDepth);

  logic [Stores-1:0]                      store_valid;
  logic [Stores-1:0][VtxW-1:0]            store_x;
  logic [Stores-1:0][Dirs-1:0]            store_exists;
  logic [Stores-1:0][Dirs-1:0]            store_far_real;
  logic [Stores-1:0][Dirs-1:0][      2:0] store_vis_bank;
  logic [Stores-1:0][Dirs-1:0][VisAW-1:0] store_vis_index;
  logic [Stores-1:0]                      store_geometry_same;

  assign store_valid = {
    u_gold.hist_old_q.valid,
    u_gold.hist_q.valid,
    u_gold.eval_valid_q,
    u_gold.data_valid_q,
    u_gold.read_valid_q
  };
  assign store_x = {
    u_gold.hist_old_q.info.x,
    u_gold.hist_q.info.x,
    u_gold.eval_q.x,
    u_gold.data_q.x,
    u_gold.read_q.x
  };
  assign store_exists = {
    u_gold.hist_old_q.info.exists,
    u_gold.hist_q.info.exists,
    u_gold.eval_q.exists,
    u_gold.data_q.exists,
    u_gold.read_q.exists
  };
  assign store_far_real = {
    u_gold.hist_old_q.info.far_real,
    u_gold.hist_q.info.far_real,
    u_gold.eval_q.far_real,
    u_gold.data_q.far_real,
    u_gold.read_q.far_real
  };
  assign store_vis_bank = {
    u_gold.hist_old_q.info.vis_bank,
    u_gold.hist_q.info.vis_bank,
    u_gold.eval_q.vis_bank,
    u_gold.data_q.vis_bank,
    u_gold.read_q.vis_bank
  };
  assign store_vis_index = {
    u_gold.hist_old_q.info.vis_index,
    u_gold.hist_q.info.vis_index,
    u_gold.eval_q.vis_index,
    u_gold.data_q.vis_index,
    u_gold.read_q.vis_index
  };

  // code of each lane in the growth order of the mode
  function automatic dir_e lane_code(graph_e graph, int unsigned k);
    if (graph == GraphCircuit) return CircuitLaneDir[k];
    return (k < PhenDirs) ? PhenLaneDir[k%PhenDirs] : DirNone;
  endfunction

  function automatic logic [VisAW-1:0] far_vis_index(logic [VtxW-1:0] vtx);
    vertex_t v;
    v = vertex_t'(vtx);
    return VisAW'(v.layer >> 1) * VisAW'(Half * Qh) + VisAW'(v.i >> 1) * VisAW'(Qh) +
        VisAW'(v.jh >> 1);
  endfunction

  for (genvar s = 0; s < Stores; s++) begin : g_store
    logic [Dirs-1:0]           exists;
    logic [Dirs-1:0][VtxW-1:0] far;
    logic [Dirs-1:0]           far_boundary;
    logic [Dirs-1:0]           same;

    for (genvar k = 0; k < Dirs; k++) begin : g_dir
      vertex_t             far_vtx;
      logic    [VisAW-1:0] far_index;

      sbq_edge_geo #(
          .Cfg(Cfg)
      ) u_geo (
          .circuit_i     (graph_q == GraphCircuit),
          .d_i           (d_q),
          .basis_i       (basis_q),
          .layers_i      (layers_q),
          .lower_open_i  (lower_open_q),
          .upper_open_i  (upper_open_q),
          .vtx_i         (store_x[s]),
          .code_i        (lane_code(graph_q, k)),
          .exists_o      (exists[k]),
          .far_o         (far[k]),
          .far_boundary_o(far_boundary[k]),
          // edge outputs are not needed for a far end
          // verilator lint_off PINCONNECTEMPTY
          .owner_o       (),
          .slot_o        (),
          .inter_o       (),
          .data_valid_o  (),
          .data_r_o      (),
          .data_c_o      ()
          // verilator lint_on PINCONNECTEMPTY
      );

      assign far_vtx = vertex_t'(far[k]);
      assign far_index = far_vis_index(far[k]);
      assign same[k] = store_exists[s][k] == exists[k] &&
          store_far_real[s][k] == (exists[k] && !far_boundary[k]) &&
          store_vis_bank[s][k] == {far_vtx.layer[0], far_vtx.i[0], far_vtx.i[1] ^ far_vtx.jh[0]} &&
          store_vis_index[s][k] == (store_far_real[s][k] ? far_index : '0);
    end

    assign store_geometry_same[s] = &same;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  function automatic logic vertex_in_window(logic [VtxW-1:0] vtx);
    vertex_t          v;
    logic    [ColW:0] col;
    v   = vertex_t'(vtx);
    col = {v.jh, (basis_q == BasisX) ? v.i[0] : !v.i[0]};
    return v.layer < layers_q && 32'(v.i) <= 32'(d_q) && 32'(col) <= 32'(d_q);
  endfunction

  function automatic logic vertex_in_memory(logic [VtxW-1:0] vtx);
    vertex_t v;
    v = vertex_t'(vtx);
    return 32'(v.layer) <= Cfg.LAYERS_MAX && 32'(v.i) <= Cfg.D_MAX && 32'(v.jh) < Half;
  endfunction

  always_comb begin
    if (first_q) begin
      assume (all_same);
    end

    // window: an odd distance up to D_MAX, one to LAYERS_MAX layers
    assume (d_q[0] && d_q >= DistW'(3) && 32'(d_q) <= Cfg.D_MAX);
    assume (layers_q != '0 && 32'(layers_q) <= Cfg.LAYERS_MAX);

    // Frontier vertices lie in the window. Scrub and load writes never meet a
    // growth write-back, and a pass starts only from rest.
    if (pend_valid_i) assume (vertex_in_window(pend_vtx_i));
    if (scrub_valid_i) assume (!write_busy && vertex_in_memory(scrub_vtx_i));
    if (load_valid_i) assume (!write_busy && !scrub_valid_i && vertex_in_window(load_vtx_i));
    if (pass_start_i) assume (!busy);

    // An abort clear during a write-back leaves words of the aborted tag,
    // which the engine rewrites before that tag comes round again.
    if (clear_i) assume (!write_busy);
  end

  // ===========================================================================
  // Equivalence and its invariants
  // ===========================================================================

  always_comb begin
    if (!first_q) begin
      assert (ports_same);
      assert (regs_same);
      assert (support_same);
      // visited words differ only while the second write-back cycle runs
      if (!(u_gold.write_valid_q && u_gold.write_phase_q)) assert (visited_same);
      // stored vertices lie in the window and carry their own far ends
      for (int s = 0; s < Stores; s++) begin
        if (store_valid[s]) begin
          assert (vertex_in_window(store_x[s]));
          assert (store_geometry_same[s]);
        end
      end
    end
  end

  // memory addresses stay within each array
  always_comb begin
    if (!first_q) begin
      for (int b = 0; b < 4; b++) begin
        if (u_gold.sup_re[b]) assert (32'(u_gold.sup_raddr[b]) < SupDepth);
        if (u_gold.sup_we[b]) assert (32'(u_gold.sup_waddr[b]) < SupDepth);
      end
      for (int b = 0; b < VisBanks; b++) begin
        if (u_gold.vis_re[b]) assert (32'(u_gold.vis_raddr[b]) < VisDepth);
        if (u_gold.vis_we[b]) assert (32'(u_gold.vis_waddr[b]) < VisDepth);
        if (u_mutant.vis_we[b]) assert (32'(u_mutant.vis_waddr[b]) < VisDepth);
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // raw visited word of each direction at the evaluation, before forwarding
  logic [CircuitDirs-1:0] raw_differ;

  always_comb begin
    logic [TagW:0] gold_word;
    logic [TagW:0] mutant_word;
    for (int unsigned k = 0; k < CircuitDirs; k++) begin
      // owned codes are read in the second cycle
      if (lane_code(graph_q, k) >= DirDr) begin
        gold_word   = u_gold.vis_rdata_q[u_gold.eval_q.vis_bank[k]];
        mutant_word = u_mutant.vis_rdata_q[u_mutant.eval_q.vis_bank[k]];
      end else begin
        gold_word   = u_gold.early_vis_q[k];
        mutant_word = u_mutant.early_vis_q[k];
      end
      raw_differ[k] = u_gold.eval_q.far_real[k] && gold_word != mutant_word;
    end
  end

  always_comb begin
    if (!first_q) begin
      cover (!visited_same);
      cover (gold_eval_valid && raw_differ != '0);
    end
  end

endmodule
