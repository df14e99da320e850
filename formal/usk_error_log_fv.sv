// =============================================================================
// usk_error_log_fv.sv : proof harness for usk_error_log
// =============================================================================

module usk_error_log_fv
  import usk_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pick,
    input logic     [           2:0] pick_source,
    input logic     [           5:0] event_valid,
    input usk_err_t [           5:0] event_err,
    input logic                      pop,
    input logic     [           1:0] irq_clear,
    input logic     [           1:0] irq_enable,
    input logic     [ECC_LOST_W-1:0] labeler_lost
);

  logic     [$clog2(DEPTH+1)-1:0] count;
  logic     [               15:0] lost;
  usk_err_t                       head;
  logic                           head_valid;
  logic     [                1:0] irq_status;
  logic                           irq_err;

  // Reset in the first cycle
  logic                           initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  // ===========================================================================
  // Sources
  // ===========================================================================
  usk_err_if err_bus[5] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  for (genvar i = 0; i < 5; i++) begin : g_source
    assign err_bus[i].valid = event_valid[i];
    assign err_bus[i].err   = event_err[i];
  end

  usk_error_log #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ingress_err   (err_bus[0]),
      .labeler_err   (err_bus[1]),
      .completion_err(err_bus[2]),
      .dma_err       (err_bus[3]),
      .ecc_err       (err_bus[4]),
      .labeler_lost  (labeler_lost),
      .relabel_valid (event_valid[5]),
      .relabel_entry (event_err[5]),
      .pop           (pop),
      .irq_clear     (irq_clear),
      .irq_enable    (irq_enable),
      .count         (count),
      .lost          (lost),
      .head          (head),
      .head_valid    (head_valid),
      .irq_status    (irq_status),
      .irq_err       (irq_err)
  );

  usk_error_log_prop #(
      .DEPTH(DEPTH)
  ) u_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .pick       (pick),
      .pick_source(pick_source),
      .event_valid(event_valid),
      .event_err  (event_err),
      .pop        (pop),
      .count      (count),
      .lost       (lost),
      .queue_lost (labeler_lost),
      .head       (head),
      .head_valid (head_valid)
  );

endmodule
