// =============================================================================
// usk_mutant_m004_fv.sv : mutant window register beside the run encoder
// =============================================================================

module usk_mutant_m004_fv
  import usk_pkg::*;
  import usk_run_enc_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      in_valid,
    input usk_beat_t in_data,
    input logic      out_ready
);

  // ===========================================================================
  // Run encoder with free ports
  // ===========================================================================
  usk_beat_if beat_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_run_if run_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign beat_in.valid = in_valid;
  assign beat_in.data  = in_data;
  assign run_out.ready = out_ready;

  usk_run_encoder u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (beat_in),
      .out  (run_out)
  );

  // ===========================================================================
  // Mutant register and its window
  // ===========================================================================
  // The mutant differs from the original only in win_upper_prev, whose one
  // reader is the window. This register takes the mutant's assignment under
  // the original's enable and starts equal to the original's, so every other
  // register of the mutant holds what the original holds as long as the two
  // windows agree. No reset is assumed, so the proof covers any start state.
  logic           initial_cycle = 1'b1;
  logic           mutant_upper_prev;
  usk_beat_code_t mutant_code;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (mutant_upper_prev == u_dut.win_upper_prev);
  end

  always_ff @(posedge clk) begin
    if (u_dut.release_hold) mutant_upper_prev <= '0;
  end

  usk_run_window u_mutant_window (
      .cur       (u_dut.win_cur),
      .cur_prev  (u_dut.win_cur_prev),
      .cur_next  (u_dut.win_cur_next),
      .upper     (u_dut.win_upper),
      .upper_prev(mutant_upper_prev),
      .upper_next(u_dut.win_upper_next),
      .row_start (u_dut.win_pos.first_beat),
      .bottom    (u_dut.win_pos.last_row),
      .code      (mutant_code)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  always_comb begin
    assert (mutant_code == u_dut.win_code);
  end

  // After a reset, a window where the two registers differ, and a row start
  // with a set upper pixel
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    if (reset_seen && rst_n) begin
      cover (u_dut.win_valid && u_dut.win_upper_prev && !mutant_upper_prev);
      cover (u_dut.win_valid && u_dut.win_pos.first_beat && u_dut.win_upper[0]);
    end
  end

endmodule
