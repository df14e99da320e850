// =============================================================================
// usk_eqt_log_formal_chk.sv : merge log roles, twin of the table proof
// =============================================================================

module usk_eqt_log_formal_chk
  import usk_pkg::*;
#(
    parameter int unsigned LOG_CNT_W  = $clog2(MAX_WIDTH) + 1,
    parameter int unsigned WORD_CNT_W = LOG_CNT_W - 1
) (
    input logic                  clk,
    input logic                  rst_n,
    // Appends and the row's log
    input logic [           1:0] append_valid,
    input logic                  hold_valid,
    input logic                  start_pending,
    input logic [           1:0] bank_cur,
    input logic [ LOG_CNT_W-1:0] count_cur,
    input logic [ LOG_CNT_W-1:0] count_prev,
    // Flatten
    input logic                  busy,
    input logic [           1:0] flat_bank,
    input logic [ LOG_CNT_W-1:0] flat_count,
    // Release jobs and the active release
    input logic                  early_valid,
    input logic [           1:0] early_bank,
    input logic [ LOG_CNT_W-1:0] early_count,
    input logic                  late_valid,
    input logic [           1:0] late_bank,
    input logic [ LOG_CNT_W-1:0] late_count,
    input logic                  release_active,
    input logic                  release_stored,
    input logic [           1:0] bank_rel,
    input logic [ LOG_CNT_W-1:0] rel_count,
    input logic [WORD_CNT_W-1:0] free_left,
    input logic [WORD_CNT_W-2:0] free_index,
    input logic                  release_stage,
    input logic [WORD_CNT_W-2:0] release_word
);

  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Logs rotate through the current row, the row before and the row two
  // back
  logic [          1:0] bank_prev;
  logic [          1:0] bank_old;

  logic [LOG_CNT_W-1:0] pass_words;

  assign pass_words = (rel_count + 1'b1) >> 1;
  assign bank_prev  = (bank_cur == 2'd0) ? 2'd2 : bank_cur - 2'd1;
  assign bank_old  = (bank_cur == 2'd2) ? 2'd0 : bank_cur + 2'd1;

  h_log_banks :
  assert property (bank_cur <= 2'd2 && flat_bank <= 2'd2 && early_bank <= 2'd2 &&
                   late_bank <= 2'd2 && bank_rel <= 2'd2)
  else $error("usk_eqt_flatten: log bank out of range");

  h_log_counts :
  assert property (count_cur <= MAX_WIDTH && count_prev <= MAX_WIDTH && flat_count <= MAX_WIDTH &&
                   early_count <= MAX_WIDTH && late_count <= MAX_WIDTH && rel_count <= MAX_WIDTH)
  else $error("usk_eqt_flatten: log count out of range");

  h_log_flat :
  assert property (busy |-> flat_bank == bank_prev && flat_count == count_prev)
  else $error("usk_eqt_flatten: flatten is not on the row before");

  h_log_early :
  assert property (early_valid |-> (early_bank == bank_prev && !busy) || (early_bank == bank_old && busy))
  else $error("usk_eqt_flatten: early release job on a wrong log");

  h_log_late :
  assert property (late_valid |-> late_bank == bank_old)
  else $error("usk_eqt_flatten: late release job on a wrong log");

  h_log_pass :
  assert property (release_active |->
                   ((bank_rel == bank_prev && !busy && !release_stored) || bank_rel == bank_old ||
                    bank_rel == bank_cur) &&
                   LOG_CNT_W'(free_left) <= pass_words &&
                   free_index == (WORD_CNT_W - 1)'(pass_words - LOG_CNT_W'(free_left)))
  else $error("usk_eqt_flatten: release pass on a wrong log or count");

  h_log_pass_idle :
  assert property (release_active && bank_rel == bank_cur |->
                   count_cur == '0 && !hold_valid && append_valid == '0 && !start_pending)
  else $error("usk_eqt_flatten: row logged into a log under release");

  h_log_stage :
  assert property (release_stage |->
                   release_active && LOG_CNT_W'(free_left) < pass_words &&
                   release_word == free_index - 1'b1)
  else $error("usk_eqt_flatten: release word out of step");

  h_log_row :
  assert property ((append_valid != '0 || hold_valid) |-> !start_pending)
  else $error("usk_eqt_flatten: merge logged after the row ended");

endmodule
