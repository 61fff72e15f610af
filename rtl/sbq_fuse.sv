// =============================================================================
// sbq_fuse.sv : fusion unit with root table and pipelined finds
// =============================================================================

`include "sbq_assert.svh"

module sbq_fuse #(
    parameter sbq_pkg::sbq_cfg_t Cfg         = sbq_pkg::SbqCfgDefault,
    parameter type               vtx_t       = logic,
    parameter type               fuse_edge_t = logic,
    parameter int unsigned       HeightW     = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // window start and stop a cycle ahead, and memory scrub
    input logic                     clear_next_i,
    input logic                     flush_next_i,
    input logic [sbq_pkg::TagW-1:0] tag_i,
    input logic                     scrub_valid_i,
    input logic [    Cfg.VTX_W-1:0] scrub_addr_i,

    // loaded defects
    input logic init_valid_i,
    input vtx_t init_vtx_i,

    // root lookup
    input logic find_valid_i,
    output logic find_ready_o,
    input vtx_t find_vtx_i,
    output logic find_rsp_valid_o,
    output logic [Cfg.VTX_W-1:0] find_rsp_root_o,
    output logic find_rsp_parity_o,
    output logic find_rsp_flag_o,
    output logic [HeightW-1:0] find_rsp_height_o,

    // fusion queue and the limit check of its entries
    input  logic       fuse_valid_i,
    output logic       fuse_ready_o,
    input  fuse_edge_t fuse_edge_i,
    output logic       fuse_idle_o,
    input  logic       entry_go_i,
    output logic       entry_head_o,

    // decided entries, one cycle after the decision
    output logic               entry_valid_o,
    output logic [  HeightW:0] entry_links_o,
    output logic [HeightW-1:0] entry_height_o,

    // tree edges in fusion order
    output logic       tree_valid_o,
    output fuse_edge_t tree_edge_o,

    // window state
    output logic [Cfg.DEFECT_W-1:0] odd_o,
    output logic [sbq_pkg::CheckW-1:0] fuse_check_o
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned Depth = (Cfg.LAYERS_MAX + 1) * Cfg.VPL;
  localparam int unsigned AddrW = Cfg.VTX_W;
  // a cluster holds real vertices only, at most LAYERS_MAX * S_MAX
  localparam int unsigned SizeW = Cfg.DEFECT_W;
  localparam int unsigned OddW = Cfg.DEFECT_W;
  localparam int unsigned Jobs = 8;
  localparam int unsigned JobW = 3;
  localparam int unsigned Ports = 2;
  localparam int unsigned Sides = 2 * Jobs;
  localparam int unsigned CompDepth = 4;
  localparam int unsigned CompW = 2;
  localparam int unsigned LinkMax = sbq_pkg::sbq_link_max(Cfg.D_MAX);

  typedef logic [AddrW-1:0] addr_t;

  typedef struct packed {
    logic [SizeW-1:0]   size;
    logic [HeightW-1:0] height;
    logic               parity;
    logic               flag;
  } root_data_t;

  // parent table word, is_self set on a root
  typedef struct packed {
    logic [sbq_pkg::TagW-1:0] tag;
    logic                     is_self;
    addr_t                    parent;
  } link_word_t;

  // root table word, meaningful for roots only
  typedef struct packed {
    logic [sbq_pkg::TagW-1:0] tag;
    root_data_t               data;
  } root_word_t;

  // Table update of one cycle. A merge makes the loser a child of the winner
  // and gives the winner new data. Otherwise only the winner's data changes.
  typedef struct packed {
    logic       valid;
    logic       merge;
    addr_t      winner_addr;
    root_data_t data;
    addr_t      loser_addr;
  } update_t;

  typedef enum logic [2:0] {
    SideOff   = 3'd0,
    SideRead  = 3'd1,
    SideWait  = 3'd2,
    SideHave  = 3'd3,
    SideAlias = 3'd4
  } side_state_e;

  // One find in progress: the current address and, once read, its word.
  // Vertices are held by table address only. The start vertex is the job's
  // own edge end, so its address is formed again when the job retires.
  typedef struct packed {
    side_state_e state;
    addr_t       addr;
    logic        root;
    addr_t       parent_addr;
    root_data_t  data;
    logic [1:0]  hops;
  } side_t;

  typedef struct packed {
    logic            valid;
    logic [JobW-1:0] job;
    logic            side;
  } read_t;

  typedef struct packed {
    addr_t addr;
    addr_t root;
  } comp_t;

  localparam int unsigned LinkW = $bits(link_word_t);
  localparam int unsigned RootW = $bits(root_word_t);

  localparam root_data_t RootReset = '{size: SizeW'(1), height: '0, parity: 1'b0, flag: 1'b0};

  function automatic addr_t vtx_addr(vtx_t vtx);
    return addr_t'(vtx.layer) * addr_t'(Cfg.VPL) + addr_t'(vtx.plaq.i) * addr_t'(Cfg.HALF) +
        addr_t'(vtx.plaq.jh);
  endfunction

  function automatic logic [1:0] hop_inc(logic [1:0] hops);
    return (hops == 2'd3) ? hops : hops + 2'd1;
  endfunction

  // Bring a held root up to date with one table update. A root that lost a
  // merge is replaced by the winner, whose word is in the update itself.
  function automatic side_t side_snoop(side_t side, update_t update);
    side_t result;
    result = side;
    if (update.valid && side.state == SideHave && side.root) begin
      if (update.merge && side.addr == update.loser_addr) begin
        result.addr = update.winner_addr;
        result.data = update.data;
        result.hops = hop_inc(side.hops);
      end else if (side.addr == update.winner_addr) begin
        result.data = update.data;
      end
    end
    return result;
  endfunction

  // Root flag, parent and data are not read before a landing or a root
  // hand-over writes them, so a new find leaves them as they are.
  function automatic side_t side_start(side_t side, addr_t addr, logic used, logic shared);
    side_t result;
    result       = side;
    result.state = !used ? SideOff : shared ? SideAlias : SideRead;
    result.addr  = addr;
    result.hops  = '0;
    return result;
  endfunction


  // ===========================================================================
  // Declarations
  // ===========================================================================

  logic       [           Jobs-1:0] job_valid_q;
  logic       [           Jobs-1:0] job_find_q;
  fuse_edge_t                       job_edge_q     [     Jobs];
  side_t                            side_q         [     Jobs] [2];
  side_t                            side_eff       [     Jobs] [2];
  side_t                            side_d         [     Jobs] [2];
  logic                             clear_q;
  logic                             flush_q;
  logic       [           JobW-1:0] head_q;
  logic       [           JobW-1:0] tail_q;
  logic       [           JobW-1:0] head_next;
  logic       [             JobW:0] count_q;

  update_t                          update_q;
  update_t                          update_prev_q;
  update_t                          update_old_q;
  update_t                          update_d;

  logic       [          Ports-1:0] issue_valid;
  logic       [           JobW-1:0] issue_job      [    Ports];
  logic                             issue_side     [    Ports];
  addr_t                            issue_addr     [    Ports];
  read_t                            read_q         [    Ports];
  read_t                            land_q         [    Ports];
  link_word_t                       link_rdata     [    Ports];
  root_word_t                       root_rdata     [    Ports];
  link_word_t                       link_q         [    Ports];
  root_word_t                       root_q         [    Ports];
  addr_t                            land_parent    [    Ports];
  side_t                            land_side      [    Ports];

  logic                             link_we;
  addr_t                            link_waddr;
  link_word_t                       link_wdata;
  logic                             root_we;
  addr_t                            root_waddr;
  root_word_t                       root_wdata;

  logic                             take;
  logic                             take_find;
  fuse_edge_t                       take_edge;
  addr_t                            take_x_addr;
  logic                             take_alias;
  addr_t                            take_far_addr;

  // Head sides are roots, so their link fields are not read.
  // verilator lint_off UNUSEDSIGNAL
  side_t                            head_a;
  side_t                            head_b;
  // verilator lint_on UNUSEDSIGNAL
  logic                             head_ready;
  logic                             decide;
  logic                             decide_find;
  logic                             boundary;
  logic                             a_wins;
  addr_t                            winner_addr;
  logic       [          SizeW-1:0] winner_size;
  addr_t                            loser_addr;
  root_data_t                       merged;
  logic                             tree;
  logic       [           OddW-1:0] odd_q;
  logic       [           OddW-1:0] odd_d;
  logic       [sbq_pkg::CheckW-1:0] check_q;

  logic                             tree_valid_q;
  fuse_edge_t                       tree_edge_q;
  logic                             rsp_valid_q;
  addr_t                            rsp_root_q;
  logic                             rsp_parity_q;
  logic                             rsp_flag_q;
  logic       [        HeightW-1:0] rsp_height_q;
  logic                             entry_valid_q;
  logic       [          HeightW:0] entry_links_q;
  logic       [        HeightW-1:0] entry_height_q;
  logic       [        HeightW-1:0] height_a_wins;
  logic       [        HeightW-1:0] height_b_wins;

  comp_t                            comp_q         [CompDepth];
  logic       [          CompW-1:0] comp_head_q;
  logic       [          CompW-1:0] comp_tail_q;
  logic       [            CompW:0] comp_count_q;
  logic       [                1:0] comp_push;
  logic       [                1:0] comp_write;
  logic       [          CompW-1:0] comp_slot      [        2];
  logic       [          CompW-1:0] comp_tail_d;
  logic       [            CompW:0] comp_count_d;
  comp_t                            comp_entry     [        2];
  logic                             comp_pop;

  // ===========================================================================
  // Window clear and stop
  // ===========================================================================

  // The senders give the next values of their clear and flush registers,
  // which are kept here as copies, so that the ports end at flops and never
  // reach the table addresses.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      clear_q <= clear_next_i;
      flush_q <= flush_next_i;
    end
  end

  // ===========================================================================
  // Intake
  // ===========================================================================

  // Fusion entries take precedence. Finds and fusions share the job ring, so
  // a find issued after a fusion sees its union.
  assign fuse_ready_o = count_q != (JobW + 1)'(Jobs) && !flush_q;
  assign find_ready_o = fuse_ready_o && !fuse_valid_i;
  assign take         = (fuse_valid_i || find_valid_i) && fuse_ready_o && !clear_q && !flush_q;
  assign take_find    = !fuse_valid_i;

  always_comb begin
    take_edge = fuse_edge_i;
    if (take_find) begin
      take_edge   = '0;
      take_edge.x = find_vtx_i;
    end
  end

  assign take_x_addr = vtx_addr(take_edge.x);

  // Consecutive entries of one vertex share the find of x. The new job waits
  // for the root that its predecessor decides on, so x is read once.
  assign take_alias    = job_valid_q[tail_q-JobW'(1)] && !(decide && head_q == tail_q - JobW'(1)) &&
      job_edge_q[tail_q-JobW'(1)].x == take_edge.x;
  assign take_far_addr = vtx_addr(take_edge.far);

  // ===========================================================================
  // Table updates seen by held roots
  // ===========================================================================

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      for (int k = 0; k < 2; k++) begin
        side_eff[j][k] = side_snoop(side_q[j][k], update_q);
      end
    end
  end

  // ===========================================================================
  // Read issue, two ports, oldest job first
  // ===========================================================================

  // Sides are numbered 2 * job + side. The wanting sides are rotated so that
  // the head comes first, the lowest two are picked, and the picks are
  // rotated back, which keeps the scan free of per-position job muxes.
  logic  [Sides-1:0] want;
  logic  [Sides-1:0] want_rotated;
  logic  [Sides-1:0] pick_rotated [Ports];
  logic  [Sides-1:0] issue_hit    [Ports];
  addr_t             want_addr    [Sides];
  logic  [Sides-1:0] land_link;
  logic  [Ports-1:0] port_link;

  // A landing on a link follows it in the same cycle. A vertex that is not a
  // root never becomes one again, so the table updates do not touch it.
  always_comb begin
    land_link = '0;
    for (int p = 0; p < Ports; p++) begin
      port_link[p] = land_q[p].valid && !land_side[p].root;
      if (port_link[p]) land_link[2*land_q[p].job+32'(land_q[p].side)] = 1'b1;
    end
  end

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      for (int k = 0; k < 2; k++) begin
        want[2*j+k] = job_valid_q[j] && (side_q[j][k].state == SideRead ||
            (side_q[j][k].state == SideHave && !side_q[j][k].root) || land_link[2*j+k]);
        want_addr[2*j+k] = (side_q[j][k].state == SideRead) ? side_q[j][k].addr :
            side_q[j][k].parent_addr;
        for (int p = 0; p < Ports; p++) begin
          if (port_link[p] && land_q[p].job == JobW'(j) && land_q[p].side == 1'(k)) begin
            want_addr[2*j+k] = land_parent[p];
          end
        end
      end
    end
  end

  always_comb begin
    logic [Sides-1:0] rest;
    want_rotated    = Sides'({want, want} >> {head_q, 1'b0});
    pick_rotated[0] = want_rotated & (~want_rotated + Sides'(1));
    rest            = want_rotated & ~pick_rotated[0];
    pick_rotated[1] = rest & (~rest + Sides'(1));
  end

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      issue_hit[p] = Sides'({pick_rotated[p], pick_rotated[p]} >>
          ((JobW + 2)'(Sides) - (JobW + 2)'({head_q, 1'b0})));
      issue_valid[p] = pick_rotated[p] != '0 && !clear_q && !flush_q;
      issue_job[p] = '0;
      issue_side[p] = 1'b0;
      issue_addr[p] = '0;
      for (int n = 0; n < Sides; n++) begin
        issue_job[p]  = issue_job[p] | (issue_hit[p][n] ? JobW'(n / 2) : '0);
        issue_side[p] = issue_side[p] | (issue_hit[p][n] && n % 2 == 1);
        issue_addr[p] = issue_addr[p] | (issue_hit[p][n] ? want_addr[n] : '0);
      end
    end
  end

  // ===========================================================================
  // Root table, one copy per read port
  // ===========================================================================

  // Landed words are compared with a registered copy of the tag, which keeps
  // the tag port off the link-follow path into the table addresses. The tag
  // changes only after a clear, when no read is in flight, so the copy is
  // current for every landing.
  logic [sbq_pkg::TagW-1:0] read_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q <= '0;
    end else begin
      read_tag_q <= tag_i;
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_port
    sbq_ram_1r1w #(
        .Depth(Depth),
        .Width(LinkW)
    ) u_link (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (issue_valid[p]),
        .raddr_i(issue_addr[p]),
        .rdata_o(link_rdata[p]),
        .we_i   (link_we),
        .waddr_i(link_waddr),
        .wdata_i(link_wdata)
    );

    sbq_ram_1r1w #(
        .Depth(Depth),
        .Width(RootW)
    ) u_root (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (issue_valid[p]),
        .raddr_i(issue_addr[p]),
        .rdata_o(root_rdata[p]),
        .we_i   (root_we),
        .waddr_i(root_waddr),
        .wdata_i(root_wdata)
    );

    // The read data cross the macro array, so they are registered before
    // any compare or forwarding uses them.
    always_ff @(posedge clk_i) begin
      link_q[p] <= link_rdata[p];
      root_q[p] <= root_rdata[p];
    end

    assign land_parent[p] = link_q[p].parent;

    // The read missed the update written in its own cycle (update_old_q), the
    // one written while its data were registered (update_prev_q) and the one
    // being written now (update_q), so all three are applied here, oldest
    // first.
    always_comb begin
      side_t side;
      side = side_q[land_q[p].job][land_q[p].side];
      side.state = SideHave;
      side.root = 1'b1;
      if (link_q[p].tag == read_tag_q && !link_q[p].is_self) begin
        side.root = 1'b0;
      end
      side.parent_addr = land_parent[p];
      side.data = (root_q[p].tag == read_tag_q) ? root_q[p].data : RootReset;
      side = side_snoop(side, update_old_q);
      side = side_snoop(side, update_prev_q);
      land_side[p] = side_snoop(side, update_q);
    end

    // a clear or a flush drops the reads still in flight
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q[p] <= '0;
        land_q[p] <= '0;
      end else begin
        read_q[p].valid <= issue_valid[p];
        read_q[p].job   <= issue_job[p];
        read_q[p].side  <= issue_side[p];
        land_q[p].valid <= read_q[p].valid && !clear_q && !flush_q;
        land_q[p].job   <= read_q[p].job;
        land_q[p].side  <= read_q[p].side;
      end
    end
  end

  // ===========================================================================
  // Side state
  // ===========================================================================

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      for (int k = 0; k < 2; k++) begin
        side_d[j][k] = side_eff[j][k];
      end
    end

    // landings
    for (int j = 0; j < Jobs; j++) begin
      for (int k = 0; k < 2; k++) begin
        for (int p = 0; p < Ports; p++) begin
          if (land_q[p].valid && land_q[p].job == JobW'(j) && land_q[p].side == 1'(k)) begin
            side_d[j][k] = land_side[p];
          end
        end
      end
    end

    // chase one link further on issue, also straight from a landing
    for (int j = 0; j < Jobs; j++) begin
      for (int k = 0; k < 2; k++) begin
        if (issue_valid[0] && issue_hit[0][2*j+k] || issue_valid[1] && issue_hit[1][2*j+k]) begin
          if (side_d[j][k].state == SideHave) begin
            side_d[j][k].addr = side_d[j][k].parent_addr;
            side_d[j][k].hops = hop_inc(side_d[j][k].hops);
          end
          side_d[j][k].state = SideWait;
        end
      end
    end

    for (int j = 0; j < Jobs; j++) begin
      if (take && tail_q == JobW'(j)) begin
        side_d[j][0] = side_start(side_d[j][0], take_x_addr, 1'b1, take_alias);
        side_d[j][1] =
            side_start(side_d[j][1], take_far_addr, !take_find && !take_edge.far_boundary, 1'b0);
      end
    end

    // The root of x passes from a deciding job to the next one. Its start
    // address is the same x, and the parent of a root is not read.
    for (int j = 0; j < Jobs; j++) begin
      if (decide && head_next == JobW'(j) && job_valid_q[j] && side_q[j][0].state == SideAlias) begin
        side_d[j][0].state = head_a.state;
        side_d[j][0].addr  = head_a.addr;
        side_d[j][0].root  = head_a.root;
        side_d[j][0].data  = head_a.data;
        side_d[j][0].hops  = '0;
      end
    end
  end

  assign head_next = head_q + JobW'(1);

  // ===========================================================================
  // Head decision, one job per cycle
  // ===========================================================================

  assign head_a = side_eff[head_q][0];
  assign head_b = side_eff[head_q][1];
  assign head_ready = job_valid_q[head_q] && head_a.state == SideHave && head_a.root &&
      (head_b.state == SideOff || (head_b.state == SideHave && head_b.root));

  // A loaded defect owns the update slot of its cycle. A fusion entry waits
  // for its limit check, a lookup does not.
  assign decide = head_ready && !init_valid_i && !clear_q && !flush_q &&
      (job_find_q[head_q] || entry_go_i);
  assign entry_head_o = job_valid_q[head_q] && !job_find_q[head_q];
  assign decide_find = job_find_q[head_q];
  assign boundary = head_b.state == SideOff;

  // union by size, lower address on a tie
  assign a_wins = (head_a.data.size > head_b.data.size) ||
      (head_a.data.size == head_b.data.size && head_a.addr < head_b.addr);
  assign winner_addr = a_wins ? head_a.addr : head_b.addr;
  assign winner_size = a_wins ? head_a.data.size : head_b.data.size;
  assign loser_addr = a_wins ? head_b.addr : head_a.addr;
  // both outcomes of the height, formed beside the size compare
  assign height_a_wins = (head_b.data.height >= head_a.data.height) ?
      head_b.data.height + HeightW'(1) : head_a.data.height;
  assign height_b_wins = (head_a.data.height >= head_b.data.height) ?
      head_a.data.height + HeightW'(1) : head_b.data.height;
  assign merged = '{
          size: head_a.data.size + head_b.data.size,
          height: a_wins ? height_a_wins : height_b_wins,
          parity: head_a.data.parity ^ head_b.data.parity,
          flag: head_a.data.flag | head_b.data.flag
      };

  always_comb begin
    update_d = '0;
    odd_d    = odd_q;
    tree     = 1'b0;
    if (init_valid_i) begin
      update_d.valid       = 1'b1;
      update_d.winner_addr = vtx_addr(init_vtx_i);
      update_d.data        = '{size: SizeW'(1), height: '0, parity: 1'b1, flag: 1'b0};
      odd_d                = odd_q + OddW'(1);
    end else if (decide && !decide_find) begin
      if (boundary) begin
        if (!head_a.data.flag) begin
          tree                 = 1'b1;
          update_d.valid       = 1'b1;
          update_d.winner_addr = head_a.addr;
          update_d.data        = head_a.data;
          update_d.data.flag   = 1'b1;
          odd_d                = odd_q - OddW'(head_a.data.parity);
        end
      end else if (head_a.addr != head_b.addr) begin
        tree = !(head_a.data.flag && head_b.data.flag);
        update_d.valid = 1'b1;
        update_d.merge = 1'b1;
        update_d.winner_addr = winner_addr;
        update_d.data = merged;
        update_d.loser_addr = loser_addr;
        odd_d = odd_q - OddW'(head_a.data.parity && !head_a.data.flag) -
            OddW'(head_b.data.parity && !head_b.data.flag) +
            OddW'(merged.parity && !merged.flag);
      end
    end
  end

  // ===========================================================================
  // Job ring
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= '0;
      job_find_q  <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
      for (int j = 0; j < Jobs; j++) begin
        job_edge_q[j] <= '0;
        side_q[j][0]  <= '0;
        side_q[j][1]  <= '0;
      end
    end else if (clear_q || flush_q) begin
      job_valid_q <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
    end else begin
      for (int j = 0; j < Jobs; j++) begin
        side_q[j][0] <= side_d[j][0];
        side_q[j][1] <= side_d[j][1];
      end
      if (take) begin
        job_valid_q[tail_q] <= 1'b1;
        job_find_q[tail_q]  <= take_find;
        job_edge_q[tail_q]  <= take_edge;
        tail_q              <= tail_q + JobW'(1);
      end
      if (decide) begin
        job_valid_q[head_q] <= 1'b0;
        head_q              <= head_q + JobW'(1);
      end
      count_q <= count_q + (JobW + 1)'(take) - (JobW + 1)'(decide);
    end
  end

  // ===========================================================================
  // Table writes
  // ===========================================================================

  // Updates are written one cycle after the decision. A clear stops them,
  // because the tag they would carry already belongs to the next window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q      <= '0;
      update_prev_q <= '0;
      update_old_q  <= '0;
    end else if (clear_q) begin
      update_q      <= '0;
      update_prev_q <= '0;
      update_old_q  <= '0;
    end else begin
      update_q      <= update_d;
      update_prev_q <= update_q;
      update_old_q  <= update_prev_q;
    end
  end

  // path compression fills write cycles that no union uses
  assign comp_pop = comp_count_q != '0 && !scrub_valid_i && !clear_q &&
      !(update_q.valid && update_q.merge);

  always_comb begin
    link_we    = 1'b0;
    link_waddr = '0;
    link_wdata = '0;
    if (scrub_valid_i) begin
      link_we            = 1'b1;
      link_waddr         = scrub_addr_i;
      link_wdata.tag     = tag_i;
      link_wdata.is_self = 1'b1;
    end else if (update_q.valid && update_q.merge && !clear_q) begin
      link_we           = 1'b1;
      link_waddr        = update_q.loser_addr;
      link_wdata.tag    = tag_i;
      link_wdata.parent = update_q.winner_addr;
    end else if (comp_pop) begin
      link_we           = 1'b1;
      link_waddr        = comp_q[comp_head_q].addr;
      link_wdata.tag    = tag_i;
      link_wdata.parent = comp_q[comp_head_q].root;
    end
  end

  always_comb begin
    root_we    = 1'b0;
    root_waddr = '0;
    root_wdata = '0;
    if (scrub_valid_i) begin
      root_we         = 1'b1;
      root_waddr      = scrub_addr_i;
      root_wdata.tag  = tag_i;
      root_wdata.data = RootReset;
    end else if (update_q.valid && !clear_q) begin
      root_we         = 1'b1;
      root_waddr      = update_q.winner_addr;
      root_wdata.tag  = tag_i;
      root_wdata.data = update_q.data;
    end
  end

  // ===========================================================================
  // Path compression queue
  // ===========================================================================

  // A retiring find that took two links or more points its start vertex at
  // the root. Entries that find the queue full are dropped, which is safe
  // because compression never changes a root.
  always_comb begin
    comp_push     = '0;
    comp_entry[0] = '{addr: vtx_addr(job_edge_q[head_q].x), root: head_a.addr};
    comp_entry[1] = '{addr: vtx_addr(job_edge_q[head_q].far), root: head_b.addr};
    if (decide) begin
      comp_push[0] = head_a.hops >= 2'd2;
      comp_push[1] = head_b.state != SideOff && head_b.hops >= 2'd2;
    end
  end

  always_comb begin
    comp_tail_d  = comp_tail_q;
    comp_count_d = comp_count_q - (CompW + 1)'(comp_pop);
    comp_write   = '0;
    comp_slot[0] = comp_tail_q;
    comp_slot[1] = comp_tail_q;
    for (int k = 0; k < 2; k++) begin
      if (comp_push[k] && comp_count_d != (CompW + 1)'(CompDepth)) begin
        comp_write[k] = 1'b1;
        comp_slot[k]  = comp_tail_d;
        comp_tail_d   = comp_tail_d + CompW'(1);
        comp_count_d  = comp_count_d + (CompW + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_head_q  <= '0;
      comp_tail_q  <= '0;
      comp_count_q <= '0;
      for (int e = 0; e < CompDepth; e++) comp_q[e] <= '0;
    end else if (clear_q) begin
      comp_head_q  <= '0;
      comp_tail_q  <= '0;
      comp_count_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (comp_write[k]) comp_q[comp_slot[k]] <= comp_entry[k];
      end
      comp_tail_q  <= comp_tail_d;
      comp_count_q <= comp_count_d;
      if (comp_pop) comp_head_q <= comp_head_q + CompW'(1);
    end
  end

  // ===========================================================================
  // Outputs and window state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_q          <= '0;
      check_q        <= '0;
      tree_valid_q   <= 1'b0;
      tree_edge_q    <= '0;
      rsp_valid_q    <= 1'b0;
      rsp_root_q     <= '0;
      rsp_parity_q   <= 1'b0;
      rsp_flag_q     <= 1'b0;
      rsp_height_q   <= '0;
      entry_valid_q  <= 1'b0;
      entry_links_q  <= '0;
      entry_height_q <= '0;
    end else if (clear_q) begin
      odd_q         <= '0;
      check_q       <= '0;
      tree_valid_q  <= 1'b0;
      rsp_valid_q   <= 1'b0;
      entry_valid_q <= 1'b0;
    end else begin
      odd_q         <= odd_d;
      tree_valid_q  <= decide && !decide_find && tree;
      rsp_valid_q   <= decide && decide_find;
      entry_valid_q <= decide && !decide_find;
      if (decide) begin
        tree_edge_q <= job_edge_q[head_q];
        rsp_root_q <= head_a.addr;
        rsp_parity_q <= head_a.data.parity;
        rsp_flag_q <= head_a.data.flag;
        rsp_height_q <= head_a.data.height;
        entry_links_q <= (HeightW + 1)'(head_a.data.height) +
            (boundary ? '0 : (HeightW + 1)'(head_b.data.height));
        entry_height_q <= update_d.merge ? merged.height : '0;
      end
      if (update_q.valid && update_q.merge) begin
        check_q <= {check_q[sbq_pkg::CheckW-2:0], check_q[sbq_pkg::CheckW-1]} ^
            {16'(update_q.winner_addr), 16'(update_q.loser_addr)};
      end
    end
  end

  assign tree_valid_o = tree_valid_q;
  assign tree_edge_o = tree_edge_q;
  assign find_rsp_valid_o = rsp_valid_q;
  assign find_rsp_root_o = rsp_root_q;
  assign find_rsp_parity_o = rsp_parity_q;
  assign find_rsp_flag_o = rsp_flag_q;
  assign find_rsp_height_o = rsp_height_q;
  assign entry_valid_o = entry_valid_q;
  assign entry_links_o = entry_links_q;
  assign entry_height_o = entry_height_q;
  assign odd_o = odd_q;
  assign fuse_check_o = check_q;

  assign fuse_idle_o = count_q == '0 && !update_q.valid && comp_count_q == '0 &&
      !tree_valid_q && !rsp_valid_q && !entry_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
  default disable iff (!sbq_checking);

  // input handshakes
  fuse_input_stable :
  assert property (@(posedge clk_i)
      fuse_valid_i && !fuse_ready_o && !clear_q && !flush_q |=> flush_q || fuse_valid_i && $stable(
      fuse_edge_i
  ));

  find_input_stable :
  assert property (@(posedge clk_i)
      find_valid_i && !find_ready_o && !fuse_valid_i && !clear_q && !flush_q |=>
      flush_q || find_valid_i && $stable(
      find_vtx_i
  ));

  count_in_range :
  assert property (@(posedge clk_i) 32'(count_q) <= Jobs);

  // the union of a root with itself never reaches the table
  merge_distinct_roots :
  assert property (@(posedge clk_i)
      update_d.valid && update_d.merge |-> update_d.winner_addr != update_d.loser_addr);

  // union by size keeps every height within the build's bound
  merge_height_bound :
  assert property (@(posedge clk_i)
      update_d.valid && update_d.merge |-> 32'(merged.height) <= LinkMax);

  entry_after_check :
  assert property (@(posedge clk_i) decide && !decide_find |-> entry_go_i);

  merge_size_grows :
  assert property (@(posedge clk_i) update_d.valid && update_d.merge |-> merged.size > winner_size);

  // both roots of a decision are live roots after the last update
  decide_on_roots :
  assert property (@(posedge clk_i) decide |-> head_a.root && (boundary || head_b.root));

  odd_no_underflow :
  assert property (@(posedge clk_i)
      decide && !decide_find && update_d.valid |->
      32'(odd_q) + 32'(!boundary && merged.parity && !merged.flag) >=
      32'(head_a.data.parity && !head_a.data.flag) +
      32'(!boundary && head_b.data.parity && !head_b.data.flag));

  odd_no_overflow :
  assert property (@(posedge clk_i) init_valid_i |-> odd_q != '1);

  landing_on_waiting_side :
  assert property (@(posedge clk_i)
      land_q[0].valid |-> side_q[land_q[0].job][land_q[0].side].state == SideWait);

  scrub_when_idle :
  assert property (@(posedge clk_i) scrub_valid_i |-> fuse_idle_o);

  tag_changes_when_idle :
  assert property (@(posedge clk_i) $changed(
      tag_i
  ) |-> $past(
      fuse_idle_o
  ) || $past(
      clear_q
  ) || clear_q);

  // landed words are compared with the current tag
  logic [Ports-1:0] landing;

  always_comb begin
    for (int p = 0; p < Ports; p++) landing[p] = land_q[p].valid;
  end

  read_tag_current :
  assert property (@(posedge clk_i) landing != '0 |-> read_tag_q == tag_i);

  comp_count_in_range :
  assert property (@(posedge clk_i) 32'(comp_count_q) <= CompDepth);

  // cluster parity and flag, accumulated along the unions the unit decides

  // The shadow holds one bit per table word, 8,424 at D_MAX 17, which is past
  // the simulator's replication warning limit for its clears.
  /* verilator lint_off WIDTHCONCAT */
  logic [Depth-1:0] shadow_parity_q;
  logic [Depth-1:0] shadow_flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_parity_q <= '0;
      shadow_flag_q   <= '0;
    end else if (clear_q) begin
      shadow_parity_q <= '0;
      shadow_flag_q   <= '0;
    end else if (init_valid_i) begin
      shadow_parity_q[vtx_addr(init_vtx_i)] <= 1'b1;
    end else if (decide && !decide_find) begin
      if (boundary) begin
        shadow_flag_q[head_a.addr] <= 1'b1;
      end else if (head_a.addr != head_b.addr) begin
        shadow_parity_q[winner_addr] <= shadow_parity_q[head_a.addr] ^ shadow_parity_q[head_b.addr];
        shadow_flag_q[winner_addr] <= shadow_flag_q[head_a.addr] | shadow_flag_q[head_b.addr];
      end
    end
  end
  /* verilator lint_on WIDTHCONCAT */

  // a root's parity is the XOR of its cluster's defects
  root_parity :
  assert property (@(posedge clk_i)
      decide |-> head_a.data.parity == shadow_parity_q[head_a.addr] &&
      (boundary || head_b.data.parity == shadow_parity_q[head_b.addr]));

  root_flag :
  assert property (@(posedge clk_i)
      decide |-> head_a.data.flag == shadow_flag_q[head_a.addr] &&
      (boundary || head_b.data.flag == shadow_flag_q[head_b.addr]));
`endif

endmodule
