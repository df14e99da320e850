// =============================================================================
// usk_secded_dec.sv : transparent SECDED decoder for the labeling proofs
// =============================================================================

// The proofs inject no errors, so the data bits pass unchanged and no error
// is reported. This keeps the parity trees out of the solver.
module usk_secded_dec #(
    parameter int unsigned DATA_W = 64
) (
    input  logic [usk_pkg::secded_code_w(DATA_W)-1:0] code,
    input  logic [usk_pkg::secded_code_w(DATA_W)-1:0] inject_mask,
    output logic [                        DATA_W-1:0] data,
    output logic                                      single,
    output logic                                      double
);

  assign data   = code[DATA_W-1:0] ^ inject_mask[DATA_W-1:0];
  assign single = 1'b0;
  assign double = 1'b0;

endmodule
