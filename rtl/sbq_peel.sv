// =============================================================================
// sbq_peel.sv : peeling unit, tree edges to corrections
// =============================================================================

`include "sbq_assert.svh"

module sbq_peel #(
    parameter sbq_pkg::sbq_cfg_t Cfg          = sbq_pkg::SbqCfgDefault,
    parameter type               vtx_t        = logic,
    parameter type               fuse_edge_t  = logic,
    parameter type               correction_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // window start a cycle ahead, and memory scrub
    input logic                     clear_next_i,
    input logic [sbq_pkg::TagW-1:0] tag_i,
    input logic                     scrub_valid_i,
    input logic [    Cfg.VTX_W-1:0] scrub_addr_i,

    // window graph and geometry
    input sbq_pkg::graph_e                      graph_i,
    input logic            [sbq_pkg::DistW-1:0] d_i,
    input sbq_pkg::basis_e                      basis_i,
    input logic            [   Cfg.LAYER_W-1:0] layers_i,
    input logic                                 lower_open_i,
    input logic                                 upper_open_i,

    // loaded defects
    input logic init_valid_i,
    input vtx_t init_vtx_i,

    // tree edges from the fusion unit
    input  logic                          tree_valid_i,
    input  fuse_edge_t                    tree_edge_i,
    output logic       [Cfg.DEFECT_W-1:0] tree_count_o,

    // peeling
    input  logic start_i,
    output logic done_o,

    // root lookup for the peelable test
    output logic pfind_valid_o,
    input  logic pfind_ready_i,
    output vtx_t pfind_vtx_o,
    input  logic pfind_rsp_valid_i,
    input  logic pfind_rsp_parity_i,
    input  logic pfind_rsp_flag_i,

    // corrected edges
    output logic       corr_valid_o,
    output fuse_edge_t corr_edge_o
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned Half = Cfg.HALF;
  localparam int unsigned Banks = 4;
  localparam int unsigned BankDepth = (Cfg.LAYERS_MAX + 2) / 2 * Half * Half;
  localparam int unsigned IdxW = sbq_pkg::sbq_clog2(BankDepth);
  localparam int unsigned ListDepth = Cfg.LAYERS_MAX * Cfg.S_MAX;
  localparam int unsigned ListW = Cfg.DEFECT_W;
  localparam int unsigned EdgeW = $bits(fuse_edge_t);
  localparam int unsigned WalkDepth = 4;
  localparam int unsigned PendDepth = 16;
  localparam int unsigned PendW = 5;
  localparam int unsigned SkidDepth = 2;

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [ListW-1:0] list_ptr_t;

  // Directions travel as the four-bit codes of the circuit-level graph,
  // whose opposite is the code XOR 8.
  typedef logic [3:0] code_t;
  typedef logic [3:0] degree_t;

  // peel state of one vertex
  typedef struct packed {
    logic [sbq_pkg::TagW-1:0] tag;
    degree_t                  degree;
    code_t                    dxor;
    logic                     defect;
  } state_word_t;

  typedef struct packed {
    degree_t degree;
    code_t   dxor;
    logic    defect;
  } state_t;

  typedef struct packed {
    logic   valid;
    idx_t   index;
    state_t state;
  } bank_write_t;

  typedef struct packed {
    fuse_edge_t tree;
    logic       x_leaf;
    logic       far_leaf;
  } pend_t;

  // neighbour of a far end in one direction, for the next edge of a chain
  typedef struct packed {
    logic       exists;
    vtx_t       vtx;
    logic       boundary;
    logic [1:0] bank;
    idx_t       index;
  } cand_t;

  typedef enum logic [1:0] {
    PhBuild = 2'd0,
    PhWalk  = 2'd1,
    PhPeel  = 2'd2
  } phase_e;

  localparam int unsigned StateW = $bits(state_word_t);
  localparam int unsigned Dirs = sbq_pkg::CircuitDirs;
  localparam int unsigned Codes = 16;

  // Vertices are banked by the parities of layer and row, which every edge
  // changes, so the two ends of an edge sit in different banks. Two banks
  // cannot do this for the diagonal edges of the circuit-level graph.
  function automatic logic [1:0] bank_of(vtx_t vtx);
    return {vtx.layer[0], vtx.plaq.i[0]};
  endfunction

  function automatic idx_t index_of(vtx_t vtx);
    return idx_t'(vtx.layer[Cfg.LAYER_W-1:1]) * idx_t'(Half * Half) +
        idx_t'(vtx.plaq.i[Cfg.ROW_W-1:1]) * idx_t'(Half) + idx_t'(vtx.plaq.jh);
  endfunction

  function automatic code_t code_of(sbq_pkg::dir_e dir);
    return code_t'(dir);
  endfunction

  function automatic sbq_pkg::dir_e dir_of(code_t code);
    return sbq_pkg::dir_e'(code);
  endfunction

  function automatic bit code_used(int unsigned code);
    for (int k = 0; k < sbq_pkg::CircuitDirs; k++) begin
      if (32'(sbq_pkg::CircuitLaneDir[k]) == code) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Declarations
  // ===========================================================================

  phase_e                  phase_q;
  logic                    clear_q;

  // state banks
  logic        [Banks-1:0] bank_re;
  idx_t                    bank_raddr         [Banks];
  state_word_t             bank_rdata         [Banks];
  logic        [Banks-1:0] bank_we;
  idx_t                    bank_waddr         [Banks];
  state_word_t             bank_wdata         [Banks];
  state_word_t             bank_rdata_q       [Banks];
  bank_write_t             last_write_q       [Banks];
  bank_write_t             older_write_q      [Banks];
  idx_t                    fetch_index_q      [Banks];
  logic        [Banks-1:0] hit_last_q;
  logic        [Banks-1:0] hit_older_q;
  state_t                  bank_state         [Banks];

  // build
  logic                    tree_q;
  fuse_edge_t              tree_edge_q;
  logic                    build_fetch_q;
  fuse_edge_t              build_fetch_edge_q;
  logic                    build_q;
  fuse_edge_t              build_edge_q;
  list_ptr_t               tree_count_q;

  // tree list
  logic                    list_re;
  list_ptr_t               list_raddr;
  fuse_edge_t              list_rdata;

  // walk
  list_ptr_t               walk_ptr_q;
  logic                    walk_read_q;
  logic                    walk_push_ready;
  logic                    walk_valid;
  fuse_edge_t              walk_edge;
  logic        [      2:0] walk_count;
  logic                    walk_fire;
  logic                    walk_fetch_q;
  fuse_edge_t              walk_fetch_edge_q;
  logic                    walk_land_q;
  fuse_edge_t              walk_land_edge_q;
  logic                    pend_push_ready;
  logic                    pend_valid;
  pend_t                   pend_head;
  pend_t                   pend_entry;
  logic        [      4:0] pend_count;
  logic        [PendW-1:0] outstanding_q;
  logic                    peelable;
  logic                    walk_done;

  // leaf queue
  logic                    leaf_we;
  fuse_edge_t              leaf_wdata;
  list_ptr_t               leaf_wr_q;
  list_ptr_t               leaf_rd_q;
  logic                    leaf_re;
  fuse_edge_t              leaf_rdata;
  logic                    leaf_read_q;
  logic                    skid_push_ready;
  logic                    skid_valid;
  fuse_edge_t              skid_edge;
  logic        [      1:0] skid_count;
  logic                    skid_pop;

  // peel pipeline
  logic                    issue;
  fuse_edge_t              issue_edge;
  logic                    fetch_q;
  fuse_edge_t              fetch_edge_q;
  cand_t                   cand               [Codes];
  cand_t                   cand_q             [Codes];
  cand_t                   chain;
  fuse_edge_t              chain_edge;
  logic                    decide_q;
  fuse_edge_t              decide_edge_q;
  state_t                  leaf_state;
  state_t                  far_state;
  state_t                  far_next;
  logic                    remove;
  logic                    new_leaf;
  logic                    peel_done;
  logic                    corr_valid_q;
  fuse_edge_t              corr_edge_q;
  logic                    done_q;

  // ===========================================================================
  // Phase
  // ===========================================================================

  // The control unit gives the next value of its clear register, which is
  // kept here as a copy, so that the port ends at a flop and never reaches
  // the state-bank addresses.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_next_i;
    end
  end

  assign walk_done = walk_ptr_q == tree_count_q && !walk_valid && !walk_read_q && !walk_fetch_q &&
      !walk_land_q && outstanding_q == '0 && !pend_valid;

  assign peel_done = leaf_rd_q == leaf_wr_q && !leaf_read_q && !skid_valid && !fetch_q && !decide_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhBuild;
      done_q  <= 1'b0;
    end else if (clear_q) begin
      phase_q <= PhBuild;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (phase_q)
        PhBuild: if (start_i) phase_q <= PhWalk;
        PhWalk:  if (walk_done && !tree_q && !build_fetch_q && !build_q) phase_q <= PhPeel;
        default: begin
          if (peel_done) begin
            phase_q <= PhBuild;
            done_q  <= 1'b1;
          end
        end
      endcase
    end
  end

  assign done_o = done_q;

  // ===========================================================================
  // State banks
  // ===========================================================================

  // Read words are compared with a registered copy of the tag, which keeps
  // the tag port off the chain path into the bank addresses. The tag changes
  // only after a clear, when no read is in flight, so the copy is current
  // for every read word used.
  logic [sbq_pkg::TagW-1:0] read_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q <= '0;
    end else begin
      read_tag_q <= tag_i;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    sbq_ram_1r1w #(
        .Depth(BankDepth),
        .Width(StateW)
    ) u_state (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (bank_re[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b]),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b])
    );

    // The read data cross the macro group, so they are registered before the
    // tag compare and the forwarding use them.
    always_ff @(posedge clk_i) begin
      bank_rdata_q[b] <= bank_rdata[b];
    end

    // A read misses the writes of its own cycle and of the next one, which
    // are in older_write_q and last_write_q when its data are used. Their
    // address matches are found a cycle ahead.
    always_comb begin
      bank_state[b] = '0;
      if (bank_rdata_q[b].tag == read_tag_q) begin
        bank_state[b] = '{
            degree: bank_rdata_q[b].degree,
            dxor: bank_rdata_q[b].dxor,
            defect: bank_rdata_q[b].defect
        };
      end
      if (hit_older_q[b]) bank_state[b] = older_write_q[b].state;
      if (hit_last_q[b]) bank_state[b] = last_write_q[b].state;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_last_q  <= '0;
      hit_older_q <= '0;
      for (int b = 0; b < Banks; b++) begin
        fetch_index_q[b] <= '0;
        last_write_q[b]  <= '0;
        older_write_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (bank_re[b]) fetch_index_q[b] <= bank_raddr[b];
        hit_older_q[b] <= last_write_q[b].valid && last_write_q[b].index == fetch_index_q[b];
        hit_last_q[b] <= bank_we[b] && !scrub_valid_i && bank_waddr[b] == fetch_index_q[b];
        older_write_q[b] <= last_write_q[b];
        last_write_q[b].valid <= bank_we[b] && !scrub_valid_i;
        last_write_q[b].index <= bank_waddr[b];
        last_write_q[b].state <= '{
            degree: bank_wdata[b].degree,
            dxor: bank_wdata[b].dxor,
            defect: bank_wdata[b].defect
        };
      end
    end
  end

  // Reads: one phase owns the ports at a time. The two ends of an edge sit
  // in different banks. A chain edge takes its far index from the
  // neighbours found a stage ahead. A walk edge is read while its lookup is
  // offered, taken or not, which keeps the lookup ready off the bank
  // addresses. The words of a lookup that is not taken are never used.
  always_comb begin
    logic [1:0] x_bank;
    logic [1:0] far_bank;
    idx_t       x_index;
    idx_t       far_index;
    logic       use_far;
    logic       active;
    unique case (phase_q)
      PhBuild: begin
        active    = tree_q && !clear_q;
        x_bank    = bank_of(tree_edge_q.x);
        far_bank  = bank_of(tree_edge_q.far);
        x_index   = index_of(tree_edge_q.x);
        far_index = index_of(tree_edge_q.far);
        use_far   = !tree_edge_q.far_boundary;
      end
      PhWalk: begin
        active    = pfind_valid_o;
        x_bank    = bank_of(walk_edge.x);
        far_bank  = bank_of(walk_edge.far);
        x_index   = index_of(walk_edge.x);
        far_index = index_of(walk_edge.far);
        use_far   = !walk_edge.far_boundary;
      end
      default: begin
        active    = issue;
        x_bank    = bank_of(issue_edge.x);
        far_bank  = new_leaf ? chain.bank : bank_of(skid_edge.far);
        x_index   = new_leaf ? index_of(decide_edge_q.far) : index_of(skid_edge.x);
        far_index = new_leaf ? chain.index : index_of(skid_edge.far);
        use_far   = !issue_edge.far_boundary;
      end
    endcase
    bank_re = '0;
    for (int b = 0; b < Banks; b++) bank_raddr[b] = x_index;
    if (active) begin
      bank_re[x_bank] = 1'b1;
      if (use_far) begin
        bank_re[far_bank]    = 1'b1;
        bank_raddr[far_bank] = far_index;
      end
    end
  end

  // ===========================================================================
  // Tree-edge list and degree build
  // ===========================================================================

  sbq_ram_1r1w #(
      .Depth(ListDepth),
      .Width(EdgeW)
  ) u_list (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (list_re),
      .raddr_i(list_raddr),
      .rdata_o(list_rdata),
      .we_i   (tree_valid_i && !clear_q),
      .waddr_i(tree_count_q),
      .wdata_i(tree_edge_i)
  );

  // Both degrees are written three cycles after the tree edge arrives. The
  // edge is registered before its state reads, which keeps the port off the
  // bank addresses. Peeling starts two cycles after the last tree edge at
  // the earliest, so every edge is read in the build phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_count_q       <= '0;
      tree_q             <= 1'b0;
      tree_edge_q        <= '0;
      build_fetch_q      <= 1'b0;
      build_fetch_edge_q <= '0;
      build_q            <= 1'b0;
      build_edge_q       <= '0;
    end else if (clear_q) begin
      tree_count_q  <= '0;
      tree_q        <= 1'b0;
      build_fetch_q <= 1'b0;
      build_q       <= 1'b0;
    end else begin
      tree_q        <= tree_valid_i;
      build_fetch_q <= tree_q;
      build_q       <= build_fetch_q;
      if (tree_valid_i) begin
        tree_count_q <= tree_count_q + ListW'(1);
        tree_edge_q  <= tree_edge_i;
      end
      if (tree_q) build_fetch_edge_q <= tree_edge_q;
      if (build_fetch_q) build_edge_q <= build_fetch_edge_q;
    end
  end

  assign tree_count_o = tree_count_q;

  // ===========================================================================
  // Walk over the tree-edge list
  // ===========================================================================

  assign list_re    = phase_q == PhWalk && walk_ptr_q != tree_count_q &&
      32'(walk_count) + 32'(walk_read_q) < WalkDepth - 1;
  assign list_raddr = walk_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_ptr_q        <= '0;
      walk_read_q       <= 1'b0;
      walk_fetch_q      <= 1'b0;
      walk_fetch_edge_q <= '0;
      walk_land_q       <= 1'b0;
      walk_land_edge_q  <= '0;
      outstanding_q     <= '0;
    end else if (clear_q) begin
      walk_ptr_q    <= '0;
      walk_read_q   <= 1'b0;
      walk_fetch_q  <= 1'b0;
      walk_land_q   <= 1'b0;
      outstanding_q <= '0;
    end else begin
      walk_read_q <= list_re;
      if (list_re) walk_ptr_q <= walk_ptr_q + ListW'(1);
      walk_fetch_q <= walk_fire;
      if (walk_fire) walk_fetch_edge_q <= walk_edge;
      walk_land_q <= walk_fetch_q;
      if (walk_fetch_q) walk_land_edge_q <= walk_fetch_edge_q;
      outstanding_q <= outstanding_q + PendW'(walk_fire) - PendW'(pfind_rsp_valid_i);
    end
  end

  sbq_fifo #(
      .Depth (WalkDepth),
      .data_t(fuse_edge_t)
  ) u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (clear_q),
      .push_valid_i(walk_read_q && !clear_q),
      .push_ready_o(walk_push_ready),
      .push_data_i (list_rdata),
      .pop_valid_o (walk_valid),
      .pop_ready_i (walk_fire),
      .pop_data_o  (walk_edge),
      .count_o     (walk_count)
  );

  // one lookup per tree edge, for both ends
  assign pfind_valid_o = phase_q == PhWalk && walk_valid && 32'(outstanding_q) < PendDepth - 2;
  assign pfind_vtx_o = walk_edge.x;
  assign walk_fire = pfind_valid_o && pfind_ready_i;

  // Both degrees land two cycles after the lookup leaves, so its answer
  // must come three cycles or more after it. The fusion unit answers a find
  // that shares its vertex with the one ahead three cycles on at the
  // earliest, and any other find five cycles on.
  assign pend_entry = '{
          tree: walk_land_edge_q,
          x_leaf: bank_state[bank_of(walk_land_edge_q.x)].degree == 4'd1,
          far_leaf:
          !
          walk_land_edge_q.far_boundary
          &&
          bank_state[bank_of(walk_land_edge_q.far)].degree
          == 4'd1
      };

  sbq_fifo #(
      .Depth (PendDepth),
      .data_t(pend_t)
  ) u_pend (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (clear_q),
      .push_valid_i(walk_land_q && !clear_q),
      .push_ready_o(pend_push_ready),
      .push_data_i (pend_entry),
      .pop_valid_o (pend_valid),
      .pop_ready_i (pfind_rsp_valid_i),
      .pop_data_o  (pend_head),
      .count_o     (pend_count)
  );

  // An edge with two leaf ends is a whole tree, so one end is enough.
  assign peelable = !pfind_rsp_parity_i || pfind_rsp_flag_i;

  always_comb begin
    leaf_we    = 1'b0;
    leaf_wdata = pend_head.tree;
    if (pfind_rsp_valid_i && peelable && !clear_q) begin
      if (pend_head.x_leaf) begin
        leaf_we = 1'b1;
      end else if (pend_head.far_leaf) begin
        leaf_we                 = 1'b1;
        leaf_wdata.x            = pend_head.tree.far;
        leaf_wdata.dir          = sbq_pkg::dir_opposite(pend_head.tree.dir);
        leaf_wdata.far          = pend_head.tree.x;
        leaf_wdata.far_boundary = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Leaf queue
  // ===========================================================================

  sbq_ram_1r1w #(
      .Depth(ListDepth),
      .Width(EdgeW)
  ) u_leaf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (leaf_re),
      .raddr_i(leaf_rd_q),
      .rdata_o(leaf_rdata),
      .we_i   (leaf_we),
      .waddr_i(leaf_wr_q),
      .wdata_i(leaf_wdata)
  );

  assign leaf_re = phase_q == PhPeel && leaf_rd_q != leaf_wr_q &&
      32'(skid_count) + 32'(leaf_read_q) < SkidDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_wr_q   <= '0;
      leaf_rd_q   <= '0;
      leaf_read_q <= 1'b0;
    end else if (clear_q) begin
      leaf_wr_q   <= '0;
      leaf_rd_q   <= '0;
      leaf_read_q <= 1'b0;
    end else begin
      leaf_read_q <= leaf_re;
      if (leaf_re) leaf_rd_q <= leaf_rd_q + ListW'(1);
      if (leaf_we) leaf_wr_q <= leaf_wr_q + ListW'(1);
    end
  end

  sbq_fifo #(
      .Depth (SkidDepth),
      .data_t(fuse_edge_t)
  ) u_skid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (clear_q),
      .push_valid_i(leaf_read_q && !clear_q),
      .push_ready_o(skid_push_ready),
      .push_data_i (leaf_rdata),
      .pop_valid_o (skid_valid),
      .pop_ready_i (skid_pop),
      .pop_data_o  (skid_edge),
      .count_o     (skid_count)
  );

  // ===========================================================================
  // Peel pipeline
  // ===========================================================================

  // A vertex left with one edge goes straight back in from the decision,
  // ahead of the queue, so a chain is peeled at one edge per two cycles.
  assign skid_pop   = phase_q == PhPeel && !new_leaf && skid_valid;
  assign issue      = phase_q == PhPeel && (new_leaf || skid_valid);
  assign issue_edge = new_leaf ? chain_edge : skid_edge;

  // Every neighbour of the far end, while its state is read, filed by code.
  // The phenomenological graph has six of the twelve directions.
  for (genvar k = 0; k < Dirs; k++) begin : g_cand
    localparam code_t Code = code_t'(sbq_pkg::CircuitLaneDir[k]);

    logic cand_exists;
    vtx_t cand_vtx;
    logic cand_boundary;

    sbq_edge_geo #(
        .Cfg  (Cfg),
        .vtx_t(vtx_t)
    ) u_geo (
        .circuit_i     (graph_i == sbq_pkg::GraphCircuit),
        .d_i           (d_i),
        .basis_i       (basis_i),
        .layers_i      (layers_i),
        .lower_open_i  (lower_open_i),
        .upper_open_i  (upper_open_i),
        .vtx_i         (fetch_edge_q.far),
        .code_i        (Code),
        .exists_o      (cand_exists),
        .far_o         (cand_vtx),
        .far_boundary_o(cand_boundary),
        // edge address outputs are not needed for a far end
        // verilator lint_off PINCONNECTEMPTY
        .owner_o       (),
        .slot_o        (),
        .inter_o       (),
        .data_valid_o  (),
        .data_r_o      (),
        .data_c_o      ()
        // verilator lint_on PINCONNECTEMPTY
    );

    assign cand[Code] = '{
            exists: cand_exists,
            vtx: cand_vtx,
            boundary: cand_boundary,
            bank: bank_of(cand_vtx),
            index: index_of(cand_vtx)
        };
  end

  assign leaf_state = bank_state[bank_of(decide_edge_q.x)];
  assign far_state  = bank_state[bank_of(decide_edge_q.far)];
  assign remove     = decide_q && leaf_state.degree == 4'd1;

  always_comb begin
    far_next        = far_state;
    far_next.degree = far_state.degree - 4'd1;
    far_next.dxor   = far_state.dxor ^ code_of(decide_edge_q.dir) ^ 4'd8;
    far_next.defect = far_state.defect ^ leaf_state.defect;
  end

  assign new_leaf = remove && !decide_edge_q.far_boundary && far_next.degree == 4'd1;

  // codes that no direction uses
  for (genvar c = 0; c < Codes; c++) begin : g_no_cand
    if (!code_used(c)) begin : g_unused
      assign cand[c] = '0;
    end
  end

  // the far end's remaining edge
  always_comb begin
    chain                   = cand_q[far_next.dxor];
    chain_edge              = decide_edge_q;
    chain_edge.x            = decide_edge_q.far;
    chain_edge.dir          = dir_of(far_next.dxor);
    chain_edge.far          = chain.vtx;
    chain_edge.far_boundary = chain.boundary;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q       <= 1'b0;
      fetch_edge_q  <= '0;
      decide_q      <= 1'b0;
      decide_edge_q <= '0;
      corr_valid_q  <= 1'b0;
      corr_edge_q   <= '0;
      for (int c = 0; c < Codes; c++) cand_q[c] <= '0;
    end else if (clear_q) begin
      fetch_q      <= 1'b0;
      decide_q     <= 1'b0;
      corr_valid_q <= 1'b0;
    end else begin
      fetch_q  <= issue;
      decide_q <= fetch_q;
      if (issue) fetch_edge_q <= issue_edge;
      if (fetch_q) begin
        decide_edge_q <= fetch_edge_q;
        for (int c = 0; c < Codes; c++) cand_q[c] <= cand[c];
      end
      corr_valid_q <= remove && leaf_state.defect;
      if (remove) corr_edge_q <= decide_edge_q;
    end
  end

  assign corr_valid_o = corr_valid_q;
  assign corr_edge_o  = corr_edge_q;

  // ===========================================================================
  // State writes
  // ===========================================================================

  // The written vertex is chosen per bank before its index is formed, so
  // that one index adder per bank serves every writer. The ends of the decided edge
  // are the default, which keeps the leaf test off the address path.
  always_comb begin
    vtx_t write_vtx[Banks];
    for (int b = 0; b < Banks; b++) begin
      write_vtx[b] = (2'(b) == bank_of(decide_edge_q.x)) ? decide_edge_q.x : decide_edge_q.far;
    end
    bank_we = '0;
    for (int b = 0; b < Banks; b++) begin
      bank_waddr[b] = '0;
      bank_wdata[b] = '0;
    end
    if (scrub_valid_i) begin
      bank_we[scrub_addr_i[1:0]]    = 1'b1;
      bank_waddr[scrub_addr_i[1:0]] = idx_t'(scrub_addr_i >> 2);
      bank_wdata[scrub_addr_i[1:0]] = '{tag: tag_i, default: '0};
    end else if (init_valid_i) begin
      bank_we[bank_of(init_vtx_i)]    = 1'b1;
      write_vtx[bank_of(init_vtx_i)] = init_vtx_i;
      bank_wdata[bank_of(init_vtx_i)] = '{tag: tag_i, defect: 1'b1, default: '0};
    end else if (build_q && !clear_q) begin
      // one more tree edge on each end
      bank_we[bank_of(build_edge_q.x)] = 1'b1;
      write_vtx[bank_of(build_edge_q.x)] = build_edge_q.x;
      bank_wdata[bank_of(
        build_edge_q.x
      )] =
      '{
          tag: tag_i,
          degree: bank_state[bank_of(build_edge_q.x)].degree + 4'd1,
          dxor: bank_state[bank_of(build_edge_q.x)].dxor ^ code_of(build_edge_q.dir),
          defect: bank_state[bank_of(build_edge_q.x)].defect
      };
      if (!build_edge_q.far_boundary) begin
        bank_we[bank_of(build_edge_q.far)] = 1'b1;
        write_vtx[bank_of(build_edge_q.far)] = build_edge_q.far;
        bank_wdata[bank_of(
          build_edge_q.far
        )] =
        '{
            tag: tag_i,
            degree: bank_state[bank_of(build_edge_q.far)].degree + 4'd1,
            dxor: bank_state[bank_of(build_edge_q.far)].dxor ^ code_of(build_edge_q.dir) ^ 4'd8,
            defect: bank_state[bank_of(build_edge_q.far)].defect
        };
      end
    end else if (remove && !clear_q) begin
      // the leaf is left bare, its far end loses one edge
      bank_we[bank_of(decide_edge_q.x)]    = 1'b1;
      bank_wdata[bank_of(decide_edge_q.x)] = '{tag: tag_i, default: '0};
      if (!decide_edge_q.far_boundary) begin
        bank_we[bank_of(decide_edge_q.far)] = 1'b1;
        bank_wdata[bank_of(decide_edge_q.far)] = '{tag: tag_i, degree: far_next.degree,
                                                   dxor: far_next.dxor, defect: far_next.defect};
      end
    end

    if (!scrub_valid_i) begin
      for (int b = 0; b < Banks; b++) bank_waddr[b] = index_of(write_vtx[b]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
  default disable iff (!sbq_checking);

  // tree list and queues
  tree_in_build_phase :
  assert property (@(posedge clk_i) (tree_valid_i || tree_q) && !clear_q |-> phase_q == PhBuild);

  tree_list_fits :
  assert property (@(posedge clk_i) tree_valid_i && !clear_q |-> 32'(tree_count_q) < ListDepth);

  leaf_queue_fits :
  assert property (@(posedge clk_i) leaf_we |-> 32'(leaf_wr_q) < ListDepth);

  build_ends_differ :
  assert property (@(posedge clk_i) tree_valid_i && !tree_edge_i.far_boundary |-> bank_of(
      tree_edge_i.x
  ) != bank_of(
      tree_edge_i.far
  ));

  response_has_pending :
  assert property (@(posedge clk_i) pfind_rsp_valid_i && !clear_q |-> pend_valid);

  pend_push_accepted :
  assert property (@(posedge clk_i) walk_land_q |-> pend_push_ready);

  walk_push_accepted :
  assert property (@(posedge clk_i) walk_read_q |-> walk_push_ready);

  skid_push_accepted :
  assert property (@(posedge clk_i) leaf_read_q |-> skid_push_ready);

  degree_at_most_one :
  assert property (@(posedge clk_i) decide_q |-> leaf_state.degree <= 4'd1);

  // the remaining edge of a leaf is the one it was queued with
  leaf_edge_matches :
  assert property (@(posedge clk_i) remove |-> leaf_state.dxor == code_of(decide_edge_q.dir));

  far_end_has_edge :
  assert property (@(posedge clk_i)
      remove && !decide_edge_q.far_boundary |-> far_state.degree != 4'd0);

  new_leaf_edge_exists :
  assert property (@(posedge clk_i) new_leaf |-> chain.exists);

  // A fully peeled tree leaves no defect: the last vertex of a tree without
  // a boundary edge ends bare, and so does a queued leaf found bare.
  peeled_tree_clean :
  assert property (@(posedge clk_i)
      remove && !decide_edge_q.far_boundary && far_next.degree == 4'd0 |-> !far_next.defect);

  bare_leaf_clean :
  assert property (@(posedge clk_i) decide_q && leaf_state.degree == 4'd0 |-> !leaf_state.defect);

  scrub_when_idle :
  assert property (@(posedge clk_i)
      scrub_valid_i |-> phase_q == PhBuild && !tree_q && !build_fetch_q && !build_q && !init_valid_i);

  pend_within_outstanding :
  assert property (@(posedge clk_i) 32'(pend_count) <= 32'(outstanding_q));

  start_in_build_phase :
  assert property (@(posedge clk_i) start_i |-> phase_q == PhBuild);

  // read words are compared with the current tag
  read_tag_current :
  assert property (@(posedge clk_i)
      (walk_land_q || build_q || decide_q) && !clear_q |-> read_tag_q == tag_i);
`endif

endmodule
