// =============================================================================
// sbq_grow_eval.sv : edge support and visited state of growth
// =============================================================================

`include "sbq_assert.svh"

module sbq_grow_eval #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    parameter type vtx_t = logic [Cfg.LAYER_W+Cfg.ROW_W+Cfg.COL_W-1:0],
    parameter int unsigned HeightW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // window
    input logic                                   clear_i,
    input sbq_pkg::graph_e                        graph_i,
    input logic            [   sbq_pkg::TagW-1:0] tag_i,
    input logic            [  sbq_pkg::DistW-1:0] d_i,
    input sbq_pkg::basis_e                        basis_i,
    input logic            [     Cfg.LAYER_W-1:0] layers_i,
    input logic                                   lower_open_i,
    input logic                                   upper_open_i,
    input logic            [sbq_pkg::WeightW-1:0] w_space_i,
    input logic            [sbq_pkg::WeightW-1:0] w_time_i,

    // memory scrub
    input logic scrub_valid_i,
    input vtx_t scrub_vtx_i,

    // loaded defects are visited
    input logic load_valid_i,
    input vtx_t load_vtx_i,

    // pass control
    input  logic pass_start_i,
    input  logic halted_i,
    output logic busy_o,
    output logic read_busy_o,
    output vtx_t read_vtx_o,
    output logic write_busy_o,

    // answered vertices
    input logic pend_valid_i,
    input vtx_t pend_vtx_i,
    input logic pend_active_i,
    input logic [HeightW-1:0] pend_height_i,
    output logic pend_pop_o,

    // slab weights of the visit, read beside its owner words
    output logic                                                  weight_first_o,
    output logic                                                  weight_second_o,
    output logic [ Cfg.ROW_W+Cfg.COL_W-1:0]                       weight_plaq_o,
    input  logic [sbq_pkg::CircuitDirs-1:0][sbq_pkg::WeightW-1:0] weight_i,

    // evaluated vertex and its reservation check
    output logic               eval_valid_o,
    input  logic               eval_accept_i,
    output logic [HeightW-1:0] eval_links_o,

    // records of the evaluated vertex
    output logic                            record_valid_o,
    output vtx_t                            record_x_o,
    output logic [sbq_pkg::CircuitDirs-1:0] record_take_o,
    output logic                            record_self_o,
    output logic [sbq_pkg::CircuitDirs-1:0] record_inc_o,
    output logic [sbq_pkg::CircuitDirs-1:0] record_full_o,
    output logic [                     3:0] record_full_count_o
);

  import sbq_pkg::*;

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned LayerW = Cfg.LAYER_W;
  localparam int unsigned RowW = Cfg.ROW_W;
  localparam int unsigned ColW = Cfg.COL_W;
  localparam int unsigned Half = Cfg.HALF;
  localparam int unsigned Dirs = CircuitDirs;

  // owner words in four banks by the parities of (a, b)
  localparam int unsigned Qh = (Half + 1) / 2;
  localparam int unsigned BankLayer = Half * Qh;
  localparam int unsigned SupDepth = (Cfg.LAYERS_MAX + 1) * BankLayer;
  // visited bits in eight banks, the owner-word bank and the layer parity
  localparam int unsigned VisBanks = 8;
  localparam int unsigned VisDepth = (Cfg.LAYERS_MAX + 2) / 2 * BankLayer;

  localparam int unsigned SupAW = sbq_clog2(SupDepth);
  localparam int unsigned VisAW = sbq_clog2(VisDepth);
  localparam int unsigned Slots = 6;
  localparam int unsigned SupW = Slots * WeightW;
  localparam int unsigned WordW = TagW + SupW;
  localparam int unsigned VisW = TagW + 1;
  localparam int unsigned KeyW = SupAW + 2;
  localparam int unsigned Words = 7;
  localparam int unsigned WordSelW = sbq_clog2(Words);
  localparam int unsigned OffW = ((LayerW > RowW) ? LayerW : RowW) + 2;
  localparam int unsigned Near = 9;
  localparam int unsigned Modes = 4;

  // Owner words of a visit. The own word and the owners of UL, UR and HU sit
  // in four distinct banks and are read in the first cycle, the owners of
  // TU, AU and BU in the second.
  localparam int unsigned WordOwn = 0;
  localparam int unsigned WordUpLeft = 1;
  localparam int unsigned WordUpRight = 2;
  localparam int unsigned WordHookUp = 3;
  localparam int unsigned WordTimeUp = 4;
  localparam int unsigned WordAUp = 5;
  localparam int unsigned WordBUp = 6;
  localparam bit WordLate[Words] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1};

  // code, word, support field and visited read cycle of each lane, per graph
  localparam dir_e PhenLaneCode[Dirs] = '{
      PhenLaneDir[0],
      PhenLaneDir[1],
      PhenLaneDir[2],
      PhenLaneDir[3],
      PhenLaneDir[4],
      PhenLaneDir[5],
      DirNone,
      DirNone,
      DirNone,
      DirNone,
      DirNone,
      DirNone
  };
  localparam int unsigned PhenWord[Dirs] = '{
      WordUpLeft,
      WordUpRight,
      WordOwn,
      WordTimeUp,
      WordOwn,
      WordOwn,
      WordOwn,
      WordOwn,
      WordOwn,
      WordOwn,
      WordOwn,
      WordOwn
  };
  localparam int unsigned CircuitWord[Dirs] = '{
      WordUpLeft,
      WordUpRight,
      WordTimeUp,
      WordAUp,
      WordBUp,
      WordHookUp,
      WordOwn,
      WordOwn,
      WordOwn,
      WordOwn,
      WordOwn,
      WordOwn
  };
  localparam int unsigned PhenField[Dirs] = '{0, 1, 2, 2, 1, 0, 0, 0, 0, 0, 0, 0};
  localparam int unsigned CircuitField[Dirs] = '{0, 1, 2, 3, 4, 5, 0, 1, 2, 3, 4, 5};

  // Far ends along one pattern and its reverse share a visited bank, so
  // incoming codes are read in the first cycle and owned ones in the second.
  localparam bit PhenLate[Dirs] = '{0, 0, 1, 0, 1, 1, 0, 0, 0, 0, 0, 0};
  localparam bit CircuitLate[Dirs] = '{0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1};

  // step of each lane along layer, row and column, by mode: phenomenological
  // X and Z, circuit-level X and Z
  localparam int StepLayer[Modes][Dirs] = '{
      '{0, 0, -1, 1, 0, 0, 0, 0, 0, 0, 0, 0},
      '{0, 0, -1, 1, 0, 0, 0, 0, 0, 0, 0, 0},
      '{0, 0, 1, 1, 1, 1, 0, 0, -1, -1, -1, -1},
      '{0, 0, 1, 1, 1, 1, 0, 0, -1, -1, -1, -1}
  };
  localparam int StepRow[Modes][Dirs] = '{
      '{-1, -1, 0, 0, 1, 1, 0, 0, 0, 0, 0, 0},
      '{-1, -1, 0, 0, 1, 1, 0, 0, 0, 0, 0, 0},
      '{-1, -1, 0, 1, 1, 2, 1, 1, 0, -1, -1, -2},
      '{-1, -1, 0, 1, -1, 0, 1, 1, 0, -1, 1, 0}
  };
  localparam int StepCol[Modes][Dirs] = '{
      '{-1, 1, 0, 0, -1, 1, 0, 0, 0, 0, 0, 0},
      '{-1, 1, 0, 0, -1, 1, 0, 0, 0, 0, 0, 0},
      '{-1, 1, 0, 1, -1, 0, 1, -1, 0, -1, 1, 0},
      '{-1, 1, 0, 1, 1, 2, 1, -1, 0, -1, -1, -2}
  };

  typedef struct packed {
    logic [LayerW-1:0] layer;
    logic [RowW-1:0]   i;
    logic [ColW-1:0]   jh;
  } vertex_t;

  // per-vertex precomputed geometry
  typedef struct packed {
    vertex_t                    x;
    logic                       active;
    logic [HeightW-1:0]         links;
    logic [Dirs-1:0]            exists;
    logic [Dirs-1:0]            far_real;
    logic [Words-1:0]           word_used;
    logic [Words-1:0][KeyW-1:0] word_key;
    logic [Dirs-1:0]            time_edge;
    logic [Dirs-1:0][2:0]       vis_bank;
    logic [Dirs-1:0][VisAW-1:0] vis_index;
  } info_t;

  // evaluated vertex, also the forwarding history
  typedef struct packed {
    logic                         valid;
    info_t                        info;
    logic [Dirs-1:0]              write;
    logic [Dirs-1:0][WeightW-1:0] support;
    logic [Dirs-1:0][WeightW-1:0] weight;
    logic [Dirs-1:0]              take;
    logic [Words-1:0]             word_write;
    logic [Words-1:0][SupW-1:0]   word;
  } eval_t;

  // history entries holding the newest value of one owner word
  typedef struct packed {
    logic                new_hit;
    logic [WordSelW-1:0] new_sel;
    logic                old_hit;
    logic [WordSelW-1:0] old_sel;
  } forward_t;

  logic circuit;
  logic [1:0] mode;

  assign circuit = graph_i == GraphCircuit;
  assign mode    = {circuit, basis_i == BasisZ};

  // ===========================================================================
  // Address helpers
  // ===========================================================================

  // Bank of an owner word, one parity class of (a, b). The classes are
  // numbered the same in both bases, so that the scrub pointer, which walks
  // positions while the basis changes from window to window, still visits
  // every word of a bank once per lap.
  function automatic logic [1:0] word_bank(logic [1:0] row_low, logic col_low);
    return {row_low[0], row_low[1] ^ col_low};
  endfunction

  function automatic logic [SupAW-1:0] word_index(vertex_t v);
    return SupAW'(v.layer) * SupAW'(BankLayer) + SupAW'(v.i >> 1) * SupAW'(Qh) + SupAW'(v.jh >> 1);
  endfunction

  function automatic logic [KeyW-1:0] word_key(vertex_t v);
    return {word_bank(v.i[1:0], v.jh[0]), word_index(v)};
  endfunction

  // The twelve far ends of a circuit-level vertex fall two to a visited bank,
  // and the six of a phenomenological one two to each of three banks.
  function automatic logic [2:0] vis_bank(vertex_t v);
    return {v.layer[0], word_bank(v.i[1:0], v.jh[0])};
  endfunction

  function automatic logic [VisAW-1:0] vis_index(vertex_t v);
    return VisAW'(v.layer >> 1) * VisAW'(BankLayer) + VisAW'(v.i >> 1) * VisAW'(Qh) +
        VisAW'(v.jh >> 1);
  endfunction

  function automatic logic [3:0] count_ones(logic [Dirs-1:0] bits);
    logic [3:0] total;
    total = '0;
    for (int unsigned k = 0; k < Dirs; k++) total += 4'(bits[k]);
    return total;
  endfunction

  function automatic logic [SupW-1:0] word_value(logic [WordW-1:0] word, logic [TagW-1:0] tag);
    return (word[WordW-1-:TagW] == tag) ? word[SupW-1:0] : '0;
  endfunction

  function automatic logic [WeightW-1:0] field_of(logic [SupW-1:0] word, int unsigned field);
    return word[field*WeightW+:WeightW];
  endfunction

  // offset of one coordinate as a one-hot over -4 to +4
  function automatic logic [Near-1:0] near_of(logic [OffW-1:0] to, logic [OffW-1:0] from);
    logic [OffW-1:0] diff;
    logic [Near-1:0] near;
    diff = to - from;
    for (int n = 0; n < Near; n++) near[n] = diff == OffW'(n - 4);
    return near;
  endfunction

  function automatic logic [OffW-1:0] col_of(logic [ColW-1:0] jh, logic row_odd,
                                             sbq_pkg::basis_e basis);
    return OffW'({jh, (basis == BasisX) ? row_odd : !row_odd});
  endfunction

  function automatic logic [WeightW-1:0] phen_weight(logic time_edge);
    return time_edge ? w_time_i : w_space_i;
  endfunction

  // lanes are loop indices below twelve
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [WordSelW-1:0] lane_word(logic circuit_mode, int unsigned k);
    return WordSelW'(circuit_mode ? CircuitWord[k] : PhenWord[k]);
  endfunction

  function automatic logic lane_late(logic circuit_mode, int unsigned k);
    return circuit_mode ? CircuitLate[k] : PhenLate[k];
  endfunction

  function automatic dir_e lane_dir(logic circuit_mode, int unsigned k);
    return circuit_mode ? CircuitLaneDir[k] : PhenLaneCode[k];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic vis_value(logic [VisW-1:0] word, logic [TagW-1:0] tag);
    return (word[VisW-1-:TagW] == tag) && word[0];
  endfunction

  // ===========================================================================
  // Memories
  // ===========================================================================

  logic [         3:0]            sup_re;
  logic [         3:0][SupAW-1:0] sup_raddr;
  logic [         3:0][WordW-1:0] sup_rdata;
  logic [         3:0]            sup_we;
  logic [         3:0][SupAW-1:0] sup_waddr;
  logic [         3:0][WordW-1:0] sup_wdata;

  logic [VisBanks-1:0]            vis_re;
  logic [VisBanks-1:0][VisAW-1:0] vis_raddr;
  logic [VisBanks-1:0][ VisW-1:0] vis_rdata;
  logic [VisBanks-1:0]            vis_we;
  logic [VisBanks-1:0][VisAW-1:0] vis_waddr;
  logic [VisBanks-1:0][ VisW-1:0] vis_wdata;

  for (genvar b = 0; b < 4; b++) begin : g_sup_bank
    sbq_ram_1r1w #(
        .Depth(SupDepth),
        .Width(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (sup_re[b]),
        .raddr_i(sup_raddr[b]),
        .rdata_o(sup_rdata[b]),
        .we_i   (sup_we[b]),
        .waddr_i(sup_waddr[b]),
        .wdata_i(sup_wdata[b])
    );
  end

  for (genvar b = 0; b < VisBanks; b++) begin : g_visit_bank
    sbq_ram_1r1w #(
        .Depth(VisDepth),
        .Width(VisW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (vis_re[b]),
        .raddr_i(vis_raddr[b]),
        .rdata_o(vis_rdata[b]),
        .we_i   (vis_we[b]),
        .waddr_i(vis_waddr[b]),
        .wdata_i(vis_wdata[b])
    );
  end

  // ===========================================================================
  // Geometry stage
  // ===========================================================================

  vertex_t            geo_vtx;
  info_t              geo_info;
  logic    [Dirs-1:0] geo_exists;
  vtx_t    [Dirs-1:0] geo_far;
  logic    [Dirs-1:0] geo_far_boundary;
  logic    [Dirs-1:0] geo_time;
  // only the owners of incoming codes name a word
  // verilator lint_off UNUSEDSIGNAL
  vtx_t    [Dirs-1:0] geo_owner;
  // verilator lint_on UNUSEDSIGNAL

  assign geo_vtx = vertex_t'(pend_vtx_i);

  for (genvar k = 0; k < Dirs; k++) begin : g_geo
    sbq_edge_geo #(
        .Cfg  (Cfg),
        .vtx_t(vtx_t)
    ) u_edge (
        .circuit_i     (circuit),
        .d_i           (d_i),
        .basis_i       (basis_i),
        .layers_i      (layers_i),
        .lower_open_i  (lower_open_i),
        .upper_open_i  (upper_open_i),
        .vtx_i         (pend_vtx_i),
        .code_i        (lane_dir(circuit, k)),
        .exists_o      (geo_exists[k]),
        .far_o         (geo_far[k]),
        .far_boundary_o(geo_far_boundary[k]),
        .owner_o       (geo_owner[k]),
        .inter_o       (geo_time[k]),
        // slot and data-qubit outputs are not needed in growth
        // verilator lint_off PINCONNECTEMPTY
        .slot_o        (),
        .data_valid_o  (),
        .data_r_o      (),
        .data_c_o      ()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  // The TU owner is in the same bank as the vertex, one layer of the bank
  // further on.
  logic [KeyW-1:0] own_key;

  assign own_key = word_key(geo_vtx);

  always_comb begin
    vertex_t far_vtx;
    far_vtx         = '0;
    geo_info        = '0;
    geo_info.x      = geo_vtx;
    geo_info.active = pend_active_i;
    geo_info.links  = pend_height_i;

    // owner words
    for (int unsigned k = 0; k < Dirs; k++) begin
      if (geo_exists[k]) geo_info.word_used[lane_word(circuit, k)] = 1'b1;
    end
    geo_info.word_key[WordOwn] = own_key;
    geo_info.word_key[WordUpLeft] = word_key(vertex_t'(geo_owner[0]));
    geo_info.word_key[WordUpRight] = word_key(vertex_t'(geo_owner[1]));
    geo_info.word_key[WordHookUp] = word_key(vertex_t'(geo_owner[5]));
    geo_info.word_key[WordTimeUp] = own_key + KeyW'(BankLayer);
    geo_info.word_key[WordAUp] = word_key(vertex_t'(geo_owner[3]));
    geo_info.word_key[WordBUp] = word_key(vertex_t'(geo_owner[4]));
    for (int unsigned w = 0; w < Words; w++) begin
      if (!geo_info.word_used[w]) geo_info.word_key[w] = '0;
    end

    for (int unsigned k = 0; k < Dirs; k++) begin
      far_vtx = vertex_t'(geo_far[k]);
      geo_info.exists[k] = geo_exists[k];
      geo_info.far_real[k] = geo_exists[k] && !geo_far_boundary[k];
      geo_info.time_edge[k] = geo_time[k];
      geo_info.vis_bank[k] = vis_bank(far_vtx);
      geo_info.vis_index[k] = geo_info.far_real[k] ? vis_index(far_vtx) : '0;
    end
  end

  // ===========================================================================
  // Read stage, two cycles per vertex
  // ===========================================================================

  // Read data is registered at the wrapper output before any compare, because
  // the banks span several macros. The data stage holds a vertex while its
  // first-cycle words pass the register.
  logic                            read_valid_q;
  logic                            read_phase_q;
  info_t                           read_q;
  logic                            read_take;
  logic                            data_valid_q;
  info_t                           data_q;
  logic                            eval_valid_q;
  info_t                           eval_q;
  logic  [         3:0][WordW-1:0] sup_rdata_q;
  logic  [VisBanks-1:0][ VisW-1:0] vis_rdata_q;
  logic  [   Words-1:0][WordW-1:0] early_sup_q;
  logic  [    Dirs-1:0][ VisW-1:0] early_vis_q;

  assign read_take  = pend_valid_i && !halted_i && (!read_valid_q || read_phase_q);
  assign pend_pop_o = read_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_phase_q <= 1'b0;
      data_valid_q <= 1'b0;
      eval_valid_q <= 1'b0;
    end else if (clear_i || halted_i) begin
      read_valid_q <= 1'b0;
      read_phase_q <= 1'b0;
      data_valid_q <= 1'b0;
      eval_valid_q <= 1'b0;
    end else begin
      data_valid_q <= read_valid_q && read_phase_q;
      eval_valid_q <= data_valid_q;
      if (read_take) begin
        read_valid_q <= 1'b1;
        read_phase_q <= 1'b0;
      end else if (read_valid_q && !read_phase_q) begin
        read_phase_q <= 1'b1;
      end else begin
        read_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_take) read_q <= geo_info;
    if (read_valid_q && read_phase_q) data_q <= read_q;
    if (data_valid_q) eval_q <= data_q;
  end

  // read data registers
  always_ff @(posedge clk_i) begin
    sup_rdata_q <= sup_rdata;
    vis_rdata_q <= vis_rdata;
  end

  // first-cycle words, captured while the second ones pass the register
  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      for (int unsigned w = 0; w < Words; w++) begin
        if (!WordLate[w]) early_sup_q[w] <= sup_rdata_q[data_q.word_key[w][KeyW-1-:2]];
      end
      for (int unsigned k = 0; k < Dirs; k++) begin
        early_vis_q[k] <= vis_rdata_q[data_q.vis_bank[k]];
      end
    end
  end

  // slab weights, read in the same two cycles
  assign weight_first_o  = circuit && read_valid_q && !read_phase_q;
  assign weight_second_o = circuit && read_valid_q && read_phase_q;
  assign weight_plaq_o   = {read_q.x.i, read_q.x.jh};

  // ===========================================================================
  // Evaluation
  // ===========================================================================

  eval_t                                       hist_q;
  eval_t                                       hist_old_q;
  eval_t                                       eval_result;
  logic     [ Dirs-1:0][WeightW-1:0]           cur_sup;
  logic     [ Dirs-1:0]                        cur_vis;
  logic     [ Dirs-1:0]                        inc;
  logic     [ Dirs-1:0]                        full;
  logic     [ Dirs-1:0]                        take;


  // Words are read three and two cycles ahead of the evaluation, so the
  // write-backs of the two vertices before can be missed and those of the
  // third one back have landed. Their words and taken far ends are matched
  // in the data stage, when both are already in the history, and the newer
  // one wins.
  forward_t [Words-1:0]                        forward_q;
  logic     [      1:0][   Dirs-1:0][Dirs-1:0] vis_fwd_q;

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      for (int unsigned w = 0; w < Words; w++) begin
        forward_q[w] <= '0;
        for (int unsigned m = 0; m < Words; m++) begin
          if (data_q.word_used[w] && data_q.word_key[w] == hist_old_q.info.word_key[m] &&
              hist_old_q.valid && hist_old_q.word_write[m]) begin
            forward_q[w].old_hit <= 1'b1;
            forward_q[w].old_sel <= WordSelW'(m);
          end
          if (data_q.word_used[w] && data_q.word_key[w] == hist_q.info.word_key[m] &&
              hist_q.valid && hist_q.word_write[m]) begin
            forward_q[w].new_hit <= 1'b1;
            forward_q[w].new_sel <= WordSelW'(m);
          end
        end
      end
    end
  end

  // Far ends meet when the history vertex sits at the offset of the two
  // directions, so one offset per axis replaces the address compares.
  // verilator lint_off UNUSEDSIGNAL
  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      for (int unsigned h = 0; h < 2; h++) begin
        eval_t            src;
        logic  [Near-1:0] near_layer;
        logic  [Near-1:0] near_row;
        logic  [Near-1:0] near_col;
        src = (h == 0) ? hist_old_q : hist_q;
        near_layer = near_of(OffW'(src.info.x.layer), OffW'(data_q.x.layer));
        near_row = near_of(OffW'(src.info.x.i), OffW'(data_q.x.i));
        near_col = near_of(
          col_of(
            src.info.x.jh, src.info.x.i[0], basis_i
          ),
          col_of(
            data_q.x.jh, data_q.x.i[0], basis_i)
        );
        for (int unsigned k = 0; k < Dirs; k++) begin
          for (int unsigned m = 0; m < Dirs; m++) begin
            vis_fwd_q[h][k][m] <= src.valid && src.info.far_real[m] && data_q.far_real[k] &&
                near_layer[4+StepLayer[mode][k]-StepLayer[mode][m]] &&
                near_row[4+StepRow[mode][k]-StepRow[mode][m]] &&
                near_col[4+StepCol[mode][k]-StepCol[mode][m]];
          end
        end
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // The forwarding compares read only some fields of each history entry.
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    logic        [   Words-1:0][   SupW-1:0] word;
    logic        [    Dirs-1:0][   VisW-1:0] vis_word;
    logic        [    Dirs-1:0][WeightW-1:0] weight;
    logic        [WordSelW-1:0]              sel;
    int unsigned                             field;

    // owner words, newest first
    for (int unsigned w = 0; w < Words; w++) begin
      word[w] = word_value(
          WordLate[w] ? sup_rdata_q[eval_q.word_key[w][KeyW-1-:2]] : early_sup_q[w], tag_i);
      if (forward_q[w].old_hit) word[w] = hist_old_q.word[forward_q[w].old_sel];
      if (forward_q[w].new_hit) word[w] = hist_q.word[forward_q[w].new_sel];
    end

    for (int unsigned k = 0; k < Dirs; k++) begin
      vis_word[k] = lane_late(circuit, k) ? vis_rdata_q[eval_q.vis_bank[k]] : early_vis_q[k];
      cur_vis[k] = vis_value(vis_word[k], tag_i) || (vis_fwd_q[0][k] & hist_old_q.take) != '0 ||
          (vis_fwd_q[1][k] & hist_q.take) != '0;
      cur_sup[k] = circuit ? field_of(word[CircuitWord[k]], CircuitField[k]) :
          field_of(word[PhenWord[k]], PhenField[k]);
      weight[k] = circuit ? weight_i[k] : phen_weight(eval_q.time_edge[k]);
    end

    for (int unsigned k = 0; k < Dirs; k++) begin
      inc[k]  = eval_q.active && eval_q.exists[k] && (cur_sup[k] < weight[k]);
      full[k] = inc[k] && (cur_sup[k] + WeightW'(1) == weight[k]);
      take[k] = full[k] && eval_q.far_real[k] && !cur_vis[k];
    end

    eval_result.valid = 1'b1;
    eval_result.info = eval_q;
    eval_result.write = inc;
    eval_result.weight = weight;
    eval_result.word_write = '0;
    eval_result.word = word;
    for (int unsigned k = 0; k < Dirs; k++) begin
      sel = lane_word(circuit, k);
      field = circuit ? CircuitField[k] : PhenField[k];
      eval_result.support[k] = cur_sup[k] + WeightW'(inc[k]);
      if (inc[k]) begin
        eval_result.word_write[sel] = 1'b1;
        eval_result.word[sel][field*WeightW+:WeightW] = eval_result.support[k];
      end
    end
    eval_result.take = take;
  end
  // verilator lint_on UNUSEDSIGNAL

  assign eval_valid_o = eval_valid_q;
  assign eval_links_o = eval_q.links;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q     <= '0;
      hist_old_q <= '0;
    end else if (clear_i || pass_start_i) begin
      hist_q.valid     <= 1'b0;
      hist_old_q.valid <= 1'b0;
    end else if (eval_accept_i) begin
      hist_q     <= eval_result;
      hist_old_q <= hist_q;
    end
  end

  // ===========================================================================
  // Write-back, two cycles after the evaluation
  // ===========================================================================

  logic write_valid_q;
  logic write_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_phase_q <= 1'b0;
    end else if (clear_i) begin
      write_valid_q <= 1'b0;
      write_phase_q <= 1'b0;
    end else if (eval_accept_i) begin
      write_valid_q <= 1'b1;
      write_phase_q <= 1'b0;
    end else if (write_valid_q && !write_phase_q) begin
      write_phase_q <= 1'b1;
    end else begin
      write_valid_q <= 1'b0;
    end
  end

  // History entries carry fields that only the forwarding compares use.
  // verilator lint_off UNUSEDSIGNAL
  // the vertex stays in the frontier while an edge is below its weight
  function automatic logic self_of(eval_t ev);
    logic below_any;
    below_any = 1'b0;
    for (int unsigned k = 0; k < Dirs; k++) begin
      if (ev.info.exists[k] && ev.support[k] < ev.weight[k]) below_any = 1'b1;
    end
    return below_any;
  endfunction

  function automatic logic [Dirs-1:0] full_of(eval_t ev);
    logic [Dirs-1:0] bits;
    for (int unsigned k = 0; k < Dirs; k++) begin
      bits[k] = ev.write[k] && ev.support[k] == ev.weight[k];
    end
    return bits;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign record_valid_o      = write_valid_q && !write_phase_q;
  assign record_x_o          = vtx_t'(hist_q.info.x);
  assign record_take_o       = hist_q.take;
  assign record_self_o       = self_of(hist_q);
  assign record_inc_o        = hist_q.write;
  assign record_full_o       = full_of(hist_q);

  // the completed edges are counted from the record, off the evaluation path
  assign record_full_count_o = count_ones(record_full_o);

  assign busy_o              = read_valid_q || data_valid_q || eval_valid_q || write_valid_q;
  assign read_busy_o         = read_valid_q || data_valid_q;
  assign read_vtx_o          = vtx_t'(data_valid_q ? data_q.x : read_q.x);
  assign write_busy_o        = write_valid_q;

  // ===========================================================================
  // Memory ports
  // ===========================================================================

  vertex_t load_vtx;
  vertex_t scrub_vtx;

  assign load_vtx  = vertex_t'(load_vtx_i);
  assign scrub_vtx = vertex_t'(scrub_vtx_i);

  always_comb begin
    logic       group;
    logic [1:0] bank;
    logic       late;
    group     = 1'b0;
    bank      = '0;
    late      = 1'b0;
    sup_re    = '0;
    sup_raddr = '0;
    vis_re    = '0;
    vis_raddr = '0;
    sup_we    = '0;
    sup_waddr = '0;
    sup_wdata = '0;
    vis_we    = '0;
    vis_waddr = '0;
    vis_wdata = '0;

    // reads, the words of each cycle in distinct banks
    if (read_valid_q) begin
      for (int unsigned w = 0; w < Words; w++) begin
        bank = read_q.word_key[w][KeyW-1-:2];
        if (WordLate[w] == read_phase_q && read_q.word_used[w]) begin
          sup_re[bank]    = 1'b1;
          sup_raddr[bank] = read_q.word_key[w][SupAW-1:0];
        end
      end
    end
    if (read_valid_q) begin
      for (int unsigned k = 0; k < Dirs; k++) begin
        if (lane_late(circuit, k) == read_phase_q && read_q.far_real[k]) begin
          vis_re[read_q.vis_bank[k]]    = 1'b1;
          vis_raddr[read_q.vis_bank[k]] = read_q.vis_index[k];
        end
      end
    end

    // writes
    if (scrub_valid_i) begin
      sup_we[word_bank(scrub_vtx.i[1:0], scrub_vtx.jh[0])]    = 1'b1;
      sup_waddr[word_bank(scrub_vtx.i[1:0], scrub_vtx.jh[0])] = word_index(scrub_vtx);
      sup_wdata[word_bank(scrub_vtx.i[1:0], scrub_vtx.jh[0])] = {tag_i, SupW'(0)};
      vis_we[vis_bank(scrub_vtx)]                             = 1'b1;
      vis_waddr[vis_bank(scrub_vtx)]                          = vis_index(scrub_vtx);
      vis_wdata[vis_bank(scrub_vtx)]                          = {tag_i, 1'b0};
    end else if (load_valid_i) begin
      vis_we[vis_bank(load_vtx)]    = 1'b1;
      vis_waddr[vis_bank(load_vtx)] = vis_index(load_vtx);
      vis_wdata[vis_bank(load_vtx)] = {tag_i, 1'b1};
    end else if (write_valid_q) begin
      for (int unsigned w = 0; w < Words; w++) begin
        late = WordLate[w];
        bank = hist_q.info.word_key[w][KeyW-1-:2];
        if (late == write_phase_q && hist_q.word_write[w]) begin
          sup_we[bank]    = 1'b1;
          sup_waddr[bank] = hist_q.info.word_key[w][SupAW-1:0];
          sup_wdata[bank] = {tag_i, hist_q.word[w]};
        end
      end
      for (int unsigned k = 0; k < Dirs; k++) begin
        group = lane_late(circuit, k);
        if (group == write_phase_q && hist_q.take[k]) begin
          vis_we[hist_q.info.vis_bank[k]]    = 1'b1;
          vis_waddr[hist_q.info.vis_bank[k]] = hist_q.info.vis_index[k];
          vis_wdata[hist_q.info.vis_bank[k]] = {tag_i, 1'b1};
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
  default disable iff (!sbq_checking);

  // far ends and owner words of one read or write cycle sit in distinct banks
  for (genvar k = 0; k < Dirs; k++) begin : g_vis_apart
    for (genvar m = k + 1; m < Dirs; m++) begin : g_other
      visited_banks_apart :
      assert property (@(posedge clk_i) read_valid_q && read_q.far_real[k] &&
          read_q.far_real[m] && lane_late(
          circuit, k
      ) == lane_late(
          circuit, m
      ) |-> read_q.vis_bank[k] != read_q.vis_bank[m]);
    end
  end

  for (genvar w = 0; w < Words; w++) begin : g_word_apart
    for (genvar m = w + 1; m < Words; m++) begin : g_other
      if (WordLate[w] == WordLate[m]) begin : g_same_cycle
        owner_banks_apart :
        assert property (@(posedge clk_i) read_valid_q && read_q.word_used[w] &&
            read_q.word_used[m] |->
            read_q.word_key[w][KeyW-1-:2] != read_q.word_key[m][KeyW-1-:2]);
      end
    end

    owner_word_in_range :
    assert property (@(posedge clk_i) read_valid_q && read_q.word_used[w] |->
        32'(read_q.word_key[w][SupAW-1:0]) < SupDepth);
  end

  // a scrub, a load and a growth write never meet
  writers_exclusive :
  assert property (@(posedge clk_i) $onehot0({scrub_valid_i, load_valid_i, write_valid_q}));

  // the opposite-slot forwarding relies on distinct vertices in a pass
  history_distinct :
  assert property (@(posedge clk_i) eval_valid_q |->
      !(hist_q.valid && hist_q.info.x == eval_q.x) &&
      !(hist_old_q.valid && hist_old_q.info.x == eval_q.x));

  accept_evaluated :
  assert property (@(posedge clk_i) eval_accept_i |-> eval_valid_q);

  // the history is complete when a vertex reaches the data stage
  data_after_evaluation :
  assert property (@(posedge clk_i) data_valid_q |-> !eval_valid_q);
`endif

endmodule
