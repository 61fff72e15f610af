// =============================================================================
// sbq_fuse_formal.sv : root parity proof harness for the fusion unit
// =============================================================================

`include "sbq_typedef.svh"

module sbq_fuse_formal (
    input logic clk_i,
    input logic rst_ni,

    // free stimulus, the clear a cycle ahead as the control unit gives it
    input logic                     clear_next_i,
    input logic [sbq_pkg::TagW-1:0] tag_next_i,
    input logic                     init_valid_i,
    input logic [              1:0] init_index_i,
    input logic                     find_valid_i,
    input logic [              1:0] find_index_i,
    input logic                     fuse_valid_i,
    input logic [              1:0] fuse_x_index_i,
    input logic [              1:0] fuse_far_index_i,
    input logic                     fuse_far_boundary_i,
    input logic [              2:0] fuse_dir_i
);

  import sbq_pkg::*;

  localparam sbq_cfg_t Cfg = sbq_cfg(3, 2);

  `SBQ_TYPEDEF_ALL(Cfg)

  // The field name far is fixed by the engine's edge type.
  // verilator lint_off SYMRSVDWORD
  typedef struct packed {
    vtx_t x;
    dir_e dir;
    vtx_t far;
    logic far_boundary;
  } fuse_edge_t;
  // verilator lint_on SYMRSVDWORD

  // ===========================================================================
  // Vertex set
  // ===========================================================================

  // Four vertices on two layers, so that addresses use the layer stride. A
  // build with two vertices reaches a merged pair in fewer cycles.
`ifdef SBQ_FUSE_TWO_VERTICES
  localparam int unsigned Verts = 2;
`else
  localparam int unsigned Verts = 4;
`endif

  function automatic vtx_t index_vtx(logic [1:0] index);
    vtx_t vtx;
    vtx         = '0;
    vtx.layer   = Cfg.LAYER_W'(index[1]);
    vtx.plaq.jh = Cfg.COL_W'(index[0]);
    return vtx;
  endfunction

  function automatic logic [Cfg.VTX_W-1:0] index_addr(logic [1:0] index);
    return Cfg.VTX_W'(index[1]) * Cfg.VTX_W'(Cfg.VPL) + Cfg.VTX_W'(index[0]);
  endfunction

  // ===========================================================================
  // Window phases
  // ===========================================================================

  typedef enum logic [1:0] {
    PhaseScrub = 2'd0,
    PhaseLoad  = 2'd1,
    PhaseRun   = 2'd2
  } phase_e;

  phase_e                     phase_q;
  logic   [              1:0] scrub_index_q;
  logic   [sbq_pkg::TagW-1:0] tag_q;
  logic   [        Verts-1:0] loaded_q;

  logic                       find_ready;
  logic                       fuse_ready;
  logic                       fuse_idle;
  logic                       fuse_take;
  logic                       find_take;
  logic                       scrub_valid;

  // the clear register of the control unit
  logic                       clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_next_i;
    end
  end

  assign scrub_valid = phase_q == PhaseScrub && !clear_q;
  assign fuse_take   = fuse_valid_i && fuse_ready && !clear_q;
  assign find_take   = find_valid_i && find_ready && !clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= PhaseScrub;
      scrub_index_q <= '0;
      tag_q         <= '0;
      loaded_q      <= '0;
    end else if (clear_q) begin
      phase_q       <= PhaseScrub;
      scrub_index_q <= '0;
      tag_q         <= tag_next_i;
      loaded_q      <= '0;
    end else begin
      if (scrub_valid) begin
        scrub_index_q <= scrub_index_q + 2'd1;
        if (scrub_index_q == 2'(Verts - 1)) phase_q <= PhaseLoad;
      end
      if (init_valid_i) loaded_q[init_index_i] <= 1'b1;
      if (fuse_take || find_take) phase_q <= PhaseRun;
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  fuse_edge_t                    fuse_edge;
  logic                          find_rsp_valid;
  vtx_t                          find_rsp_root;
  logic                          find_rsp_parity;
  logic                          find_rsp_flag;
  // tree edges, odd count and checksum are not part of this property
  logic                          tree_valid;
  fuse_edge_t                    tree_edge;
  logic       [Cfg.DEFECT_W-1:0] odd;
  logic       [      CheckW-1:0] fuse_check;

  assign fuse_edge.x            = index_vtx(fuse_x_index_i);
  assign fuse_edge.dir          = dir_e'(fuse_dir_i);
  assign fuse_edge.far          = index_vtx(fuse_far_index_i);
  assign fuse_edge.far_boundary = fuse_far_boundary_i;

  sbq_fuse #(
      .Cfg        (Cfg),
      .vtx_t      (vtx_t),
      .fuse_edge_t(fuse_edge_t)
  ) u_fuse (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_next_i     (clear_next_i),
      .flush_next_i     (1'b0),
      .tag_i            (tag_q),
      .scrub_valid_i    (scrub_valid),
      .scrub_addr_i     (index_addr(scrub_index_q)),
      .init_valid_i     (init_valid_i),
      .init_vtx_i       (index_vtx(init_index_i)),
      .find_valid_i     (find_valid_i),
      .find_ready_o     (find_ready),
      .find_vtx_i       (index_vtx(find_index_i)),
      .find_rsp_valid_o (find_rsp_valid),
      .find_rsp_root_o  (find_rsp_root),
      .find_rsp_parity_o(find_rsp_parity),
      .find_rsp_flag_o  (find_rsp_flag),
      .find_rsp_height_o(),
      .fuse_valid_i     (fuse_valid_i),
      .fuse_ready_o     (fuse_ready),
      .fuse_edge_i      (fuse_edge),
      .fuse_idle_o      (fuse_idle),
      .entry_go_i       (1'b1),
      .entry_head_o     (),
      .entry_valid_o    (),
      .entry_links_o    (),
      .entry_height_o   (),
      .tree_valid_o     (tree_valid),
      .tree_edge_o      (tree_edge),
      .odd_o            (odd),
      .fuse_check_o     (fuse_check)
  );

  // ===========================================================================
  // Reference clusters
  // ===========================================================================

  // Each vertex carries the label of its cluster. Fusions and finds are
  // applied in the order the unit takes them, which is the order it answers.
  logic [Verts-1:0][1:0] label_q;
  logic [Verts-1:0]      defect_q;
  logic [Verts-1:0]      flag_q;
  logic [Verts-1:0][1:0] label_d;
  logic [Verts-1:0]      flag_d;

  always_comb begin
    label_d = label_q;
    flag_d  = flag_q;
    if (fuse_take) begin
      for (int v = 0; v < Verts; v++) begin
        if (fuse_far_boundary_i) begin
          if (label_q[v] == label_q[fuse_x_index_i]) flag_d[v] = 1'b1;
        end else if (label_q[v] == label_q[fuse_far_index_i] ||
                     label_q[v] == label_q[fuse_x_index_i]) begin
          label_d[v] = label_q[fuse_x_index_i];
          flag_d[v]  = flag_q[fuse_x_index_i] | flag_q[fuse_far_index_i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int v = 0; v < Verts; v++) label_q[v] <= 2'(v);
      defect_q <= '0;
      flag_q   <= '0;
    end else if (clear_q) begin
      for (int v = 0; v < Verts; v++) label_q[v] <= 2'(v);
      defect_q <= '0;
      flag_q   <= '0;
    end else begin
      label_q <= label_d;
      flag_q  <= flag_d;
      if (init_valid_i) defect_q[init_index_i] <= 1'b1;
    end
  end

  // ===========================================================================
  // Expected find answers
  // ===========================================================================

  typedef struct packed {
    logic             parity;
    logic             flag;
    logic [Verts-1:0] members;
  } expect_t;

  localparam int unsigned ExpectDepth = 16;

  expect_t [ExpectDepth-1:0] expect_q;
  logic    [            4:0] expect_count_q;
  expect_t                   expect_new;

  always_comb begin
    expect_new = '0;
    for (int v = 0; v < Verts; v++) begin
      if (label_q[v] == label_q[find_index_i]) begin
        expect_new.members[v] = 1'b1;
        expect_new.parity     = expect_new.parity ^ defect_q[v];
      end
    end
    expect_new.flag = flag_q[find_index_i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q       <= '0;
      expect_count_q <= '0;
    end else if (clear_q) begin
      expect_q       <= '0;
      expect_count_q <= '0;
    end else begin
      if (find_rsp_valid) begin
        for (int k = 0; k < ExpectDepth - 1; k++) expect_q[k] <= expect_q[k+1];
      end
      if (find_take) expect_q[expect_count_q-5'(find_rsp_valid)] <= expect_new;
      expect_count_q <= expect_count_q + 5'(find_take) - 5'(find_rsp_valid);
    end
  end

  logic [1:0] root_index;
  logic       root_legal;

  assign root_index = {find_rsp_root.layer[0], find_rsp_root.plaq.jh};
  assign root_legal = find_rsp_root == index_vtx(root_index) && 32'(root_index) < Verts;

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic past_valid_q;
  logic fuse_wait_q;
  logic find_wait_q;
  fuse_edge_t fuse_edge_q;
  logic [1:0] find_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      fuse_wait_q  <= 1'b0;
      find_wait_q  <= 1'b0;
      fuse_edge_q  <= '0;
      find_index_q <= '0;
    end else begin
      past_valid_q <= 1'b1;
      fuse_wait_q  <= fuse_valid_i && !fuse_ready && !clear_q;
      find_wait_q  <= find_valid_i && !find_ready && !fuse_valid_i && !clear_q;
      fuse_edge_q  <= fuse_edge;
      find_index_q <= find_index_i;
    end
  end

  // the proof starts in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always @* if (first_q) assume (!rst_ni);

  always @* begin
    if (rst_ni) begin
      // a held request stays until it is taken
      if (fuse_wait_q) assume (fuse_valid_i && fuse_edge == fuse_edge_q);
      if (find_wait_q) assume (find_valid_i && find_index_i == find_index_q);
      // the window is scrubbed before its loads, and loads come before growth
      if (phase_q == PhaseScrub) assume (!init_valid_i && !fuse_valid_i && !find_valid_i);
      if (phase_q == PhaseScrub) assume (!clear_q);
      if (phase_q != PhaseLoad) assume (!init_valid_i);
      if (init_valid_i) assume (!loaded_q[init_index_i] && !clear_q && fuse_idle);
      if (init_valid_i) assume (!fuse_valid_i && !find_valid_i);
      // only the vertices of the set are used
      assume (32'(init_index_i) < Verts && 32'(find_index_i) < Verts);
      assume (32'(fuse_x_index_i) < Verts && 32'(fuse_far_index_i) < Verts);
      // the answer queue of the harness never fills
      assume (expect_count_q < 5'(ExpectDepth));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(posedge clk_i) begin
    if (rst_ni && past_valid_q && !clear_q) begin
      if (find_rsp_valid) begin
        // root parity is the parity of the cluster's defects
        root_parity : assert (expect_count_q != '0 && find_rsp_parity == expect_q[0].parity);
        root_flag : assert (find_rsp_flag == expect_q[0].flag);
        root_in_cluster : assert (root_legal && expect_q[0].members[root_index]);
        reach_pair : cover (expect_q[0].members == 4'b0011 && expect_q[0].parity);
        reach_pair_even : cover (expect_q[0].members == 4'b0011 && !expect_q[0].parity);
        reach_four : cover (expect_q[0].members == 4'b1111 && !expect_q[0].parity);
`ifdef SBQ_FUSE_DEEP_COVERS
        reach_pair_defects : cover (expect_q[0].members == 4'b0011 && defect_q[1:0] == 2'b11);
`endif
      end
`ifdef SBQ_FUSE_DEEP_COVERS
      // a find of two links or more points its start vertex at the root
      reach_compress : cover (u_fuse.comp_pop);
`endif
    end
  end

endmodule
