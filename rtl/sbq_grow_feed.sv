// =============================================================================
// sbq_grow_feed.sv : fusion queue of one growth pass
// =============================================================================

`include "sbq_assert.svh"

module sbq_grow_feed #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    parameter type vtx_t = logic [Cfg.LAYER_W+Cfg.ROW_W+Cfg.COL_W-1:0],
    parameter type fuse_edge_t = logic [2*$bits(vtx_t)+4:0]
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
    input  logic start_i,
    input  logic halt_i,
    output logic done_o,

    // edges of an evaluated vertex that reached their weight
    input logic                            record_valid_i,
    input vtx_t                            record_x_i,
    input logic [sbq_pkg::CircuitDirs-1:0] record_full_i,

    // fusion queue toward the fusion unit
    output logic       fuse_valid_o,
    input  logic       fuse_ready_i,
    output fuse_edge_t fuse_edge_o
);

  import sbq_pkg::*;

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned Dirs = CircuitDirs;
  localparam int unsigned QueueDepth = Cfg.LAYERS_MAX * Cfg.S_MAX;
  localparam int unsigned QueueAW = sbq_clog2(QueueDepth);
  localparam int unsigned CountW = sbq_clog2(QueueDepth + 1);

  // one record per vertex, its saturated edges in direction order
  typedef struct packed {
    vtx_t            x;
    logic [Dirs-1:0] full;
  } fuse_rec_t;

  // field names fixed by the fusion interface
  // verilator lint_off SYMRSVDWORD
  typedef struct packed {
    vtx_t x;
    dir_e dir;
    vtx_t far;
    logic far_boundary;
  } edge_t;
  // verilator lint_on SYMRSVDWORD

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
  // Queue memory
  // ===========================================================================

  logic      [ CountW-1:0] count_q;
  logic                    queue_re;
  logic      [QueueAW-1:0] queue_raddr;
  fuse_rec_t               queue_rdata;
  logic                    queue_we;
  fuse_rec_t               queue_wdata;

  assign queue_we    = record_valid_i && record_full_i != '0;
  assign queue_wdata = '{x: record_x_i, full: record_full_i};

  sbq_ram_1r1w #(
      .Depth(QueueDepth),
      .Width($bits(fuse_rec_t))
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (queue_re),
      .raddr_i(queue_raddr),
      .rdata_o(queue_rdata),
      .we_i   (queue_we),
      .waddr_i(QueueAW'(count_q)),
      .wdata_i(queue_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i || pass_start_i) begin
      count_q <= '0;
    end else if (queue_we) begin
      count_q <= count_q + CountW'(1);
    end
  end

  // ===========================================================================
  // Reader and expander
  // ===========================================================================

  logic      [CountW-1:0] index_q;
  logic                   pending_q;
  logic                   land_valid_q;
  fuse_rec_t              queue_rdata_q;
  logic                   bypass;
  logic                   land_bypass_q;
  fuse_rec_t              bypass_q;
  fuse_rec_t              land_rec;
  logic                   rec_valid;
  fuse_rec_t              rec;
  fuse_rec_t              rec_step;
  logic                   rec_flush;
  logic                   feed_fire;
  logic                   rec_issue;
  logic      [       1:0] rec_held;
  logic      [       2:0] read_held;
  logic      [  Dirs-1:0] rec_pick;
  logic                   rec_last;
  edge_t                  feed_edge;
  vtx_t                   feed_far;
  logic                   feed_far_boundary;

  assign rec_pick = lowest_one(rec.full);
  assign rec_last = (rec.full == rec_pick);
  assign feed_fire = fuse_valid_o && fuse_ready_i;

  // Two reads are in flight behind the read data register, so a spare
  // register keeps one record per cycle while the fusion unit keeps up. The
  // first records are read ahead of the start to hide that latency, and only
  // the edge shown to the fusion unit waits for it.
  assign read_held = 3'(rec_held) + 3'(pending_q) + 3'(land_valid_q);
  assign rec_issue = (index_q < count_q) && read_held <= 3'd2 && !halt_i;

  // A record written while the reader is level with the queue lands from the
  // write data, so the last fusions of a pass skip the read latency.
  assign bypass = queue_we && index_q == count_q && !pending_q && read_held <= 3'd2;

  // The queue is read whenever a record waits in it, issued or not, which
  // keeps the fusion unit's ready off the queue address. A word that no
  // issue took is never used.
  assign queue_re = index_q < count_q && !halt_i;
  assign queue_raddr = QueueAW'(index_q);

  sbq_edge_geo #(
      .Cfg  (Cfg),
      .vtx_t(vtx_t)
  ) u_feed_geo (
      .circuit_i     (graph_i == GraphCircuit),
      .d_i           (d_i),
      .basis_i       (basis_i),
      .layers_i      (layers_i),
      .lower_open_i  (lower_open_i),
      .upper_open_i  (upper_open_i),
      .vtx_i         (rec.x),
      .code_i        (dir_of(rec_pick, graph_i)),
      .far_o         (feed_far),
      .far_boundary_o(feed_far_boundary),
      // edge outputs are not needed for a far end
      // verilator lint_off PINCONNECTEMPTY
      .exists_o      (),
      .owner_o       (),
      .slot_o        (),
      .inter_o       (),
      .data_valid_o  (),
      .data_r_o      (),
      .data_c_o      ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign feed_edge = '{
          x: rec.x,
          dir: dir_of(rec_pick, graph_i),
          far: feed_far,
          far_boundary: feed_far_boundary
      };

  assign fuse_valid_o = rec_valid && start_i && !halt_i;
  assign fuse_edge_o = fuse_edge_t'(feed_edge);

  // read data register, and the written record on a bypass
  always_ff @(posedge clk_i) begin
    queue_rdata_q <= queue_rdata;
    if (bypass) bypass_q <= queue_wdata;
  end

  assign land_rec = land_bypass_q ? bypass_q : queue_rdata_q;

  // A stop of the fusion pass drops the records still to be fed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q       <= '0;
      pending_q     <= 1'b0;
      land_valid_q  <= 1'b0;
      land_bypass_q <= 1'b0;
    end else if (clear_i || pass_start_i) begin
      index_q       <= '0;
      pending_q     <= 1'b0;
      land_valid_q  <= 1'b0;
      land_bypass_q <= 1'b0;
    end else if (halt_i) begin
      index_q       <= count_q;
      pending_q     <= 1'b0;
      land_valid_q  <= 1'b0;
      land_bypass_q <= 1'b0;
    end else begin
      pending_q     <= rec_issue;
      land_valid_q  <= pending_q || bypass;
      land_bypass_q <= bypass;
      if (rec_issue || bypass) index_q <= index_q + CountW'(1);
    end
  end

  // record being fed
  assign rec_flush = clear_i || pass_start_i || halt_i;
  assign rec_step  = '{x: rec.x, full: rec.full & ~rec_pick};

  sbq_grow_land #(
      .rec_t(fuse_rec_t)
  ) u_land (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (rec_flush),
      .land_valid_i   (land_valid_q),
      .land_rec_i     (land_rec),
      .rec_valid_o    (rec_valid),
      .rec_o          (rec),
      .rec_done_i     (feed_fire && rec_last),
      .rec_step_i     (feed_fire),
      .rec_step_data_i(rec_step),
      .held_o         (rec_held)
  );

  assign done_o = index_q == count_q && !pending_q && !land_valid_q && !rec_valid && rec_held == '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
  default disable iff (!sbq_checking);

  // queue and record registers
  queue_fits :
  assert property (@(posedge clk_i) 32'(count_q) <= QueueDepth);

  fuse_entry_stable :
  assert property (@(posedge clk_i)
      fuse_valid_o && !fuse_ready_i && !clear_i && !pass_start_i && !halt_i |=>
      halt_i || fuse_valid_o && $stable(
      fuse_edge_o
  ));

  bypass_alone :
  assert property (@(posedge clk_i) bypass |-> !rec_issue);
`endif

endmodule
