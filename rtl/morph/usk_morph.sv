// =============================================================================
// usk_morph.sv : two cascaded 3x3 binary morphology stages
// =============================================================================

module usk_morph
  import usk_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          usk_beat_if.dst  in,
          usk_beat_if.src  out,
          usk_slot_if.user slots
);

  localparam int unsigned STAGES = 2;

  usk_beat_if link[STAGES] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ===========================================================================
  // Stages
  // ===========================================================================
  usk_morph_stage #(
      .STAGE(0)
  ) u_stage0 (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (in),
      .out  (link[0]),
      .slots(slots)
  );

  usk_morph_stage #(
      .STAGE(1)
  ) u_stage1 (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (link[0]),
      .out  (link[1]),
      .slots(slots)
  );

  // ===========================================================================
  // Output buffer
  // ===========================================================================
  usk_skid #(
      .WIDTH($bits(usk_beat_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (link[1].valid),
      .in_ready (link[1].ready),
      .in_data  (link[1].data),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (out.data)
  );

endmodule
