// =============================================================================
// usk_eqt_pick.sv : decode a twice-kept entry and pick a good copy
// =============================================================================

module usk_eqt_pick #(
    parameter int unsigned DATA_W = 39
) (
    // Two codewords of one value, the first in the low half
    input  logic [2*usk_pkg::secded_code_w(DATA_W)-1:0] code,
    input  logic [  usk_pkg::secded_code_w(DATA_W)-1:0] inject_first,
    input  logic [  usk_pkg::secded_code_w(DATA_W)-1:0] inject_second,
    output logic [                          DATA_W-1:0] data,
    output logic [                                 1:0] single,
    output logic [                                 1:0] double,
    output logic                                        lost
);

  localparam int unsigned CODE_W = usk_pkg::secded_code_w(DATA_W);

  logic [1:0][DATA_W-1:0] copy;

  usk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_first (
      .code       (code[CODE_W-1:0]),
      .inject_mask(inject_first),
      .data       (copy[0]),
      .single     (single[0]),
      .double     (double[0])
  );

  usk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_second (
      .code       (code[2*CODE_W-1:CODE_W]),
      .inject_mask(inject_second),
      .data       (copy[1]),
      .single     (single[1]),
      .double     (double[1])
  );

  assign data = double[0] ? copy[1] : copy[0];
  assign lost = &double;

endmodule
