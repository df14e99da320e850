// =============================================================================
// usk_secded_enc.sv : transparent SECDED encoder for the labeling proofs
// =============================================================================

// Check bits are left zero. The decoder stand-in never reads them, and the
// real code is verified in its own test.
module usk_secded_enc #(
    parameter int unsigned DATA_W = 64
) (
    input  logic [                        DATA_W-1:0] data,
    output logic [usk_pkg::secded_code_w(DATA_W)-1:0] code
);

  assign code = {{usk_pkg::secded_check_w(DATA_W) {1'b0}}, data};

endmodule
