// =============================================================================
// sbq_slab_feed.sv : slab weight stream of one basis
// =============================================================================

`include "sbq_assert.svh"

module sbq_slab_feed
  import sbq_pkg::*;
#(
    parameter  sbq_cfg_t    Cfg        = SbqCfgDefault,
    parameter  type         slab_t     = logic,
    parameter  type         wt_disp_t  = logic,
    localparam int unsigned NumEngines = Cfg.NUM_ENGINES
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // read request taken on the round-buffer port of this basis
    input  logic                      take_i,
    input  graph_e                    graph_i,
    input  logic                      bank_i,
    input  logic     [     DistW-1:0] d_i,
    input  logic     [NumEngines-1:0] owners_i,
    output logic                      ready_o,
    output logic     [NumEngines-1:0] owners_o,
    // weight table dispatch port, data in the next cycle
    output logic                      re_o,
    output wt_disp_t                  addr_o,
    input  logic     [   WtWordW-1:0] rdata_i,
    // slab beats
    output logic     [NumEngines-1:0] valid_o,
    output slab_t                     slab_o
);

  localparam int unsigned RowW = Cfg.ROW_W;
  localparam int unsigned ColW = Cfg.COL_W;
  localparam int unsigned PlaqW = Cfg.PLAQ_W;
  localparam int unsigned Half = Cfg.HALF;

  localparam logic [ColW-1:0] ColLast = ColW'(Half - 1);

  // ===========================================================================
  // Stream state
  // ===========================================================================

  logic                  start;
  logic                  busy_q;
  logic                  bank_q;
  logic [NumEngines-1:0] owners_q;
  logic [      RowW-1:0] row_last_q;
  logic                  out_valid_q;
  logic                  out_last_q;

  assign start    = take_i && graph_i == GraphCircuit;
  assign ready_o  = !busy_q;
  assign owners_o = busy_q ? owners_q : '0;

  // ===========================================================================
  // Table reads
  // ===========================================================================

  // Row and column are counted beside the slot, so p = i * HALF + jh needs
  // neither a multiply nor a divide.
  logic             read_q;
  logic [ RowW-1:0] row_q;
  logic [ ColW-1:0] col_q;
  logic [PlaqW-1:0] slot_q;
  logic             read_last;

  assign read_last = row_q == row_last_q && col_q == ColLast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      bank_q     <= 1'b0;
      owners_q   <= '0;
      row_last_q <= '0;
      read_q     <= 1'b0;
      row_q      <= '0;
      col_q      <= '0;
      slot_q     <= '0;
    end else begin
      if (start) begin
        busy_q     <= 1'b1;
        bank_q     <= bank_i;
        owners_q   <= owners_i;
        row_last_q <= RowW'(d_i);
        read_q     <= 1'b1;
        row_q      <= '0;
        col_q      <= '0;
        slot_q     <= '0;
      end else begin
        if (out_valid_q && out_last_q) busy_q <= 1'b0;

        if (read_q) begin
          slot_q <= slot_q + 1'b1;
          if (col_q == ColLast) begin
            col_q <= '0;
            row_q <= row_q + 1'b1;
          end else begin
            col_q <= col_q + 1'b1;
          end
          if (read_last) read_q <= 1'b0;
        end
      end
    end
  end

  assign re_o = read_q;

  always_comb begin
    addr_o      = '0;
    addr_o.bank = bank_q;
    addr_o.slot = slot_q;
  end

  // ===========================================================================
  // Read data and beats
  // ===========================================================================

  // The table word is registered before it fans out to the engines.
  logic             data_valid_q;
  logic             data_last_q;
  logic  [RowW-1:0] data_row_q;
  logic  [ColW-1:0] data_col_q;
  slab_t            out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_last_q  <= 1'b0;
      data_row_q   <= '0;
      data_col_q   <= '0;
      out_valid_q  <= 1'b0;
      out_last_q   <= 1'b0;
    end else begin
      data_valid_q <= read_q;
      data_last_q  <= read_q && read_last;
      data_row_q   <= row_q;
      data_col_q   <= col_q;
      out_valid_q  <= data_valid_q;
      out_last_q   <= data_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      out_q.plaq <= {data_row_q, data_col_q};
      out_q.word <= rdata_i;
    end
  end

  assign valid_o = out_valid_q ? owners_q : '0;
  assign slab_o  = out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)

  // beats of the stream, counted
  logic [PlaqW:0] beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
    end else if (start) begin
      beats_q <= '0;
    end else if (out_valid_q) begin
      beats_q <= beats_q + 1'b1;
    end
  end

  // consecutive dispatch reads of the table
  logic [PlaqW:0] burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= '0;
    end else begin
      burst_q <= read_q ? burst_q + 1'b1 : '0;
    end
  end

  a_take_free :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) start |-> !busy_q)
  else $error("slab stream started while the last one runs");

  a_take_window :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    start |-> owners_i != '0 && d_i != '0 && 32'(d_i) <= Cfg.D_MAX)
  else $error("slab stream without owners or with a distance out of range");

  a_no_gap :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    out_valid_q && !out_last_q |=> out_valid_q)
  else $error("gap in a slab stream");

  a_beat_in_stream :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) out_valid_q |-> busy_q)
  else $error("slab beat outside a stream");

  a_beat_count :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    out_valid_q && out_last_q |-> 32'(beats_q) + 1 == (32'(row_last_q) + 1) * Half)
  else $error("slab stream of the wrong length");

  a_read_burst :
  assert property (@(posedge clk_i) disable iff (!sbq_checking) read_q |-> 32'(burst_q) < Cfg.VPL)
  else $error("more than VPL consecutive slab reads");

  a_read_slot :
  assert property (@(posedge clk_i) disable iff (!sbq_checking)
    read_q |-> 32'(slot_q) == 32'(row_q) * Half + 32'(col_q))
  else $error("slab slot apart from its row and column");
`endif

endmodule
