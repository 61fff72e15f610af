// =============================================================================
// sbq_grow_land.sv : landing registers behind a list read
// =============================================================================

`include "sbq_assert.svh"

module sbq_grow_land #(
    parameter type rec_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,

    // record read from the list, one cycle after its read data register
    input logic land_valid_i,
    input rec_t land_rec_i,

    // record in use: leaves whole, or narrows to its remaining part
    output logic rec_valid_o,
    output rec_t rec_o,
    input  logic rec_done_i,
    input  logic rec_step_i,
    input  rec_t rec_step_data_i,

    // records held here that a new read must leave room for
    output logic [1:0] held_o
);

  // ===========================================================================
  // Registers, in list order: in use, next, spare
  // ===========================================================================

  logic rec_valid_q;
  rec_t rec_q;
  logic next_valid_q;
  rec_t next_q;
  logic spare_valid_q;
  rec_t spare_q;
  logic rec_free;

  assign rec_free = !rec_valid_q || rec_done_i;
  assign held_o   = 2'(rec_valid_q && !rec_done_i) + 2'(next_valid_q) + 2'(spare_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q   <= 1'b0;
      rec_q         <= '0;
      next_valid_q  <= 1'b0;
      next_q        <= '0;
      spare_valid_q <= 1'b0;
      spare_q       <= '0;
    end else if (flush_i) begin
      rec_valid_q   <= 1'b0;
      next_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin

      // record in use
      if (rec_free) begin
        if (next_valid_q) begin
          rec_valid_q <= 1'b1;
          rec_q       <= next_q;
        end else if (land_valid_i) begin
          rec_valid_q <= 1'b1;
          rec_q       <= land_rec_i;
        end else begin
          rec_valid_q <= 1'b0;
        end
      end else if (rec_step_i) begin
        rec_q <= rec_step_data_i;
      end

      // waiting records
      if (rec_free && next_valid_q) begin
        if (spare_valid_q) begin
          next_q <= spare_q;
        end else if (land_valid_i) begin
          next_q <= land_rec_i;
        end else begin
          next_valid_q <= 1'b0;
        end
        if (spare_valid_q && land_valid_i) begin
          spare_q <= land_rec_i;
        end else begin
          spare_valid_q <= 1'b0;
        end
      end else if (!rec_free && land_valid_i) begin
        if (!next_valid_q) begin
          next_valid_q <= 1'b1;
          next_q       <= land_rec_i;
        end else begin
          spare_valid_q <= 1'b1;
          spare_q       <= land_rec_i;
        end
      end
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o       = rec_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SBQ_ASSERT_GUARD(clk_i, rst_ni)
  default disable iff (!sbq_checking);

  // a landing record always finds a free register
  record_lands_free :
  assert property (@(posedge clk_i) land_valid_i && !flush_i |-> !(spare_valid_q && !rec_free));

  waiting_in_order :
  assert property (@(posedge clk_i)
      (!spare_valid_q || next_valid_q) && (!next_valid_q || rec_valid_q));

  done_on_record :
  assert property (@(posedge clk_i) rec_done_i || rec_step_i |-> rec_valid_q);
`endif

endmodule
