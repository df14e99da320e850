// =============================================================================
// usk_ram_banked_check.sv : random check of one usk_ram_banked size
// =============================================================================

module usk_ram_banked_check #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned BANKS  = 4,
    parameter int unsigned READS  = 1,
    parameter int unsigned QUEUE  = 8,
    parameter int unsigned SLACK  = 4,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BANK_MASK = BANKS - 1;

  // The caller pipeline is as deep as SLACK allows for two writes a clock
  localparam int unsigned DELAY = SLACK / 2 - 1;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [WIDTH-1:0] word_t;

  logic              rst_n;
  logic  [      1:0] we;
  addr_t [      1:0] waddr;
  word_t [      1:0] wdata;
  logic              hold;
  logic  [READS-1:0] re;
  addr_t [READS-1:0] raddr;
  logic  [READS-1:0] grant;
  word_t [READS-1:0] rdata;

  usk_ram_banked #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .BANKS(BANKS),
      .READS(READS),
      .QUEUE(QUEUE),
      .SLACK(SLACK)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .hold (hold),
      .re   (re),
      .raddr(raddr),
      .grant(grant),
      .rdata(rdata)
  );

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  typedef enum int {
    MODE_SPREAD,
    MODE_HOT_BANK,
    MODE_RECENT,
    MODE_IDLE_READS,
    MODE_ONE_WORD
  } mode_e;

  mode_e       mode;
  int unsigned hot_bank;
  int unsigned hot_word;
  addr_t       recent   [$];

  function automatic word_t random_word();
    // verilator lint_off UNUSEDSIGNAL
    logic [(WIDTH+31)/32*32-1:0] word;
    // verilator lint_on UNUSEDSIGNAL
    for (int unsigned index = 0; index < WIDTH; index += 32) word[index+:32] = $urandom();
    return WIDTH'(word);
  endfunction

  function automatic addr_t random_addr();
    addr_t addr;
    case (mode)
      MODE_HOT_BANK: begin
        addr = addr_t'($urandom_range(0, DEPTH - 1));
        addr = addr_t'((int'(addr) & ~BANK_MASK) | int'(hot_bank));
      end
      MODE_ONE_WORD: begin
        if ($urandom_range(0, 2) != 0) begin
          addr = addr_t'(hot_word);
        end else begin
          addr = addr_t'($urandom_range(0, DEPTH - 1));
          addr = addr_t'((int'(addr) & ~BANK_MASK) | int'(hot_bank));
        end
      end
      MODE_RECENT: begin
        if (recent.size() != 0 && $urandom_range(0, 3) != 0) begin
          addr = recent[$urandom_range(0, recent.size()-1)];
        end else begin
          addr = addr_t'($urandom_range(0, DEPTH - 1));
        end
      end
      default: addr = addr_t'($urandom_range(0, DEPTH - 1));
    endcase
    return addr;
  endfunction

  // ===========================================================================
  // Caller pipeline and model
  // ===========================================================================
  logic  [      1:0] pipe_we   [DELAY+1];
  addr_t [      1:0] pipe_waddr[DELAY+1];
  word_t [      1:0] pipe_wdata[DELAY+1];

  word_t             model     [  DEPTH];
  logic              written   [  DEPTH];

  logic  [READS-1:0] forwarded;

  for (genvar p = 0; p < READS; p++) begin : g_forwarded
    assign forwarded[p] = u_dut.g_port[p].forward_q;
  end

  int fold_count;
  int bank_folds [BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_folds
    assign bank_folds[b] = int'(u_dut.g_bank[b].fold[0]) + int'(u_dut.g_bank[b].fold[1]);
  end

  always_comb begin
    fold_count = 0;
    for (int b = 0; b < BANKS; b++) fold_count += bank_folds[b];
  end

  int reads_checked;
  int folds;
  int forwards;
  int hold_cycles;
  int conflicts;

  initial begin
    int unsigned             reset_at;
    int unsigned             read_rate;
    int unsigned             write_rate;
    logic        [READS-1:0] expected_grant;
    done          = 1'b0;
    errors        = 0;
    reads_checked = 0;
    folds         = 0;
    forwards      = 0;
    hold_cycles   = 0;
    conflicts     = 0;
    mode          = MODE_SPREAD;
    hot_bank      = 0;
    read_rate     = 6;
    write_rate    = 8;
    rst_n         = 1'b0;
    we            = '0;
    waddr         = '0;
    wdata         = '0;
    re            = '0;
    raddr         = '0;
    foreach (written[index]) written[index] = 1'b0;
    for (int stage = 0; stage <= DELAY; stage++) pipe_we[stage] = '0;
    reset_at = CYCLES / 2 + $urandom_range(0, 99);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Grants and read data of the inputs set one cycle ago
      for (int p = 0; p < READS; p++) begin
        expected_grant[p] = re[p];
        for (int q = 0; q < p; q++) begin
          if (re[q] && (int'(raddr[q]) & BANK_MASK) == (int'(raddr[p]) & BANK_MASK)) begin
            expected_grant[p] = 1'b0;
          end
        end
      end
      if (grant !== expected_grant) begin
        if (errors < 10) begin
          $display("ERROR ram_banked %0dx%0d: cycle %0d grant %b expected %b", DEPTH, WIDTH, cycle,
                   grant, expected_grant);
        end
        errors++;
      end
      if (READS > 1 && re[READS-1] && !grant[READS-1]) conflicts++;
      for (int p = 0; p < READS; p++) begin
        if (rst_n && grant[p] && written[raddr[p]]) begin
          reads_checked++;
          if (forwarded[p]) forwards++;
          if (rdata[p] !== model[raddr[p]]) begin
            if (errors < 10) begin
              $display("ERROR ram_banked %0dx%0d: cycle %0d port %0d addr %0d read %h expected %h",
                       DEPTH, WIDTH, cycle, p, raddr[p], rdata[p], model[raddr[p]]);
            end
            errors++;
          end
        end
      end

      // Writes land in the model after the reads of their own cycle
      if (rst_n) begin
        for (int l = 0; l < 2; l++) begin
          if (we[l]) begin
            model[waddr[l]]   = wdata[l];
            written[waddr[l]] = 1'b1;
            recent.push_back(waddr[l]);
            if (recent.size() > 2 * QUEUE) void'(recent.pop_front());
          end
        end
      end
      if (hold) hold_cycles++;
      folds += fold_count;

      // Mode changes and one reset in mid-traffic
      if (cycle % 500 == 0) begin
        mode       = mode_e'($urandom_range(0, 4));
        hot_bank   = $urandom_range(0, BANKS - 1);
        hot_word   = ($urandom_range(0, DEPTH - 1) & ~BANK_MASK) | hot_bank;
        read_rate  = $urandom_range(2, 10);
        write_rate = $urandom_range(4, 10);
      end
      if (cycle == reset_at) begin
        rst_n = 1'b0;
        foreach (written[index]) written[index] = 1'b0;
        for (int stage = 0; stage <= DELAY; stage++) pipe_we[stage] = '0;
      end else if (cycle == reset_at + 2) begin
        rst_n = 1'b1;
      end

      // Reads
      for (int p = 0; p < READS; p++) begin
        re[p]    = rst_n && $urandom_range(0, 9) < read_rate;
        raddr[p] = mode == MODE_IDLE_READS ? addr_t'(p) : random_addr();
      end
      if (mode == MODE_IDLE_READS) re = '0;

      // Writes enter the caller pipeline only while hold is low
      for (int stage = DELAY; stage > 0; stage--) begin
        pipe_we[stage]    = pipe_we[stage-1];
        pipe_waddr[stage] = pipe_waddr[stage-1];
        pipe_wdata[stage] = pipe_wdata[stage-1];
      end
      pipe_we[0] = '0;
      if (rst_n && !hold) begin
        for (int l = 0; l < 2; l++) begin
          pipe_we[0][l]    = $urandom_range(0, 9) < write_rate;
          pipe_waddr[0][l] = random_addr();
          pipe_wdata[0][l] = random_word();
        end
        if (pipe_waddr[0][0] == pipe_waddr[0][1]) pipe_waddr[0][1] = pipe_waddr[0][1] + 1'b1;
      end
      we    = rst_n ? pipe_we[DELAY] : '0;
      waddr = pipe_waddr[DELAY];
      wdata = pipe_wdata[DELAY];
    end

    @(negedge clk);
    re = '0;
    we = '0;
    $display(
        "ram_banked %0dx%0d banks %0d reads %0d: %0d reads checked, %0d forwarded, %0d folded, %0d hold cycles, %0d conflicts",
        DEPTH, WIDTH, BANKS, READS, reads_checked, forwards, folds, hold_cycles, conflicts);
    if (forwards == 0 || hold_cycles == 0 || folds == 0 || reads_checked < int'(CYCLES) / 10) begin
      $display("ERROR ram_banked %0dx%0d: stimulus missed forwarding or hold", DEPTH, WIDTH);
      errors++;
    end
    if (u_dut.u_ram_banked_chk.failures != 0) errors += u_dut.u_ram_banked_chk.failures;
    done = 1'b1;
  end

endmodule
