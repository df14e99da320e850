// =============================================================================
// usk_ram_1r1w_check.sv : random access check of one usk_ram_1r1w size
// =============================================================================

module usk_ram_1r1w_check #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  logic [ WIDTH-1:0] model  [DEPTH];
  logic              written[DEPTH];

  usk_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    // Whole 32-bit draws, the top bits are dropped
    // verilator lint_off UNUSEDSIGNAL
    logic [(WIDTH+31)/32*32-1:0] word;
    // verilator lint_on UNUSEDSIGNAL
    for (int unsigned index = 0; index < WIDTH; index += 32) word[index+:32] = $urandom();
    return WIDTH'(word);
  endfunction

  initial begin
    logic             expect_valid;
    logic [WIDTH-1:0] expected;
    done         = 1'b0;
    errors       = 0;
    re           = 1'b0;
    we           = 1'b0;
    raddr        = '0;
    waddr        = '0;
    wdata        = '0;
    expect_valid = 1'b0;
    expected     = '0;
    foreach (written[index]) written[index] = 1'b0;
    @(negedge clk);

    // Fill every word once, then random traffic with some reads of the word
    // being written in the same cycle
    for (int unsigned cycle = 0; cycle < DEPTH + CYCLES; cycle++) begin
      if (cycle < DEPTH) begin
        we    = 1'b1;
        waddr = ADDR_W'(cycle);
        re    = cycle > 0;
        raddr = ADDR_W'(cycle - 1);
      end else begin
        we    = $urandom_range(0, 2) != 0;
        waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
        re    = $urandom_range(0, 3) != 0;
        raddr = $urandom_range(0, 3) == 0 ? waddr : ADDR_W'($urandom_range(0, DEPTH - 1));
      end
      wdata = random_word();
      @(negedge clk);

      if (re) begin
        expect_valid = written[raddr];
        expected     = model[raddr];
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
      if (expect_valid && rdata !== expected) begin
        if (errors < 5) begin
          $display("ERROR ram_1r1w %0dx%0d: cycle %0d read %h expected %h", DEPTH, WIDTH, cycle,
                   rdata, expected);
        end
        errors++;
      end
    end
    re   = 1'b0;
    we   = 1'b0;
    done = 1'b1;
  end

endmodule
