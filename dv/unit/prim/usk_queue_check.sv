// =============================================================================
// usk_queue_check.sv : random traffic check of one FIFO or skid buffer
// =============================================================================

module usk_queue_check #(
    parameter bit          SKID   = 1'b0,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned CYCLES = 6000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned STREAM = 400;

  logic                      rst_n;
  logic                      in_valid;
  logic                      in_ready;
  logic        [  WIDTH-1:0] in_data;
  logic                      out_valid;
  logic                      out_ready;
  logic        [  WIDTH-1:0] out_data;
  logic        [COUNT_W-1:0] count;

  logic        [  WIDTH-1:0] model            [$];
  int unsigned               in_percent;
  int unsigned               out_percent;
  int unsigned               pops;
  int unsigned               full_both;
  int                        checker_failures;

  if (SKID) begin : g_skid
    usk_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign count            = COUNT_W'(model.size());
    assign checker_failures = u_dut.u_skid_chk.failures;
  end else begin : g_fifo
    usk_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
    assign checker_failures = u_dut.u_fifo_chk.failures;
  end

  function automatic logic [WIDTH-1:0] random_word();
    // Whole 32-bit draws, the top bits are dropped
    // verilator lint_off UNUSEDSIGNAL
    logic [(WIDTH+31)/32*32-1:0] word;
    // verilator lint_on UNUSEDSIGNAL
    for (int unsigned index = 0; index < WIDTH; index += 32) word[index+:32] = $urandom();
    return WIDTH'(word);
  endfunction

  task automatic fail(input string what);
    if (errors < 5) $display("ERROR %s %0dx%0d: %s", SKID ? "skid" : "fifo", DEPTH, WIDTH, what);
    errors++;
  endtask

  // ===========================================================================
  // Model, checked on every clock edge
  // ===========================================================================
  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        model.delete();
      end else begin
        if (out_valid && out_ready) begin
          pops++;
          if (model.size() == 0) fail("pop from an empty model");
          else if (out_data !== model.pop_front()) fail("data out of order");
        end
        if (in_valid && in_ready) model.push_back(in_data);
      end
    end

  initial
    forever begin
      @(negedge clk);
      if (rst_n) begin
        if (!SKID && count !== COUNT_W'(model.size())) fail("count differs from the model");
        if (model.size() > (SKID ? 2 : DEPTH)) fail("more entries than the depth");
        if (!SKID && count == COUNT_W'(DEPTH) && in_valid && in_ready && out_valid && out_ready) begin
          full_both++;
        end
      end
    end

  // ===========================================================================
  // Source and sink
  // ===========================================================================
  // The source holds valid and data until they are taken, and draws a new
  // word only after a transfer.
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      if (!in_valid || in_ready) begin
        in_valid <= $urandom_range(0, 99) < in_percent;
        in_data  <= random_word();
      end
      out_ready <= $urandom_range(0, 99) < out_percent;
    end
  end

  task automatic run(input int unsigned cycles, input int unsigned in_rate,
                     input int unsigned out_rate);
    in_percent  = in_rate;
    out_percent = out_rate;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int unsigned start_pops;
    done        = 1'b0;
    errors      = 0;
    pops        = 0;
    full_both   = 0;
    rst_n       = 1'b0;
    in_valid    = 1'b0;
    in_data     = '0;
    out_ready   = 1'b0;
    in_percent  = 0;
    out_percent = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Random phases: balanced, filling, draining
    run(CYCLES / 3, 50, 50);
    run(CYCLES / 6, 90, 20);
    run(CYCLES / 6, 20, 90);

    // Full: every cycle pushes and pops
    run(4 * DEPTH + 20, 100, 0);
    start_pops = pops;
    run(STREAM, 100, 100);
    if (pops - start_pops < STREAM - 2)
      fail($sformatf("%0d pops in %0d full cycles", pops - start_pops, STREAM));
    if (!SKID && full_both < STREAM - 4)
      fail($sformatf("%0d push-pop cycles while full", full_both));

    // Empty: a steady stream through an empty queue
    run(4 * DEPTH + 20, 0, 100);
    start_pops = pops;
    run(STREAM, 100, 100);
    if (pops - start_pops < STREAM - 6)
      fail($sformatf("%0d pops in %0d streaming cycles", pops - start_pops, STREAM));

    // Reset in mid-traffic, then traffic from the first cycle after it
    run(CYCLES / 6, 70, 40);
    #0.5 rst_n = 1'b0;
    in_percent = 100;
    repeat (2) @(posedge clk);
    #0.25;
    if (in_ready) fail("ready during reset");
    #0.25 rst_n = 1'b1;
    run(CYCLES / 6, 60, 60);

    // Drain
    run(4 * DEPTH + 20, 0, 100);
    if (model.size() != 0) fail("entries left after draining");
    errors += checker_failures;
    done = 1'b1;
  end

endmodule
