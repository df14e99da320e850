// =============================================================================
// usk_ram_sp_check.sv : random access check of one usk_ram_sp size
// =============================================================================

module usk_ram_sp_check #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model  [DEPTH];
  logic              written[DEPTH];

  usk_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    // Whole 32-bit draws, the top bits are dropped
    // verilator lint_off UNUSEDSIGNAL
    logic [(WIDTH+31)/32*32-1:0] word;
    // verilator lint_on UNUSEDSIGNAL
    for (int unsigned index = 0; index < WIDTH; index += 32) word[index+:32] = $urandom();
    return WIDTH'(word);
  endfunction

  // Addresses near both ends and the macro boundaries come up often
  function automatic logic [ADDR_W-1:0] random_addr();
    int unsigned pick;
    pick = $urandom_range(0, 3);
    case (pick)
      0:       return ADDR_W'($urandom_range(0, 3));
      1:       return ADDR_W'(DEPTH - 1 - $urandom_range(0, 3));
      default: return ADDR_W'($urandom_range(0, DEPTH - 1));
    endcase
  endfunction

  initial begin
    logic                    expect_valid;
    logic        [WIDTH-1:0] expected;
    int unsigned             pick;
    done         = 1'b0;
    errors       = 0;
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    expect_valid = 1'b0;
    expected     = '0;
    foreach (written[index]) written[index] = 1'b0;
    @(negedge clk);

    // Fill every word once, then mix reads, writes and idle cycles
    for (int unsigned cycle = 0; cycle < DEPTH + CYCLES; cycle++) begin
      pick = $urandom_range(0, 9);
      if (cycle < DEPTH) begin
        en    = 1'b1;
        we    = 1'b1;
        addr  = ADDR_W'(cycle);
        wdata = random_word();
      end else begin
        en    = pick < 8;
        we    = pick < 4;
        addr  = random_addr();
        wdata = random_word();
      end
      @(negedge clk);

      // Read data shows one cycle after the read and holds until the next access
      if (en && !we) begin
        expect_valid = written[addr];
        expected     = model[addr];
      end else if (en && we) begin
        expect_valid  = 1'b0;
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
      if (expect_valid && rdata !== expected) begin
        if (errors < 5) begin
          $display("ERROR ram_sp %0dx%0d: cycle %0d read %h expected %h", DEPTH, WIDTH, cycle,
                   rdata, expected);
        end
        errors++;
      end
    end
    en   = 1'b0;
    done = 1'b1;
  end

endmodule
