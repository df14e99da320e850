// =============================================================================
// usk_limg_runq.sv : labeled run queue with a look-ahead window
// =============================================================================

module usk_limg_runq
  import usk_pkg::*;
#(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WINDOW = 5
) (
    input logic clk,
    input logic rst_n,

    input  logic          [1:0] in_valid,
    input  usk_limg_run_t [1:0] in_run,
    output logic                in_ready,

    output logic          [          WINDOW-1:0] head_valid,
    output usk_limg_run_t [          WINDOW-1:0] head,
    input  logic          [$clog2(WINDOW+1)-1:0] pop_count,

    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  // ===========================================================================
  // Storage
  // ===========================================================================
  // Two runs can arrive per cycle. A lone run on lane 1 is stored like one on
  // lane 0, so the order of the lanes is kept.
  usk_limg_run_t [  DEPTH-1:0]            mem;
  logic          [  PTR_W-1:0]            write_ptr;
  logic          [ WINDOW-1:0][PTR_W-1:0] read_ptr;
  logic          [LEVEL_W-1:0]            count;
  logic          [LEVEL_W-1:0]            count_next;
  logic          [        1:0]            push_count;
  logic                                   take;
  usk_limg_run_t                          first;

  assign take       = in_ready && (in_valid != '0);
  assign push_count = take ? 2'(in_valid[0]) + 2'(in_valid[1]) : 2'd0;
  assign first      = in_valid[0] ? in_run[0] : in_run[1];
  assign count_next = count + LEVEL_W'(push_count) - LEVEL_W'(pop_count);
  assign level      = count;

  always_ff @(posedge clk) begin
    if (take) begin
      mem[write_ptr] <= first;
      if (in_valid == 2'b11) mem[PTR_W'(write_ptr+1'b1)] <= in_run[1];
    end
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================
  // Ready comes from the level alone, with room for two runs. Each window
  // place keeps its own read pointer, so that no adder sits in front of the
  // window's read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      count     <= '0;
      in_ready  <= 1'b0;
      for (int k = 0; k < WINDOW; k++) read_ptr[k] <= PTR_W'(k);
    end else begin
      write_ptr <= write_ptr + PTR_W'(push_count);
      count     <= count_next;
      in_ready  <= count_next <= LEVEL_W'(DEPTH - 2);
      for (int k = 0; k < WINDOW; k++) read_ptr[k] <= read_ptr[k] + PTR_W'(pop_count);
    end
  end

  // ===========================================================================
  // Window
  // ===========================================================================
  for (genvar k = 0; k < WINDOW; k++) begin : g_window
    assign head_valid[k] = count > LEVEL_W'(k);
    assign head[k]       = mem[read_ptr[k]];
  end

endmodule
