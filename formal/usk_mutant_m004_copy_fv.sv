// =============================================================================
// usk_mutant_m004_copy_fv.sv : run encoder against its mutant copy
// =============================================================================

module usk_mutant_m004_copy_fv
  import usk_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      in_valid,
    input usk_beat_t in_data,
    input logic      out_ready
);

  // ===========================================================================
  // Original and mutant on the same inputs
  // ===========================================================================
  usk_beat_if original_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_run_if original_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_beat_if mutant_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_run_if mutant_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign original_in.valid  = in_valid;
  assign original_in.data   = in_data;
  assign original_out.ready = out_ready;
  assign mutant_in.valid    = in_valid;
  assign mutant_in.data     = in_data;
  assign mutant_out.ready   = out_ready;

  usk_run_encoder u_original (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (original_in),
      .out  (original_out)
  );

  usk_run_encoder_mutant u_mutant (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (mutant_in),
      .out  (mutant_out)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  // Both copies start from one common state, so any difference comes from the
  // mutated line, and it would show first in the window code.
  always_comb begin
    assert (u_mutant.win_code == u_original.win_code);
    assert (mutant_in.ready == original_in.ready);
    assert (mutant_out.valid == original_out.valid);
    if (original_out.valid) assert (mutant_out.data == original_out.data);
  end

endmodule
