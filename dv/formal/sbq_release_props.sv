// =============================================================================
// sbq_release_props.sv : release timer invariants, bound into the unit
// =============================================================================

module sbq_release_props #(
    parameter  int unsigned Entries   = 8,
    parameter  int unsigned RelW      = 3,
    parameter  int unsigned ObufDepth = 4,
    parameter  int unsigned ObufW     = 3,
    parameter  int unsigned QueueW    = 4,
    parameter  int unsigned RecordMax = 14,
    localparam int unsigned CycleW    = sbq_pkg::CycleW,
    localparam int unsigned BeatW     = 2 + RelW + sbq_pkg::DataW
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [  Entries-1:0]             used_q,
    input logic [  Entries-1:0]             fired_q,
    input logic [  Entries-1:0]             hit,
    input logic [  Entries-1:0]             fire_q,
    input logic                             fire_any_q,
    input logic [  Entries-1:0][CycleW-1:0] due_q,
    input logic [   CycleW-1:0]             cycle_q,
    input logic                             reserve_valid_i,
    input logic [   CycleW-1:0]             reserve_due_i,
    input logic                             free_o,
    input logic [     RelW-1:0]             free_id_o,
    input logic                             flip_strobe_o,
    input logic [ObufDepth-1:0][ BeatW-1:0] obuf_q,
    input logic [    ObufW-1:0]             ocount_q,
    input logic                             gen_busy_q,
    input logic [     RelW-1:0]             gen_rel_q,
    input logic [          5:0]             gen_beat_q,
    input logic                             read_q,
    input logic [     RelW-1:0]             read_rel_q,
    input logic                             read_last_q,
    input logic [  Entries-1:0][  RelW-1:0] order_q,
    input logic [   QueueW-1:0]             order_count_q,
    input logic                             on_time_q
);

  localparam logic [CycleW-1:0] Half = CycleW'(1) << (CycleW - 1);

  // output beat fields: start flag, last flag, entry, data
  function automatic logic [RelW-1:0] beat_rel(logic [BeatW-1:0] beat);
    return beat[sbq_pkg::DataW+:RelW];
  endfunction

  // no beat of the record is in the buffer, the read stage or the generator
  function automatic logic fresh(logic [RelW-1:0] rel);
    logic result;
    result = !(gen_busy_q && gen_rel_q == rel) && !(read_q && read_rel_q == rel);
    for (int k = 0; k < ObufDepth; k++) begin
      if (ObufW'(k) < ocount_q && beat_rel(obuf_q[k]) == rel) result = 1'b0;
    end
    return result;
  endfunction

  function automatic logic released(logic [RelW-1:0] rel);
    return used_q[rel] && (fired_q[rel] || fire_q[rel]);
  endfunction

  // two release intervals of R_MAX cycles are apart
  function automatic logic apart(logic [CycleW-1:0] first, logic [CycleW-1:0] second);
    return first - second >= CycleW'(RecordMax) && second - first >= CycleW'(RecordMax);
  endfunction

  function automatic logic pending(int unsigned e);
    return used_q[e] && !fired_q[e];
  endfunction

  logic               reserve_apart;
  logic [Entries-1:0] pending_apart;

  always_comb begin
    reserve_apart = 1'b1;
    for (int e = 0; e < Entries; e++) begin
      if (pending(e) && !apart(reserve_due_i, due_q[e])) reserve_apart = 1'b0;
      pending_apart[e] = 1'b1;
      for (int f = e + 1; f < Entries; f++) begin
        if (pending(e) && pending(f) && !apart(due_q[e], due_q[f])) pending_apart[e] = 1'b0;
      end
    end
  end

  // Ingest holds a closing beat whose release interval would meet a pending
  // one, so reservations keep that spacing.
  always @* begin
    if (rst_ni && reserve_valid_i) assume (reserve_apart);
  end

  logic [Entries-1:0] hit_alone;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      hit_alone[e] = 1'b1;
      for (int f = e + 1; f < Entries; f++) begin
        if (hit[e] && hit[f]) hit_alone[e] = 1'b0;
      end
    end
  end

  logic [ObufDepth-1:0] beat_ok;
  logic [  Entries-1:0] order_ok;
  logic [  Entries-1:0] fire_ok;
  logic [ObufDepth-1:0] last_ok;
  logic [  Entries-1:0] order_fresh;
  logic [  Entries-1:0] fire_fresh;
  logic [  Entries-1:0] ahead_ok;

  always_comb begin
    for (int k = 0; k < ObufDepth; k++) begin
      beat_ok[k] = ObufW'(k) >= ocount_q || released(beat_rel(obuf_q[k]));
    end
    for (int k = 0; k < Entries; k++) begin
      order_ok[k] = QueueW'(k) >= order_count_q || (used_q[order_q[k]] && fired_q[order_q[k]]);
    end
    // Beats after the last beat of a record belong to other records.
    for (int k = 0; k < ObufDepth; k++) begin
      last_ok[k] = 1'b1;
      if (ObufW'(k) < ocount_q && obuf_q[k][BeatW-2]) begin
        for (int j = k + 1; j < ObufDepth; j++) begin
          if (ObufW'(j) < ocount_q && beat_rel(obuf_q[j]) == beat_rel(obuf_q[k])) last_ok[k] = 1'b0;
        end
        if (read_q && read_rel_q == beat_rel(obuf_q[k])) last_ok[k] = 1'b0;
        if (gen_busy_q && gen_rel_q == beat_rel(obuf_q[k])) last_ok[k] = 1'b0;
      end
    end
    // A record waiting in the order queue, or firing now, has not started.
    for (int k = 0; k < Entries; k++) begin
      order_fresh[k] = 1'b1;
      if (QueueW'(k) < order_count_q) begin
        for (int j = k + 1; j < Entries; j++) begin
          if (QueueW'(j) < order_count_q && order_q[j] == order_q[k]) order_fresh[k] = 1'b0;
        end
        if (!fresh(order_q[k])) order_fresh[k] = 1'b0;
      end
    end
    for (int e = 0; e < Entries; e++) begin
      fire_fresh[e] = !fire_q[e] || fresh(RelW'(e)) || on_time_q;
    end
    for (int e = 0; e < Entries; e++) begin
      fire_ok[e] = !fire_q[e] || (used_q[e] && !fired_q[e] && due_q[e] == cycle_q);
      ahead_ok[e] = !(used_q[e] && !fired_q[e] && !fire_q[e]) ||
          (due_q[e] - cycle_q >= CycleW'(1) && due_q[e] - cycle_q < Half);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // the strobe is the fire of a due entry, and the offered entry is free
      strobe_is_fire : assert (flip_strobe_o == fire_any_q && fire_any_q == |fire_q);
      free_is_free : assert (!free_o || !used_q[free_id_o]);

      // every pending entry fires once, exactly in its release cycle
      fire_on_due : assert (&fire_ok);
      due_ahead : assert (&ahead_ok);

`ifdef SBQ_FORMAL_INDUCTION
      // Induction needs these as well: output beats and the beat generator
      // hold released records only, the order queue holds records that have
      // fired already, and pending releases keep their spacing.
      beats_bound : assert (32'(ocount_q) + 32'(read_q) <= ObufDepth);
      start_room : assert (gen_busy_q || read_q || 32'(ocount_q) <= ObufDepth - 1);
      beats_released : assert (&beat_ok);
      generator_released : assert (!gen_busy_q || released(gen_rel_q));
      read_released : assert (!read_q || released(read_rel_q));
      order_bound : assert (32'(order_count_q) <= Entries);
      order_released : assert (&order_ok);
      last_beat_last : assert (&last_ok);
      read_last_last : assert (!(read_q && read_last_q && gen_busy_q && gen_rel_q == read_rel_q));
      order_not_started : assert (&order_fresh);
      fire_not_started : assert (&fire_fresh);

      pending_spaced : assert (&pending_apart);
      read_room : assert (!read_q || 32'(ocount_q) <= ObufDepth - 2);
      read_last_idle : assert (!read_q || gen_busy_q || read_last_q);
      on_time_start :
      assert (!on_time_q || (gen_busy_q && gen_beat_q == 6'd1 && !read_q && ocount_q == ObufW'(1)));
`endif

      // a record due on a free stream is presented in its release cycle
      header_on_time :
      assert (!(fire_any_q && on_time_q) ||
                               (ocount_q != '0 && obuf_q[0][BeatW-1] && fire_q[beat_rel(
          obuf_q[0]
      )]));
    end
  end

  // The one_due task takes every assertion above as a fact and checks only
  // that one record at most falls due in a cycle, which follows from the
  // spacing of pending releases.
`ifdef SBQ_RELEASE_ONE_DUE
  always @(posedge clk_i) begin
    if (rst_ni) begin
      one_due : assert (&hit_alone);
    end
  end
`endif

endmodule
