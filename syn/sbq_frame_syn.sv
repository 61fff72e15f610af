// =============================================================================
// sbq_frame_syn.sv : Pauli frame as a synthesis top
// =============================================================================

`include "sbq_typedef.svh"

// Ports are declared after the typedef expansion, so their widths follow the
// structs of the build.
module sbq_frame_syn (
    clk_i,
    rst_ni,
    reserve_valid_i,
    reserve_i,
    final_valid_i,
    final_i,
    body_valid_o,
    body_rel_o,
    body_beat_o,
    body_data_o,
    done_valid_o,
    done_rel_o,
    done_flip_o,
    frame_parity_o
);

  parameter int unsigned DMax = 11;
  parameter int unsigned NumEngines = 4;

  localparam sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::sbq_cfg(DMax, NumEngines);
  localparam int unsigned BeatW = Cfg.BEAT_W;

  `SBQ_TYPEDEF_ALL(Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic reserve_valid_i;
  input epoch_t reserve_i;
  input logic final_valid_i;
  input final_t final_i;
  output logic body_valid_o;
  output logic [Cfg.REL_W-1:0] body_rel_o;
  output logic [BeatW-1:0] body_beat_o;
  output logic [sbq_pkg::DataW-1:0] body_data_o;
  output logic done_valid_o;
  output logic [Cfg.REL_W-1:0] done_rel_o;
  output logic [1:0] done_flip_o;
  output logic [1:0] frame_parity_o;

  sbq_frame #(
      .Cfg    (Cfg),
      .final_t(final_t),
      .epoch_t(epoch_t),
      .BeatW  (BeatW)
  ) u_frame (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_valid_i(reserve_valid_i),
      .reserve_i      (reserve_i),
      .final_valid_i  (final_valid_i),
      .final_i        (final_i),
      .body_valid_o   (body_valid_o),
      .body_rel_o     (body_rel_o),
      .body_beat_o    (body_beat_o),
      .body_data_o    (body_data_o),
      .done_valid_o   (done_valid_o),
      .done_rel_o     (done_rel_o),
      .done_flip_o    (done_flip_o),
      .frame_parity_o (frame_parity_o)
  );

endmodule
