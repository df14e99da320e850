// =============================================================================
// usk_label_core_syn.sv : labeler and equivalence table as one block
// =============================================================================

// The lookups of the labeler pass through the table and back within one
// clock, unregistered at the boundary, so the two are laid out together.
module usk_label_core_syn
  import usk_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           usk_run_if.dst                     runs,
           usk_featop_if.src                  featop,
           usk_err_if.src                     err,
           usk_slot_if.user                   slots,
           usk_free_if.dst                    free,
    input  usk_inject_t                       inject,
    output logic                              ecc_corr,
    output logic                              ecc_uncorr,
    // Errors that the labeler's error queue had no room for
    output logic             [ECC_LOST_W-1:0] err_lost
);

  usk_eqt_if eqt (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_labeler u_labeler (
      .clk     (clk),
      .rst_n   (rst_n),
      .runs    (runs),
      .featop  (featop),
      .eqt     (eqt),
      .err     (err),
      .slots   (slots),
      .err_lost(err_lost)
  );

  usk_equiv_table u_equiv_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .eqt       (eqt),
      .free      (free),
      .inject    (inject),
      .ecc_corr  (ecc_corr),
      .ecc_uncorr(ecc_uncorr)
  );

endmodule
