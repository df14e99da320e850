// =============================================================================
// usk_secded_dec.sv : extended Hamming decoder with error injection
// =============================================================================

module usk_secded_dec #(
    parameter int unsigned DATA_W = 64
) (
    input  logic [usk_pkg::secded_code_w(DATA_W)-1:0] code,
    input  logic [usk_pkg::secded_code_w(DATA_W)-1:0] inject_mask,
    output logic [                        DATA_W-1:0] data,
    output logic                                      single,
    output logic                                      double
);

  localparam int unsigned CHECK_W = usk_pkg::secded_check_w(DATA_W);
  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  // Same layout as usk_secded_enc
  function automatic logic [HAMMING_W-1:0] data_position(input int unsigned index);
    int unsigned position;
    int unsigned seen;
    position = 2;
    seen     = 0;
    while (seen <= index) begin
      position++;
      if ((position & (position - 1)) != 0) seen++;
    end
    return HAMMING_W'(position);
  endfunction

  localparam int unsigned LAST_POSITION = DATA_W + HAMMING_W;

  logic [   CODE_W-1:0] received;
  logic [HAMMING_W-1:0] syndrome;
  logic                 parity;
  logic                 known_position;

  assign received = code ^ inject_mask;

  // ===========================================================================
  // Syndrome
  // ===========================================================================
  always_comb begin
    syndrome = received[DATA_W+:HAMMING_W];
    for (int unsigned index = 0; index < DATA_W; index++) begin
      for (int unsigned bit_index = 0; bit_index < HAMMING_W; bit_index++) begin
        if (data_position(index) [bit_index]) syndrome[bit_index] ^= received[index];
      end
    end
  end

  assign parity         = ^received;

  // A syndrome past the last used position can only come from three or more
  // flipped bits, so it is reported as uncorrectable.
  assign known_position = 32'(syndrome) <= LAST_POSITION;

  // ===========================================================================
  // Correction
  // ===========================================================================
  always_comb begin
    for (int unsigned index = 0; index < DATA_W; index++) begin
      data[index] = received[index] ^ (parity && syndrome == data_position(index));
    end
  end

  assign single = parity && known_position;
  assign double = (syndrome != '0 && !parity) || (parity && !known_position);

endmodule
