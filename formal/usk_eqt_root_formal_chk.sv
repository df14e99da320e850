// =============================================================================
// usk_eqt_root_formal_chk.sv : root copies, twin of the table proof
// =============================================================================

module usk_eqt_root_formal_chk
  import usk_pkg::*;
#(
    parameter int unsigned WORD_W  = 2 * secded_code_w(LABEL_W + RANK_W),
    parameter int unsigned BANKS   = 4,
    parameter int unsigned QUEUE   = 16,
    parameter int unsigned HOLD_AT = 8,
    parameter int unsigned COUNT_W = $clog2(QUEUE + 1)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    // Flatten writes and the stages whose writes are still due
    input logic [      1:0]                           root_write,
    input logic [      1:0][LABEL_W-1:0]              root_waddr,
    input logic [      1:0][ WORD_W-1:0]              root_wword,
    input logic                                       stage2_valid,
    input logic                                       stage3_valid,
    input logic [      1:0]                           write_valid,
    // Root copies, port 0 for the flatten and port 1 for the lookups
    input logic [BANKS-1:0][COUNT_W-1:0]              queue_count0,
    input logic [BANKS-1:0][COUNT_W-1:0]              queue_count1,
    input logic                                       copy_hold0,
    input logic                                       copy_hold1,
    input logic [      1:0][        1:0]              copy_re,
    input logic [      1:0][        1:0]              copy_grant,
    input logic [      1:0][        1:0][LABEL_W-1:0] copy_raddr,
    input logic [      1:0][        1:0][ WORD_W-1:0] copy_rdata
);

  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Reference state
  // ===========================================================================
  logic [LABELS-1:0]             root_written;
  logic [LABELS-1:0][WORD_W-1:0] root_word;

  usk_eqt_copy_track #(
      .WIDTH(WORD_W),
      .DEPTH(LABELS)
  ) u_root_track (
      .clk    (clk),
      .rst_n  (rst_n),
      .we     (root_write),
      .waddr  (root_waddr),
      .wdata  (root_wword),
      .written(root_written),
      .word   (root_word)
  );

  logic [5:0] root_budget;

  assign root_budget = 6'd2 * (6'(stage2_valid) + 6'(stage3_valid) + 6'(write_valid != '0));

  // ===========================================================================
  // Checks
  // ===========================================================================
  // The proof states the word that each copy holds for the watched label.
  // Here every granted read of a written label is checked against it.
  logic [1:0][BANKS-1:0][COUNT_W-1:0] queue_count;
  logic [1:0]                         copy_hold;

  assign queue_count = {queue_count1, queue_count0};
  assign copy_hold   = {copy_hold1, copy_hold0};

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    logic [BANKS-1:0] over;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign over[bank] = queue_count[copy][bank] > COUNT_W'(HOLD_AT);

      h_copy_queue :
      assert property (6'(queue_count[copy][bank]) <= 6'(QUEUE) &&
                       (!over[bank] || 6'(queue_count[copy][bank]) + root_budget <= 6'(QUEUE)))
      else $error("usk_eqt_root: write queue without room for the flatten writes still due");
    end

    h_copy_hold :
    assert property (copy_hold[copy] == |over)
    else $error("usk_eqt_root: copy hold does not match its queues");

    for (genvar port = 0; port < 2; port++) begin : g_port
      logic              read_q;
      logic [WORD_W-1:0] expect_q;

      always_ff @(posedge clk) begin
        read_q <= rst_n && copy_re[copy][port] && copy_grant[copy][port] &&
            root_written[copy_raddr[copy][port]];
        expect_q <= root_word[copy_raddr[copy][port]];
      end

      p_copy_read :
      assert property (read_q |-> copy_rdata[copy][port] == expect_q)
      else $error("usk_eqt_root: root copy read does not return the last root written");
    end
  end

endmodule
