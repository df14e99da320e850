// =============================================================================
// usk_label_errq.sv : labeler error queue in front of the error log
// =============================================================================

module usk_label_errq
  import usk_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  usk_slot_t [     SLOTS-1:0]                  slot_info,
    input  logic      [    SLOT_W-1:0]                  cur_slot,
    input  logic      [     ROW_W-1:0]                  cur_row,
    input  logic                                        exhaust,
    input  logic      [      MEMS-1:0][ECC_EVENT_W-1:0] ecc_double,
    input  logic      [           1:0]                  watch_full,
    output logic                                        err_valid,
    output usk_err_t                                    err_data,
    output logic      [ECC_LOST_W-1:0]                  lost
);

  // ===========================================================================
  // Queue word
  // ===========================================================================
  // One word holds every error of one clock: a count per memory, then the
  // roots that found the watch list full, with the frame current then.
  localparam int unsigned KINDS = MEMS + 1;
  localparam int unsigned KIND_W = $clog2(KINDS);
  localparam int unsigned KIND_WATCH = MEMS;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [CAM_W-1:0]                  cam;
    logic [SEQ_W-1:0]                  seq;
    logic [KINDS-1:0][ECC_EVENT_W-1:0] count;
  } word_t;

  // ===========================================================================
  // Arrivals
  // ===========================================================================
  word_t                  arrival;
  logic                   arrive;
  logic  [ECC_LOST_W-1:0] arrival_total;

  always_comb begin
    arrival.cam = slot_info[cur_slot].tag.cam;
    arrival.seq = slot_info[cur_slot].tag.seq;
    for (int memory = 0; memory < MEMS; memory++) arrival.count[memory] = ecc_double[memory];
    arrival.count[KIND_WATCH] = ECC_EVENT_W'(watch_full);
    arrival_total             = '0;
    for (int kind = 0; kind < KINDS; kind++) begin
      arrival_total = arrival_total + ECC_LOST_W'(arrival.count[kind]);
    end
  end

  assign arrive = (arrival_total != '0);

  // ===========================================================================
  // Head word
  // ===========================================================================
  // The lowest kind left in the head word leaves first. The word is popped
  // with its last error and otherwise written back less that one.
  word_t [  DEPTH-1:0] word;
  logic  [  PTR_W-1:0] head;
  logic  [  PTR_W-1:0] tail;
  logic  [LEVEL_W-1:0] level;
  logic                drain;
  logic  [ KIND_W-1:0] pick;
  logic  [  KINDS-1:0] pick_hot;
  word_t               rest;
  logic                pop;
  logic                push;

  assign drain = (level != '0) && !exhaust;

  always_comb begin
    pick     = '0;
    pick_hot = '0;
    for (int kind = KINDS - 1; kind >= 0; kind--) begin
      if (word[head].count[kind] != '0) begin
        pick           = KIND_W'(kind);
        pick_hot       = '0;
        pick_hot[kind] = 1'b1;
      end
    end
    rest = word[head];
    for (int kind = 0; kind < KINDS; kind++) begin
      rest.count[kind] = word[head].count[kind] - ECC_EVENT_W'(pick_hot[kind]);
    end
  end

  assign pop  = drain && (rest.count == '0);
  assign push = arrive && ((level != LEVEL_W'(DEPTH)) || pop);

  always_ff @(posedge clk) begin
    if (drain && !pop) word[head] <= rest;
    if (push) word[tail] <= arrival;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      level <= '0;
      lost  <= '0;
    end else begin
      if (pop) head <= head + PTR_W'(1);
      if (push) tail <= tail + PTR_W'(1);
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
      lost  <= (arrive && !push) ? arrival_total : '0;
    end
  end

  // ===========================================================================
  // Log port
  // ===========================================================================
  // Label exhaustion is reported once per frame and goes ahead of the queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_data  <= '0;
    end else begin
      err_valid <= exhaust || drain;
      if (exhaust) begin
        err_data.code   <= ERR_EXHAUSTED;
        err_data.cam    <= slot_info[cur_slot].tag.cam;
        err_data.seq    <= slot_info[cur_slot].tag.seq;
        err_data.detail <= 16'(cur_row);
      end else if (drain) begin
        err_data.code   <= (int'(pick) == KIND_WATCH) ? ERR_WATCH_FULL : ERR_ECC_DOUBLE;
        err_data.cam    <= word[head].cam;
        err_data.seq    <= word[head].seq;
        err_data.detail <= (int'(pick) == KIND_WATCH) ? '0 : 16'(pick);
      end
    end
  end

endmodule
