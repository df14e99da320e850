// =============================================================================
// usk_secded_enc.sv : extended Hamming encoder
// =============================================================================

module usk_secded_enc #(
    parameter int unsigned DATA_W = 64
) (
    input  logic [                        DATA_W-1:0] data,
    output logic [usk_pkg::secded_code_w(DATA_W)-1:0] code
);

  localparam int unsigned CHECK_W = usk_pkg::secded_check_w(DATA_W);
  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  // ===========================================================================
  // Code layout
  // ===========================================================================
  // The code is {overall parity, Hamming checks, data}. Data bit i sits at the
  // i-th Hamming position that is not a power of two, starting at 3.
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

  logic [HAMMING_W-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      for (int unsigned bit_index = 0; bit_index < HAMMING_W; bit_index++) begin
        if (data_position(index) [bit_index]) check[bit_index] ^= data[index];
      end
    end
  end

  assign code[DATA_W-1:0]        = data;
  assign code[DATA_W+:HAMMING_W] = check;
  assign code[CODE_W-1]          = ^{check, data};

endmodule
