// =============================================================================
// usk_secded_check.sv : SECDED error sweep at one data width
// =============================================================================

module usk_secded_check #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned PAIRS  = 2000,
    parameter int unsigned SEED   = 32'h1234_5678
) (
    output logic done,
    output int   errors
);

  localparam int unsigned CODE_W = usk_pkg::secded_code_w(DATA_W);
  localparam int unsigned ALL_PAIRS = CODE_W * (CODE_W - 1) / 2;

  logic        [DATA_W-1:0] data;
  logic        [CODE_W-1:0] code;
  logic        [CODE_W-1:0] inject_mask;
  logic        [DATA_W-1:0] decoded;
  logic                     single;
  logic                     double;
  int unsigned              state;
  int unsigned              checked;

  usk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  usk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code       (code),
      .inject_mask(inject_mask),
      .data       (decoded),
      .single     (single),
      .double     (double)
  );

  // Own generator, so the sample does not depend on the simulator seed
  function automatic int unsigned next_random();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  task automatic new_data();
    // Whole 32-bit draws, the top bits are dropped
    // verilator lint_off UNUSEDSIGNAL
    logic [(DATA_W+31)/32*32-1:0] word;
    // verilator lint_on UNUSEDSIGNAL
    for (int unsigned index = 0; index < DATA_W; index += 32) word[index+:32] = next_random();
    data = DATA_W'(word);
  endtask

  task automatic check(input bit want_single, input bit want_double, input string what);
    #1;
    if (single !== want_single || double !== want_double
        || (!want_double && decoded !== data)) begin
      if (errors < 10) begin
        $display("ERROR secded %0d: %s mask %h data %h got %h single %b double %b", DATA_W, what,
                 inject_mask, data, decoded, single, double);
      end
      errors++;
    end
    checked++;
  endtask

  initial begin
    int unsigned first;
    int unsigned second;
    done        = 1'b0;
    errors      = 0;
    checked     = 0;
    state       = SEED ^ DATA_W;
    data        = '0;
    inject_mask = '0;

    // No error
    for (int unsigned trial = 0; trial < 200; trial++) begin
      new_data();
      inject_mask = '0;
      check(1'b0, 1'b0, "clean");
    end

    // Every single-bit position
    for (int unsigned trial = 0; trial < 4; trial++) begin
      for (int unsigned position = 0; position < CODE_W; position++) begin
        new_data();
        inject_mask = CODE_W'(1) << position;
        check(1'b1, 1'b0, "single");
      end
    end

    // Double-bit pairs, every pair when there are fewer than the sample
    if (ALL_PAIRS <= PAIRS) begin
      while (checked < 200 + 4 * CODE_W + PAIRS) begin
        for (first = 0; first < CODE_W; first++) begin
          for (second = first + 1; second < CODE_W; second++) begin
            new_data();
            inject_mask = (CODE_W'(1) << first) | (CODE_W'(1) << second);
            check(1'b0, 1'b1, "double");
          end
        end
      end
    end else begin
      for (int unsigned trial = 0; trial < PAIRS; trial++) begin
        first  = next_random() % CODE_W;
        second = (first + 1 + next_random() % (CODE_W - 1)) % CODE_W;
        new_data();
        inject_mask = (CODE_W'(1) << first) | (CODE_W'(1) << second);
        check(1'b0, 1'b1, "double");
      end
    end

    $display("secded %0d: code %0d bits, %0d cases, %0d errors", DATA_W, CODE_W, checked, errors);
    done = 1'b1;
  end

endmodule
