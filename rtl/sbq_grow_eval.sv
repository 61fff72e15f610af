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

    // evaluated vertex and its reservation check
    output logic               eval_valid_o,
    input  logic               eval_accept_i,
    output logic [        2:0] eval_full_count_o,
    output logic [HeightW-1:0] eval_links_o,

    // records of the evaluated vertex
    output logic                      record_valid_o,
    output vtx_t                      record_x_o,
    output logic [sbq_pkg::DirDr-1:0] record_take_o,
    output logic                      record_self_o,
    output logic [sbq_pkg::DirDr-1:0] record_inc_o,
    output logic [sbq_pkg::DirDr-1:0] record_full_o
);

  import sbq_pkg::*;

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned LayerW = Cfg.LAYER_W;
  localparam int unsigned RowW = Cfg.ROW_W;
  localparam int unsigned ColW = Cfg.COL_W;
  localparam int unsigned Half = Cfg.HALF;
  localparam int unsigned Vpl = Cfg.VPL;
  localparam int unsigned Dirs = int'(DirDr);

  localparam int unsigned SupDepth = (Cfg.LAYERS_MAX + 1) * Vpl;
  localparam int unsigned TdDepth = (Cfg.LAYERS_MAX + 1) / 2 * Vpl;
  localparam int unsigned RowsBank = 2 * ((Cfg.D_MAX + 4) / 4);
  localparam int unsigned VisDepth = (Cfg.LAYERS_MAX + 1) / 2 * RowsBank * Half;

  localparam int unsigned SupAW = sbq_clog2(SupDepth);
  localparam int unsigned TdAW = sbq_clog2(TdDepth);
  localparam int unsigned VisAW = sbq_clog2(VisDepth);
  localparam int unsigned SupW = TagW + WeightW;
  localparam int unsigned VisW = TagW + 1;
  localparam int unsigned KeyW = SupAW + 2;
  localparam int unsigned OffW = ((LayerW > RowW) ? LayerW : RowW) + 1;

  // step of each direction slot along layer, row and column
  localparam int StepLayer[6] = '{0, 0, -1, 1, 0, 0};
  localparam int StepRow[6] = '{-1, -1, 0, 0, 1, 1};
  localparam int StepCol[6] = '{-1, 1, 0, 0, -1, 1};

  // direction slots, growth order
  localparam int unsigned Ul = 0;
  localparam int unsigned Ur = 1;
  localparam int unsigned Td = 2;
  localparam int unsigned Tu = 3;
  localparam int unsigned Dl = 4;
  localparam int unsigned Dr = 5;

  // support banks
  localparam int unsigned BankDl = 0;
  localparam int unsigned BankDr = 1;
  localparam int unsigned BankTdEven = 2;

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
    logic [Dirs-1:0][KeyW-1:0]  key;
    logic [Dirs-1:0]            time_edge;
    logic [Dirs-1:0][1:0]       vis_bank;
    logic [Dirs-1:0][VisAW-1:0] vis_index;
  } info_t;

  // evaluated vertex, also the forwarding history
  typedef struct packed {
    logic                         valid;
    info_t                        info;
    logic [Dirs-1:0]              write;
    logic [Dirs-1:0][WeightW-1:0] support;
    logic [Dirs-1:0]              take;
  } eval_t;

  // ===========================================================================
  // Address helpers
  // ===========================================================================

  function automatic logic [SupAW-1:0] plaq_index(logic [RowW-1:0] i, logic [ColW-1:0] jh);
    return SupAW'(i) * SupAW'(Half) + SupAW'(jh);
  endfunction

  function automatic logic [SupAW-1:0] space_index(vertex_t v);
    return SupAW'(v.layer) * SupAW'(Vpl) + plaq_index(v.i, v.jh);
  endfunction

  function automatic logic [SupAW-1:0] time_index(vertex_t v);
    return SupAW'(v.layer >> 1) * SupAW'(Vpl) + plaq_index(v.i, v.jh);
  endfunction

  // visited banks by layer parity and row bit 1, so the six far ends of a
  // vertex fall two to a bank
  function automatic logic [1:0] vis_bank(logic layer_odd, logic row_bit);
    return {layer_odd, row_bit};
  endfunction

  function automatic logic [VisAW-1:0] vis_index(vertex_t v);
    logic [RowW-1:0] row_in_bank;
    row_in_bank = RowW'((32'(v.i) >> 2) * 2 + 32'(v.i[0]));
    return VisAW'(v.layer >> 1) * VisAW'(RowsBank * Half) + VisAW'(row_in_bank) * VisAW'(Half) +
        VisAW'(v.jh);
  endfunction

  function automatic logic [2:0] count_ones(logic [Dirs-1:0] bits);
    logic [2:0] total;
    total = '0;
    for (int unsigned k = 0; k < Dirs; k++) total += 3'(bits[k]);
    return total;
  endfunction

  function automatic logic [WeightW-1:0] sup_value(logic [SupW-1:0] word, logic [TagW-1:0] tag);
    return (word[SupW-1-:TagW] == tag) ? word[WeightW-1:0] : '0;
  endfunction

  // offset of one coordinate as a one-hot over -2 to +2
  function automatic logic [4:0] near_of(logic [OffW-1:0] to, logic [OffW-1:0] from);
    logic [OffW-1:0] diff;
    logic [     4:0] near;
    diff = to - from;
    for (int n = 0; n < 5; n++) near[n] = diff == OffW'(n - 2);
    return near;
  endfunction

  function automatic logic [OffW-1:0] col_of(logic [ColW-1:0] jh, logic row_odd,
                                             sbq_pkg::basis_e basis);
    return OffW'({jh, (basis == BasisX) ? row_odd : !row_odd});
  endfunction

  function automatic logic [WeightW-1:0] weight_of(logic time_edge);
    return time_edge ? w_time_i : w_space_i;
  endfunction

  function automatic logic vis_value(logic [VisW-1:0] word, logic [TagW-1:0] tag);
    return (word[VisW-1-:TagW] == tag) && word[0];
  endfunction

  // ===========================================================================
  // Memories
  // ===========================================================================

  logic [3:0]            sup_re;
  logic [3:0][SupAW-1:0] sup_raddr;
  logic [3:0][ SupW-1:0] sup_rdata;
  logic [3:0]            sup_we;
  logic [3:0][SupAW-1:0] sup_waddr;
  logic [3:0][ SupW-1:0] sup_wdata;

  logic [3:0]            vis_re;
  logic [3:0][VisAW-1:0] vis_raddr;
  logic [3:0][ VisW-1:0] vis_rdata;
  logic [3:0]            vis_we;
  logic [3:0][VisAW-1:0] vis_waddr;
  logic [3:0][ VisW-1:0] vis_wdata;

  for (genvar b = 0; b < 2; b++) begin : g_space_bank
    sbq_ram_1r1w #(
        .Depth(SupDepth),
        .Width(SupW)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (sup_re[b]),
        .raddr_i(sup_raddr[b]),
        .rdata_o(sup_rdata[b]),
        .we_i   (sup_we[b]),
        .waddr_i(sup_waddr[b]),
        .wdata_i(sup_wdata[b])
    );
  end

  for (genvar b = 2; b < 4; b++) begin : g_time_bank
    sbq_ram_1r1w #(
        .Depth(TdDepth),
        .Width(SupW)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (sup_re[b]),
        .raddr_i(sup_raddr[b][TdAW-1:0]),
        .rdata_o(sup_rdata[b]),
        .we_i   (sup_we[b]),
        .waddr_i(sup_waddr[b][TdAW-1:0]),
        .wdata_i(sup_wdata[b])
    );
    logic unused_high;
    assign unused_high = ^{sup_raddr[b][SupAW-1:TdAW], sup_waddr[b][SupAW-1:TdAW]};
  end

  for (genvar b = 0; b < 4; b++) begin : g_visit_bank
    sbq_ram_1r1w #(
        .Depth(VisDepth),
        .Width(VisW)
    ) u_ram (
        .clk_i  (clk_i),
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

  assign geo_vtx = vertex_t'(pend_vtx_i);

  for (genvar k = 0; k < Dirs; k++) begin : g_geo
    sbq_nbr #(
        .Cfg  (Cfg),
        .vtx_t(vtx_t)
    ) u_nbr (
        .d_i           (d_i),
        .basis_i       (basis_i),
        .layers_i      (layers_i),
        .lower_open_i  (lower_open_i),
        .upper_open_i  (upper_open_i),
        .vtx_i         (pend_vtx_i),
        .dir_i         (dir_e'(k + 1)),
        .exists_o      (geo_exists[k]),
        .far_o         (geo_far[k]),
        .far_boundary_o(geo_far_boundary[k]),
        .time_o        (geo_time[k]),
        // edge owner, slot and data-qubit outputs are not needed in growth
        // verilator lint_off PINCONNECTEMPTY
        .owner_o       (),
        .slot_o        (),
        .data_r_o      (),
        .data_c_o      ()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  // Support keys are offsets from the two indices of the vertex itself. An
  // upper space edge is owned by the row above, one column step to the side.
  logic [SupAW-1:0] space_base;
  logic [SupAW-1:0] time_base;
  logic             col_odd;

  assign space_base = space_index(geo_vtx);
  assign time_base  = time_index(geo_vtx);
  assign col_odd    = (basis_i == BasisX) ? geo_vtx.i[0] : !geo_vtx.i[0];

  always_comb begin
    vertex_t             far_vtx;
    logic    [      1:0] bank;
    logic    [SupAW-1:0] index;
    far_vtx         = '0;
    bank            = '0;
    index           = '0;
    geo_info        = '0;
    geo_info.x      = geo_vtx;
    geo_info.active = pend_active_i;
    geo_info.links  = pend_height_i;
    for (int unsigned k = 0; k < Dirs; k++) begin
      far_vtx = vertex_t'(geo_far[k]);
      geo_info.exists[k] = geo_exists[k];
      geo_info.far_real[k] = geo_exists[k] && !geo_far_boundary[k];
      geo_info.time_edge[k] = geo_time[k];
      unique case (k)
        Ul: begin
          bank  = 2'(BankDr);
          index = space_base - SupAW'(Half) - SupAW'(!col_odd);
        end
        Ur: begin
          bank  = 2'(BankDl);
          index = space_base - SupAW'(Half) + SupAW'(col_odd);
        end
        Td: begin
          bank  = 2'(BankTdEven) | {1'b0, geo_vtx.layer[0]};
          index = time_base;
        end
        Tu: begin
          bank  = 2'(BankTdEven) | {1'b0, !geo_vtx.layer[0]};
          index = time_base + (geo_vtx.layer[0] ? SupAW'(Vpl) : '0);
        end
        Dl: begin
          bank  = 2'(BankDl);
          index = space_base;
        end
        default: begin
          bank  = 2'(BankDr);
          index = space_base;
        end
      endcase
      if (!geo_exists[k]) index = '0;
      geo_info.key[k]       = {bank, index};
      geo_info.vis_bank[k]  = vis_bank(far_vtx.layer[0], far_vtx.i[1]);
      geo_info.vis_index[k] = geo_info.far_real[k] ? vis_index(far_vtx) : '0;
    end
  end

  // ===========================================================================
  // Read stage, two cycles per vertex
  // ===========================================================================

  // Read data is registered at the wrapper output before any compare, because
  // the banks span several macros. The data stage holds a vertex while its
  // first-cycle words pass the register.
  logic                       read_valid_q;
  logic                       read_phase_q;
  info_t                      read_q;
  logic                       read_take;
  logic                       data_valid_q;
  info_t                      data_q;
  logic                       eval_valid_q;
  info_t                      eval_q;
  logic  [     3:0][SupW-1:0] sup_rdata_q;
  logic  [     3:0][VisW-1:0] vis_rdata_q;
  logic  [Dirs-1:0][SupW-1:0] early_sup_q;
  logic  [Dirs-1:0][VisW-1:0] early_vis_q;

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
      early_sup_q[Ul] <= sup_rdata_q[BankDr];
      early_sup_q[Ur] <= sup_rdata_q[BankDl];
      early_sup_q[Td] <= sup_rdata_q[data_q.key[Td][KeyW-1-:2]];
      early_sup_q[Tu] <= sup_rdata_q[data_q.key[Tu][KeyW-1-:2]];
      early_vis_q[Ul] <= vis_rdata_q[data_q.vis_bank[Ul]];
      early_vis_q[Dl] <= vis_rdata_q[data_q.vis_bank[Dl]];
      early_vis_q[Td] <= vis_rdata_q[data_q.vis_bank[Td]];
    end
  end

  // ===========================================================================
  // Evaluation
  // ===========================================================================

  eval_t                         hist_q;
  eval_t                         hist_old_q;
  eval_t                         eval_result;
  logic  [Dirs-1:0][WeightW-1:0] cur_sup;
  logic  [Dirs-1:0]              cur_vis;
  logic  [Dirs-1:0]              inc;
  logic  [Dirs-1:0]              full;
  logic  [Dirs-1:0]              take;

  // offsets of the older and the newer history vertex
  logic  [     1:0][        4:0] near_layer;
  logic  [     1:0][        4:0] near_row;
  logic  [     1:0][        4:0] near_col;

  always_comb begin
    vertex_t cur;
    vertex_t old;
    cur = eval_q.x;
    for (int h = 0; h < 2; h++) begin
      old = (h == 0) ? hist_old_q.info.x : hist_q.info.x;
      near_layer[h] = near_of(OffW'(old.layer), OffW'(cur.layer));
      near_row[h] = near_of(OffW'(old.i), OffW'(cur.i));
      near_col[h] = near_of(col_of(old.jh, old.i[0], basis_i), col_of(cur.jh, cur.i[0], basis_i));
    end
  end

  // The forwarding compares read only some fields of each history entry.
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    logic [Dirs-1:0][SupW-1:0] sup_word;
    logic [Dirs-1:0][VisW-1:0] vis_word;
    sup_word     = early_sup_q;
    vis_word     = early_vis_q;
    sup_word[Dl] = sup_rdata_q[BankDl];
    sup_word[Dr] = sup_rdata_q[BankDr];
    vis_word[Ur] = vis_rdata_q[eval_q.vis_bank[Ur]];
    vis_word[Dr] = vis_rdata_q[eval_q.vis_bank[Dr]];
    vis_word[Tu] = vis_rdata_q[eval_q.vis_bank[Tu]];

    for (int unsigned k = 0; k < Dirs; k++) begin
      cur_sup[k] = sup_value(sup_word[k], tag_i);
      cur_vis[k] = vis_value(vis_word[k], tag_i);
      // Older history first, so the newer one wins. Two vertices share at
      // most one edge, seen from opposite directions, and a frontier holds a
      // vertex once, so a support key is compared with the opposite slot only.
      // Words are read three and two cycles ahead of the evaluation, so the
      // write-backs of the two vertices before can be missed and those of
      // the third one back have landed.
      for (int unsigned h = 0; h < 2; h++) begin
        eval_t src;
        src = (h == 0) ? hist_old_q : hist_q;
        if (src.valid) begin
          if (src.info.exists[Dirs-1-k] && eval_q.exists[k] &&
              src.info.key[Dirs-1-k] == eval_q.key[k]) begin
            cur_sup[k] = src.support[Dirs-1-k];
          end
          // Far ends meet when the history vertex sits at the offset of the
          // two directions, so one offset per axis replaces the address compares.
          for (int unsigned m = 0; m < Dirs; m++) begin
            if (src.info.far_real[m] && eval_q.far_real[k] &&
                near_layer[h][2+StepLayer[k]-StepLayer[m]] &&
                near_row[h][2+StepRow[k]-StepRow[m]] && near_col[h][2+StepCol[k]-StepCol[m]]) begin
              cur_vis[k] = cur_vis[k] | src.take[m];
            end
          end
        end
      end
    end

    for (int unsigned k = 0; k < Dirs; k++) begin
      inc[k]  = eval_q.active && eval_q.exists[k] && (cur_sup[k] < weight_of(eval_q.time_edge[k]));
      full[k] = inc[k] && (cur_sup[k] + WeightW'(1) == weight_of(eval_q.time_edge[k]));
      take[k] = full[k] && eval_q.far_real[k] && !cur_vis[k];
    end

    eval_result.valid = 1'b1;
    eval_result.info  = eval_q;
    eval_result.write = inc;
    for (int unsigned k = 0; k < Dirs; k++) begin
      eval_result.support[k] = cur_sup[k] + WeightW'(inc[k]);
    end
    eval_result.take = take;
  end
  // verilator lint_on UNUSEDSIGNAL

  assign eval_valid_o      = eval_valid_q;
  assign eval_full_count_o = count_ones(full);
  assign eval_links_o      = eval_q.links;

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
      if (ev.info.exists[k] && ev.support[k] < weight_of(ev.info.time_edge[k])) below_any = 1'b1;
    end
    return below_any;
  endfunction

  function automatic logic [Dirs-1:0] full_of(eval_t ev);
    logic [Dirs-1:0] bits;
    for (int unsigned k = 0; k < Dirs; k++) begin
      bits[k] = ev.write[k] && ev.support[k] == weight_of(ev.info.time_edge[k]);
    end
    return bits;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign record_valid_o = write_valid_q && !write_phase_q;
  assign record_x_o     = vtx_t'(hist_q.info.x);
  assign record_take_o  = hist_q.take;
  assign record_self_o  = self_of(hist_q);
  assign record_inc_o   = hist_q.write;
  assign record_full_o  = full_of(hist_q);

  assign busy_o         = read_valid_q || data_valid_q || eval_valid_q || write_valid_q;
  assign read_busy_o    = read_valid_q || data_valid_q;
  assign read_vtx_o     = vtx_t'(data_valid_q ? data_q.x : read_q.x);
  assign write_busy_o   = write_valid_q;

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
    group     = 1'b0;
    bank      = '0;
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

    // reads
    if (read_valid_q && !read_phase_q) begin
      for (int unsigned k = Ul; k <= Tu; k++) begin
        if (read_q.exists[k]) begin
          sup_re[read_q.key[k][KeyW-1-:2]]    = 1'b1;
          sup_raddr[read_q.key[k][KeyW-1-:2]] = read_q.key[k][SupAW-1:0];
        end
      end
      for (int unsigned k = Ul; k <= Dl; k += 2) begin
        if (read_q.far_real[k]) begin
          vis_re[read_q.vis_bank[k]]    = 1'b1;
          vis_raddr[read_q.vis_bank[k]] = read_q.vis_index[k];
        end
      end
    end else if (read_valid_q) begin
      for (int unsigned k = Dl; k <= Dr; k++) begin
        if (read_q.exists[k]) begin
          sup_re[read_q.key[k][KeyW-1-:2]]    = 1'b1;
          sup_raddr[read_q.key[k][KeyW-1-:2]] = read_q.key[k][SupAW-1:0];
        end
      end
      for (int unsigned k = Ur; k <= Dr; k += 2) begin
        if (read_q.far_real[k]) begin
          vis_re[read_q.vis_bank[k]]    = 1'b1;
          vis_raddr[read_q.vis_bank[k]] = read_q.vis_index[k];
        end
      end
    end

    // writes
    if (scrub_valid_i) begin
      for (int unsigned b = 0; b < 2; b++) begin
        sup_we[b]    = 1'b1;
        sup_waddr[b] = space_index(scrub_vtx);
        sup_wdata[b] = {tag_i, WeightW'(0)};
      end
      sup_we[BankTdEven+32'(scrub_vtx.layer[0])]              = 1'b1;
      sup_waddr[BankTdEven+32'(scrub_vtx.layer[0])]           = time_index(scrub_vtx);
      sup_wdata[BankTdEven+32'(scrub_vtx.layer[0])]           = {tag_i, WeightW'(0)};
      vis_we[vis_bank(scrub_vtx.layer[0], scrub_vtx.i[1])]    = 1'b1;
      vis_waddr[vis_bank(scrub_vtx.layer[0], scrub_vtx.i[1])] = vis_index(scrub_vtx);
      vis_wdata[vis_bank(scrub_vtx.layer[0], scrub_vtx.i[1])] = {tag_i, 1'b0};
    end else if (load_valid_i) begin
      vis_we[vis_bank(load_vtx.layer[0], load_vtx.i[1])]    = 1'b1;
      vis_waddr[vis_bank(load_vtx.layer[0], load_vtx.i[1])] = vis_index(load_vtx);
      vis_wdata[vis_bank(load_vtx.layer[0], load_vtx.i[1])] = {tag_i, 1'b1};
    end else if (write_valid_q) begin
      for (int unsigned k = 0; k < Dirs; k++) begin
        group = (k == Dl || k == Dr);
        bank  = hist_q.info.key[k][KeyW-1-:2];
        if (group == write_phase_q && hist_q.write[k]) begin
          sup_we[bank]    = 1'b1;
          sup_waddr[bank] = hist_q.info.key[k][SupAW-1:0];
          sup_wdata[bank] = {tag_i, hist_q.support[k]};
        end
      end
      for (int unsigned k = 0; k < Dirs; k++) begin
        group = (k == Ur || k == Dr || k == Tu);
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

  // the six far ends of a vertex use two words of three visited banks
  visited_banks_apart :
  assert property (@(posedge clk_i) read_valid_q |->
      read_q.vis_bank[Ul] != read_q.vis_bank[Dl] &&
      read_q.vis_bank[Ul] != read_q.vis_bank[Td] && read_q.vis_bank[Dl] != read_q.vis_bank[Td]);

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
`endif

endmodule
