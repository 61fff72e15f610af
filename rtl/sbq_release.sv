// =============================================================================
// sbq_release.sv : release table, spacing check and commit stream
// =============================================================================

`include "sbq_assert.svh"

module sbq_release #(
    parameter sbq_pkg::sbq_cfg_t Cfg     = sbq_pkg::SbqCfgDefault,
    parameter type               epoch_t = logic,
    parameter int unsigned       BeatW   = Cfg.BEAT_W
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // cycle counter
    output logic   [sbq_pkg::CycleW-1:0] cycle_o,
    // spacing query
    input  logic                         query_valid_i,
    // compared in its low SpacingW bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic   [sbq_pkg::CycleW-1:0] query_time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         query_ok_o,
    // reservation
    output logic                         free_o,
    output logic   [      Cfg.REL_W-1:0] free_id_o,
    output logic                         freed_o,
    input  logic                         reserve_valid_i,
    input  epoch_t                       reserve_i,
    // record body
    input  logic                         body_valid_i,
    input  logic   [      Cfg.REL_W-1:0] body_rel_i,
    input  logic   [          BeatW-1:0] body_beat_i,
    input  logic   [ sbq_pkg::DataW-1:0] body_data_i,
    input  logic                         done_valid_i,
    input  logic   [      Cfg.REL_W-1:0] done_rel_i,
    input  logic   [                1:0] done_flip_i,
    // commit stream
    output logic                         m_axis_tvalid_o,
    input  logic                         m_axis_tready_i,
    output logic   [ sbq_pkg::DataW-1:0] m_axis_tdata_o,
    output logic                         m_axis_tlast_o,
    output logic                         m_axis_tuser_o,
    // strobe
    output logic                         flip_strobe_o,
    output logic   [                1:0] flip_o,
    // events
    output logic                         late_o,
    output logic                         incomplete_o,
    output logic                         overlap_o,
    // weight bank of a circuit-level experiment whose final record is due
    output logic                         bank_release_o,
    output logic                         bank_release_bank_o
);

  import sbq_pkg::*;

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Entries = Cfg.REL_ENTRIES;
  localparam int unsigned RelW = Cfg.REL_W;
  localparam int unsigned BeatSlots = 1 << BeatW;
  localparam int unsigned BodyDepth = Entries * BeatSlots;
  localparam int unsigned BodyAddrW = $clog2(BodyDepth);
  localparam int unsigned QueueW = $clog2(Entries + 1);

  localparam logic [SpacingW-1:0] ReleaseGap = SpacingW'(Cfg.REL_GAP);

  // ===========================================================================
  // Record length per distance and section count
  // ===========================================================================

  function automatic logic [BeatW-1:0] mask_beats(logic [DistW-1:0] d);
    return BeatW'(record_mask_beats(d));
  endfunction

  function automatic logic [BeatW-1:0] cross_beats(logic [DistW-1:0] d);
    return BeatW'(record_cross_beats(d));
  endfunction

  function automatic logic [BeatW-1:0] record_beats(logic [DistW-1:0] d, logic [2:0] sections,
                                                    logic final_epoch);
    logic [BeatW-1:0] b_section;
    logic [BeatW-1:0] a_section;
    b_section = BeatW'(1) + mask_beats(d);
    a_section = b_section + BeatW'(2) * cross_beats(d);
    if (sections == 3'd4) return BeatW'(2) + BeatW'(2) * b_section + BeatW'(2) * a_section;
    if (final_epoch) return BeatW'(2) + BeatW'(2) * b_section;
    return BeatW'(2) + BeatW'(2) * a_section;
  endfunction

  // ===========================================================================
  // Cycle counter
  // ===========================================================================

  logic [CycleW-1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle_q <= '0;
    else cycle_q <= cycle_q + CycleW'(1);
  end

  assign cycle_o = cycle_q;

  // ===========================================================================
  // Release table
  // ===========================================================================

  logic   [Entries-1:0]             used_q;
  logic   [Entries-1:0]             done_q;
  logic   [Entries-1:0]             fired_q;
  logic   [Entries-1:0][CycleW-1:0] due_q;
  epoch_t [Entries-1:0]             epoch_q;
  logic   [Entries-1:0][ BeatW-1:0] beats_q;
  logic   [Entries-1:0][       1:0] flip_q;

  logic   [Entries-1:0]             hit;
  logic   [Entries-1:0]             fire_q;
  logic   [Entries-1:0]             retire;
  logic   [   RelW-1:0]             fire_rel;
  logic                             fire_any_q;

  // due next cycle, registered so the strobe lands on the due cycle itself
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      hit[e] = used_q[e] && !fired_q[e] && (due_q[e] == cycle_q + CycleW'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q     <= '0;
      fire_any_q <= 1'b0;
    end else begin
      fire_q     <= hit;
      fire_any_q <= |hit;
    end
  end

  always_comb begin
    fire_rel = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (fire_q[e]) fire_rel = RelW'(e);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q  <= '0;
      done_q  <= '0;
      fired_q <= '0;
      due_q   <= '0;
      epoch_q <= '0;
      beats_q <= '0;
      flip_q  <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (retire[e]) begin
          used_q[e]  <= 1'b0;
          done_q[e]  <= 1'b0;
          fired_q[e] <= 1'b0;
        end
        if (fire_q[e]) fired_q[e] <= 1'b1;
      end
      if (reserve_valid_i) begin
        used_q[reserve_i.rel] <= 1'b1;
        done_q[reserve_i.rel] <= 1'b0;
        fired_q[reserve_i.rel] <= 1'b0;
        due_q[reserve_i.rel] <= reserve_i.release_cycle;
        epoch_q[reserve_i.rel] <= reserve_i;
        beats_q[reserve_i.rel] <= record_beats(
            reserve_i.d, reserve_i.sections, reserve_i.final_epoch
        );
        flip_q[reserve_i.rel] <= 2'b00;
      end
      if (done_valid_i) begin
        done_q[done_rel_i] <= 1'b1;
        flip_q[done_rel_i] <= done_flip_i;
      end
    end
  end

  // lowest free entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_o    <= 1'b0;
      free_id_o <= '0;
    end else begin
      free_o    <= 1'b0;
      free_id_o <= '0;
      for (int e = Entries - 1; e >= 0; e--) begin
        if (!used_q[e] && !(reserve_valid_i && reserve_i.rel == RelW'(e))) begin
          free_o    <= 1'b1;
          free_id_o <= RelW'(e);
        end
      end
    end
  end

  // entry in use given back, a credit for ingest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) freed_o <= 1'b0;
    else freed_o <= |(retire & used_q);
  end

  // ===========================================================================
  // Strobe
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_strobe_o <= 1'b0;
      flip_o        <= 2'b00;
    end else begin
      flip_strobe_o <= |hit;
      flip_o        <= 2'b00;
      for (int e = 0; e < Entries; e++) begin
        if (hit[e]) flip_o <= (done_valid_i && done_rel_i == RelW'(e)) ? done_flip_i : flip_q[e];
      end
    end
  end

  // ===========================================================================
  // Weight bank release
  // ===========================================================================

  assign bank_release_o = fire_any_q && epoch_q[fire_rel].final_epoch &&
      (epoch_q[fire_rel].graph == sbq_pkg::GraphCircuit);
  assign bank_release_bank_o = epoch_q[fire_rel].weight_bank;

  // ===========================================================================
  // Spacing query
  // ===========================================================================

  // The query time is registered on entry and compared with the table of the
  // next cycle, which already holds a reservation made in the query cycle. A
  // reservation in the compare cycle itself is checked on the side.
  logic [SpacingW-1:0] query_time_q;
  logic                query_valid_q;
  logic [SpacingW-1:0] late_diff;
  logic                late_clash;
  logic                table_clash;

  function automatic logic clash(logic [SpacingW-1:0] diff);
    return (diff < ReleaseGap) || (diff > (~ReleaseGap + SpacingW'(1)));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_time_q  <= '0;
      query_valid_q <= 1'b0;
    end else begin
      query_time_q  <= query_time_i[SpacingW-1:0];
      query_valid_q <= query_valid_i;
    end
  end

  assign late_diff  = query_time_q - reserve_i.release_cycle[SpacingW-1:0];
  assign late_clash = reserve_valid_i && clash(late_diff);

  always_comb begin
    table_clash = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (used_q[e] && clash(query_time_q - due_q[e][SpacingW-1:0])) begin
        table_clash = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) query_ok_o <= 1'b0;
    else query_ok_o <= query_valid_q && !table_clash && !late_clash;
  end

  // ===========================================================================
  // Record body memory
  // ===========================================================================

  logic                 body_re;
  logic [BodyAddrW-1:0] body_raddr;
  logic [    DataW-1:0] body_rdata;

  sbq_ram_1r1w #(
      .Depth(BodyDepth),
      .Width(DataW)
  ) u_body (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (body_re),
      .raddr_i(body_raddr),
      .rdata_o(body_rdata),
      .we_i   (body_valid_i),
      .waddr_i({body_rel_i, body_beat_i}),
      .wdata_i(body_data_i)
  );

  // ===========================================================================
  // Header and stamp beats
  // ===========================================================================

  // The formatting functions read only the fields they place.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic [DataW-1:0] header_beat(epoch_t epoch);
    logic [DataW-1:0] beat;
    beat        = '0;
    beat[14:0]  = epoch.round;
    beat[15]    = epoch.final_epoch;
    beat[19:16] = {1'b0, epoch.sections};
    beat[24:20] = epoch.d;
    beat[25]    = epoch.aborted;
    beat[47:32] = epoch.epoch;
    return beat;
  endfunction

  function automatic logic [DataW-1:0] stamp_beat(epoch_t epoch, logic [1:0] flip);
    logic [DataW-1:0] beat;
    beat        = '0;
    beat[47:0]  = epoch.stamp;
    beat[49:48] = flip;
    return beat;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Output buffer
  // ===========================================================================

  localparam int unsigned ObufDepth = 4;
  localparam int unsigned ObufW = $clog2(ObufDepth + 1);

  typedef struct packed {
    logic             user;
    logic             last;
    logic [RelW-1:0]  rel;
    logic [DataW-1:0] data;
  } obeat_t;

  obeat_t [ObufDepth-1:0] obuf_q;
  logic   [    ObufW-1:0] ocount_q;
  logic                   opush;
  obeat_t                 opush_beat;
  logic                   opop;

  assign opop = (ocount_q != '0) && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obuf_q   <= '0;
      ocount_q <= '0;
    end else begin
      if (opop) begin
        for (int k = 0; k < ObufDepth - 1; k++) obuf_q[k] <= obuf_q[k+1];
      end
      if (opush) obuf_q[ocount_q-ObufW'(opop)] <= opush_beat;
      ocount_q <= ocount_q + ObufW'(opush) - ObufW'(opop);
    end
  end

  assign m_axis_tvalid_o = ocount_q != '0;
  assign m_axis_tdata_o  = obuf_q[0].data;
  assign m_axis_tlast_o  = obuf_q[0].last;
  assign m_axis_tuser_o  = obuf_q[0].user;

  always_comb begin
    retire = '0;
    if (opop && obuf_q[0].last) retire[obuf_q[0].rel] = 1'b1;
  end

  // ===========================================================================
  // Output order queue
  // ===========================================================================

  logic [Entries-1:0][RelW-1:0] order_q;
  logic [ QueueW-1:0]           order_count_q;
  logic                         order_push;
  logic                         order_pop;

  // ===========================================================================
  // Beat generator
  // ===========================================================================

  // Header and stamp come from the table, body beats from memory one cycle
  // after their read. The first body read is issued together with the stamp,
  // so the stream runs at one beat per cycle from the header on.
  logic                         gen_busy_q;
  logic [   RelW-1:0]           gen_rel_q;
  logic [  BeatW-1:0]           gen_beat_q;
  logic                         read_q;
  logic [   RelW-1:0]           read_rel_q;
  logic                         read_last_q;
  logic                         gen_room;
  logic                         gen_stamp;
  logic                         stamp_issue;
  logic                         stamp_last;
  logic                         body_issue;
  logic [  BeatW-1:0]           body_beat;
  logic                         body_last;
  logic                         stream_idle;
  logic                         late_fire;
  logic                         start_due;
  logic                         start_late;
  logic [   RelW-1:0]           late_rel;
  logic [   RelW-1:0]           hit_rel;
  logic                         on_time_q;

  always_comb begin
    hit_rel = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (hit[e]) hit_rel = RelW'(e);
    end
  end

  // issue slots
  assign gen_room = (ocount_q + ObufW'(read_q)) < ObufW'(ObufDepth - 1);
  assign gen_stamp = gen_busy_q && (gen_beat_q == BeatW'(1));
  assign stamp_issue = gen_stamp && gen_room && !read_q;
  assign stamp_last = beats_q[gen_rel_q] == BeatW'(2);
  assign body_beat = gen_stamp ? BeatW'(2) : gen_beat_q;
  assign body_last = (body_beat + BeatW'(1)) == beats_q[gen_rel_q];

  // The first body read goes with the stamp only while the buffer holds at
  // most the header, so the beat it returns still finds a free slot.
  assign body_issue = gen_stamp ? stamp_issue && !stamp_last && (ocount_q < ObufW'(2))
                                : gen_busy_q && gen_room;

  assign body_re = body_issue;
  assign body_raddr = {gen_rel_q, body_beat};

  // record starts
  // A due record starts in the cycle before its release when the stream is
  // free or its last beat leaves in that cycle, so its header is presented in
  // the release cycle itself. This start depends on the sink ready input.
  assign stream_idle = !gen_busy_q && !read_q;
  assign late_fire = fire_any_q && !on_time_q;
  assign start_due = (|hit) && stream_idle && (order_count_q == '0) && !late_fire &&
      ((ocount_q == '0) || ((ocount_q == ObufW'(1)) && m_axis_tready_i));
  assign start_late = stream_idle && ((order_count_q != '0) || late_fire);
  assign late_rel = (order_count_q != '0) ? order_q[0] : fire_rel;

  // a late record that cannot start in its release cycle waits in order
  assign order_push = late_fire && !(start_late && (order_count_q == '0));
  assign order_pop = start_late && (order_count_q != '0);

  always_comb begin
    opush      = 1'b0;
    opush_beat = '0;
    if (start_due || start_late) begin
      opush           = 1'b1;
      opush_beat.user = 1'b1;
      opush_beat.rel  = start_due ? hit_rel : late_rel;
      opush_beat.data = header_beat(epoch_q[opush_beat.rel]);
    end else if (read_q) begin
      opush           = 1'b1;
      opush_beat.last = read_last_q;
      opush_beat.rel  = read_rel_q;
      opush_beat.data = body_rdata;
    end else if (stamp_issue) begin
      opush           = 1'b1;
      opush_beat.last = stamp_last;
      opush_beat.rel  = gen_rel_q;
      opush_beat.data = stamp_beat(epoch_q[gen_rel_q], flip_q[gen_rel_q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_busy_q  <= 1'b0;
      gen_rel_q   <= '0;
      gen_beat_q  <= '0;
      read_q      <= 1'b0;
      read_rel_q  <= '0;
      read_last_q <= 1'b0;
      on_time_q   <= 1'b0;
    end else begin
      read_q    <= body_re;
      on_time_q <= start_due;
      if (body_re) begin
        read_rel_q  <= gen_rel_q;
        read_last_q <= body_last;
      end
      if (start_due || start_late) begin
        gen_busy_q <= 1'b1;
        gen_rel_q  <= start_due ? hit_rel : late_rel;
        gen_beat_q <= BeatW'(1);
      end else if (body_issue) begin
        gen_beat_q <= body_beat + BeatW'(1);
        if (body_last) gen_busy_q <= 1'b0;
      end else if (stamp_issue) begin
        gen_beat_q <= BeatW'(2);
        if (stamp_last) gen_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      if (order_pop) begin
        for (int e = 0; e < Entries - 1; e++) order_q[e] <= order_q[e+1];
      end
      if (order_push) begin
        order_q[order_count_q-QueueW'(order_pop)] <= fire_rel;
      end
      order_count_q <= order_count_q + QueueW'(order_push) - QueueW'(order_pop);
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  // late: the header is not taken in the release cycle itself
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_o       <= 1'b0;
      incomplete_o <= 1'b0;
      overlap_o    <= 1'b0;
    end else begin
      late_o       <= fire_any_q && !(on_time_q && m_axis_tready_i);
      incomplete_o <= |(hit & ~done_q & ~(done_valid_i ? (Entries'(1) << done_rel_i) : '0));
      overlap_o    <= $countones(hit) > 1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  a_one_due :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) $countones(hit) <= 1)
  else $error("two records due in one cycle");

  a_reserve_free :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   reserve_valid_i |-> !used_q[reserve_i.rel])
  else $error("reservation of a used entry");

  a_free_offer :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) free_o |-> !used_q[free_id_o])
  else $error("entry offered as free is in use");

  a_retire_used :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) (|retire) |-> |(retire & used_q))
  else $error("record end of an entry not in use");

  a_complete_at_release :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) !incomplete_o)
  else $error("record released before its body was complete");

  a_order_bound :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) order_count_q <= QueueW'(Entries))
  else $error("output order queue overflow");

  a_stream_stable :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      m_axis_tdata_o
  ))
  else $error("commit beat changed while stalled");

  // the beats of a record leave back to back, and a waiting record follows
  // the last beat of the one before it
  a_record_no_gap :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   m_axis_tvalid_o && m_axis_tready_i && !m_axis_tlast_o |=> m_axis_tvalid_o)
  else $error("commit record idles between its beats");

  a_waiting_follows :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o &&
                   (order_count_q != '0 || late_fire) |=> m_axis_tvalid_o && m_axis_tuser_o)
  else $error("waiting record not presented after the last beat before it");

  // a record due on a free stream is presented in its release cycle
  a_due_on_time :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   (|hit) && stream_idle && order_count_q == '0 && !late_fire &&
                   (ocount_q == '0 || (ocount_q == ObufW'(1) && m_axis_tready_i)) |=>
                   m_axis_tvalid_o && m_axis_tuser_o && fire_q[obuf_q[0].rel])
  else $error("due record not presented in its release cycle");

  a_body_target :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) body_valid_i |-> used_q[body_rel_i])
  else $error("record body written to a free entry");

  // a release lies at least two cycles and less than half the counter ahead
  logic [CycleW-1:0] reserve_lead;

  assign reserve_lead = reserve_i.release_cycle - cycle_q;

  a_reserve_ahead :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
                   reserve_valid_i |-> reserve_lead >= CycleW'(2) && !reserve_lead[CycleW-1])
  else $error("release cycle reserved too late");

  a_strobe_on_fire :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) flip_strobe_o == fire_any_q)
  else $error("strobe without a due record");

  // every entry fires once, exactly in its release cycle
  for (genvar e = 0; e < Entries; e++) begin : g_entry_assert
    a_fire_on_due :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
                     fire_q[e] |-> due_q[e] == cycle_q && used_q[e] && !fired_q[e])
    else $error("record released off its cycle or twice");

    a_due_not_missed :
    assert property (@(posedge clk_i) disable iff (!sbq_checking)
                     used_q[e] && !fired_q[e] && due_q[e] == cycle_q |-> fire_q[e])
    else $error("record missed its release cycle");
  end
`endif

endmodule
