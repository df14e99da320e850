// =============================================================================
// usk_error_log.sv : sixteen-entry error log with interrupt sources
// =============================================================================

module usk_error_log
  import usk_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

          usk_err_if.dst                  ingress_err,
          usk_err_if.dst                  labeler_err,
          usk_err_if.dst                  completion_err,
          usk_err_if.dst                  dma_err,
          usk_err_if.dst                  ecc_err,
    // Errors that the labeler's queue had no room for
    input logic          [ECC_LOST_W-1:0] labeler_lost,
    // Relabel engine entries, absent in builds without it
    input logic                           relabel_valid,
    input usk_err_t                       relabel_entry,

    input  logic                           pop,
    input  logic     [                1:0] irq_clear,
    input  logic     [                1:0] irq_enable,
    output logic     [$clog2(DEPTH+1)-1:0] count,
    output logic     [               15:0] lost,
    output usk_err_t                       head,
    output logic                           head_valid,
    output logic     [                1:0] irq_status,
    output logic                           irq_err
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned LOG_SOURCES = 6;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned OFFSET_W = $clog2(LOG_SOURCES + 1);
  localparam int unsigned DROP_W = ECC_LOST_W + 1;
  localparam int unsigned LOST_W = 16;
  localparam int unsigned IRQ_ENTRY = 0;
  localparam int unsigned IRQ_OVERFLOW = 1;

  // ===========================================================================
  // Arrivals
  // ===========================================================================
  logic     [LOG_SOURCES-1:0] event_valid;
  usk_err_t [LOG_SOURCES-1:0] event_err;

  assign event_valid = {
    relabel_valid,
    ecc_err.valid,
    dma_err.valid,
    completion_err.valid,
    labeler_err.valid,
    ingress_err.valid
  };
  assign event_err = {
    relabel_entry, ecc_err.err, dma_err.err, completion_err.err, labeler_err.err, ingress_err.err
  };

  // ===========================================================================
  // Placement of this cycle's events
  // ===========================================================================
  // Events of one cycle go in source order after every earlier entry. A pop in
  // the same cycle frees its entry for them.
  logic [      PTR_W-1:0] write_ptr;
  logic [      PTR_W-1:0] read_ptr;
  logic                   pop_taken;
  logic [    LEVEL_W-1:0] space;
  logic [LOG_SOURCES-1:0] accept;
  logic [      PTR_W-1:0] slot      [LOG_SOURCES];
  logic [   OFFSET_W-1:0] accepted;
  logic [   OFFSET_W-1:0] dropped;

  assign pop_taken = pop && (count != '0);
  assign space     = LEVEL_W'(DEPTH) - count + LEVEL_W'(pop_taken);

  always_comb begin
    accepted = '0;
    dropped  = '0;
    for (int i = 0; i < LOG_SOURCES; i++) begin
      slot[i]   = write_ptr + PTR_W'(accepted);
      accept[i] = event_valid[i] && (LEVEL_W'(accepted) < space);
      if (accept[i]) begin
        accepted = accepted + 1'b1;
      end else if (event_valid[i]) begin
        dropped = dropped + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================
  // Kept in flops rather than a RAM because up to six entries are written in
  // one cycle.
  usk_err_t entry[DEPTH];

  always_ff @(posedge clk) begin
    for (int i = 0; i < LOG_SOURCES; i++) begin
      if (accept[i]) begin
        entry[slot[i]] <= event_err[i];
      end
    end
  end

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================
  logic [DROP_W-1:0] drop_total;
  logic [  LOST_W:0] lost_sum;

  assign drop_total = DROP_W'(dropped) + DROP_W'(labeler_lost);
  assign lost_sum   = {1'b0, lost} + (LOST_W + 1)'(drop_total);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
      lost      <= '0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(accepted);
      read_ptr  <= read_ptr + PTR_W'(pop_taken);
      count     <= count + LEVEL_W'(accepted) - LEVEL_W'(pop_taken);
      lost      <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
    end
  end

  assign head_valid = (count != '0);
  assign head       = head_valid ? entry[read_ptr] : '0;

  // ===========================================================================
  // Interrupt bits
  // ===========================================================================
  logic [1:0] irq_set;
  logic [1:0] irq_next;
  logic       irq_line;

  assign irq_set[IRQ_ENTRY]    = (accepted != '0);
  assign irq_set[IRQ_OVERFLOW] = (drop_total != '0);
  assign irq_next              = (irq_status & ~irq_clear) | irq_set;

  // The enables live in the register block, so the output is registered to
  // keep a path from irq_enable straight to irq_err out of this unit. It
  // follows an enable write one cycle after the register takes it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_line   <= 1'b0;
    end else begin
      irq_status <= irq_next;
      irq_line   <= |(irq_next & irq_enable);
    end
  end

  assign irq_err = rst_n && irq_line;

endmodule
