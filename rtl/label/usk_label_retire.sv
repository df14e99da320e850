// =============================================================================
// usk_label_retire.sv : upper-run retirement with tallies and closes
// =============================================================================

module usk_label_retire
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Row state from the sweep
    input  logic                                         go,
    input  logic                                         row_begin,
    input  logic                                         retiring,
    input  logic                                         cur_first,
    input  logic                                         cur_flush,
    input  logic                                         flat_active,
    input  logic                                         flat_started,
    // Upper runs leaving the window, oldest first, and the roots touched
    input  logic            [          1:0]              pass_count,
    input  usk_lab_upper_t  [          2:0]              slot_info,
    input  logic            [          2:0]              touch_mark,
    // Tallies in upper-run order
    input  logic            [LAB_LANES-1:0]              tally_valid,
    output logic            [          1:0]              tally_take,
    input  usk_lab_tally_t  [LAB_LANES-1:0]              tally_data,
    input  logic                                         tally_empty,
    // Tally adds and closes for the feature operations
    output logic            [LAB_LANES-1:0]              add_valid,
    output usk_lab_retire_t [LAB_LANES-1:0]              add_run,
    output usk_lab_tally_t  [LAB_LANES-1:0]              add_tally,
    output logic            [LAB_LANES-1:0]              close_valid,
    output logic            [LAB_LANES-1:0][LABEL_W-1:0] close_label,
    output usk_lab_tally_t  [LAB_LANES-1:0]              close_carry,
    output logic            [          1:0]              watch_full,
    output logic                                         empty
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  // The queue holds a whole row of upper runs, because the encoder may send a
  // tally as late as the row end and the sweep must not wait for it.
  localparam int unsigned RETIRE_W = $bits(usk_lab_retire_t);
  localparam int unsigned HALF = RUNS / 2;
  localparam int unsigned HALF_W = RUN_IDX_W - 1;
  localparam int unsigned HEAD_DEPTH = 8;
  localparam int unsigned HEAD_PTR_W = 3;
  localparam int unsigned HEAD_CNT_W = 4;
  localparam int unsigned CLOSE_DEPTH = 16;
  localparam int unsigned CLOSE_PTR_W = 4;
  localparam int unsigned CLOSE_CNT_W = 5;

  // ===========================================================================
  // Input registers
  // ===========================================================================
  // Passed runs and touched roots are registered before the queue and the
  // bitmap, which keeps the sweep's decision off their write ports. A close
  // is decided at least three cycles after the touches of its row.
  logic            [1:0]              pass_q;
  usk_lab_retire_t [1:0]              passed;
  logic            [2:0]              touch_q;
  logic            [2:0][LABEL_W-1:0] touch_root;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_q  <= '0;
      touch_q <= '0;
    end else begin
      pass_q  <= pass_count;
      touch_q <= touch_mark;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      passed[lane] <= '{
          root: slot_info[lane].root,
          marked: slot_info[lane].marked,
          x_start: slot_info[lane].x_start,
          x_end: slot_info[lane].x_end,
          poison: slot_info[lane].poison
      };
    end
    for (int slot = 0; slot < 3; slot++) touch_root[slot] <= slot_info[slot].root;
  end

  // ===========================================================================
  // Touched roots
  // ===========================================================================
  logic [LABELS-1:0] continued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      continued <= '0;
    end else if (row_begin) begin
      continued <= '0;
    end else begin
      for (int slot = 0; slot < 3; slot++) begin
        if (touch_q[slot]) continued[touch_root[slot]] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Retire queue
  // ===========================================================================
  // Two banks by the entry index's low bit take two pushes and give two
  // reads per clock
  usk_lab_retire_t [           1:0]               push_entry;
  logic            [           1:0]               queue_we;
  logic            [           1:0][  HALF_W-1:0] queue_waddr;
  usk_lab_retire_t [           1:0]               queue_wdata;
  logic            [           1:0]               queue_re;
  logic            [           1:0][  HALF_W-1:0] queue_raddr;
  logic            [           1:0][RETIRE_W-1:0] queue_rdata;
  logic            [ RUN_IDX_W-1:0]               wptr;
  logic            [ RUN_IDX_W-1:0]               rptr;
  logic            [ RUN_IDX_W-1:0]               wptr_next;
  logic            [ RUN_IDX_W-1:0]               rptr_next;
  logic            [   RUN_IDX_W:0]               stored;
  logic            [           1:0]               read_count;
  logic            [           1:0]               read_count_q;
  logic                                           read_bank_q;
  logic            [HEAD_CNT_W-1:0]               head_count;
  logic            [           1:0]               retire_count;

  assign push_entry = passed;

  assign wptr_next  = wptr + RUN_IDX_W'(1);
  assign rptr_next  = rptr + RUN_IDX_W'(1);

  always_comb begin
    queue_we    = '0;
    queue_waddr = '0;
    queue_wdata = '0;
    if (pass_q != 2'd0) begin
      queue_we[wptr[0]]    = 1'b1;
      queue_waddr[wptr[0]] = wptr[RUN_IDX_W-1:1];
      queue_wdata[wptr[0]] = push_entry[0];
    end
    if (pass_q == 2'd2) begin
      queue_we[wptr_next[0]]    = 1'b1;
      queue_waddr[wptr_next[0]] = wptr_next[RUN_IDX_W-1:1];
      queue_wdata[wptr_next[0]] = push_entry[1];
    end
  end

  always_comb begin
    logic [HEAD_CNT_W:0] room;
    room = (HEAD_CNT_W + 1)'(HEAD_DEPTH) - (HEAD_CNT_W + 1)'(head_count) -
        (HEAD_CNT_W + 1)'(read_count_q);
    read_count = 2'd0;
    if ((stored != '0) && (room != '0)) read_count = 2'd1;
    if ((stored > (RUN_IDX_W + 1)'(1)) && (room > (HEAD_CNT_W + 1)'(1))) read_count = 2'd2;
    queue_re    = '0;
    queue_raddr = '0;
    if (read_count != 2'd0) begin
      queue_re[rptr[0]]    = 1'b1;
      queue_raddr[rptr[0]] = rptr[RUN_IDX_W-1:1];
    end
    if (read_count == 2'd2) begin
      queue_re[rptr_next[0]]    = 1'b1;
      queue_raddr[rptr_next[0]] = rptr_next[RUN_IDX_W-1:1];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_queue
    usk_ram_1r1w #(
        .WIDTH(RETIRE_W),
        .DEPTH(HALF)
    ) u_queue (
        .clk  (clk),
        .re   (queue_re[bank]),
        .raddr(queue_raddr[bank]),
        .rdata(queue_rdata[bank]),
        .we   (queue_we[bank]),
        .waddr(queue_waddr[bank]),
        .wdata(queue_wdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wptr         <= '0;
      rptr         <= '0;
      stored       <= '0;
      read_count_q <= '0;
      read_bank_q  <= 1'b0;
    end else begin
      wptr         <= wptr + RUN_IDX_W'(pass_q);
      rptr         <= rptr + RUN_IDX_W'(read_count);
      stored       <= stored + (RUN_IDX_W + 1)'(pass_q) - (RUN_IDX_W + 1)'(read_count);
      read_count_q <= read_count;
      read_bank_q  <= rptr[0];
    end
  end

  // ===========================================================================
  // Head buffer
  // ===========================================================================
  usk_lab_retire_t [HEAD_DEPTH-1:0] head_mem;
  logic            [HEAD_PTR_W-1:0] head_rd;
  logic            [HEAD_PTR_W-1:0] head_wr;
  logic            [ LAB_LANES-1:0] head_valid;
  usk_lab_retire_t [ LAB_LANES-1:0] head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_rd    <= '0;
      head_wr    <= '0;
      head_count <= '0;
    end else begin
      head_wr    <= head_wr + HEAD_PTR_W'(read_count_q);
      head_rd    <= head_rd + HEAD_PTR_W'(retire_count);
      head_count <= head_count + HEAD_CNT_W'(read_count_q) - HEAD_CNT_W'(retire_count);
    end
  end

  usk_lab_retire_t [1:0] head_read;

  assign head_read[0] = usk_lab_retire_t'(queue_rdata[read_bank_q]);
  assign head_read[1] = usk_lab_retire_t'(queue_rdata[!read_bank_q]);

  always_ff @(posedge clk) begin
    if (read_count_q != 2'd0) head_mem[head_wr] <= head_read[0];
    if (read_count_q == 2'd2) head_mem[head_wr+HEAD_PTR_W'(1)] <= head_read[1];
  end

  // Each head entry carries the continued bit of its root, looked up as the
  // entry is written and set by later touches. This keeps the bitmap read
  // off the retirement decision.
  logic [HEAD_DEPTH-1:0] head_cont;
  logic [ LAB_LANES-1:0] head_cont_now;

  function automatic logic touched(input logic [LABEL_W-1:0] root, input logic [2:0] valid,
                                   input logic [2:0][LABEL_W-1:0] roots);
    logic hit;
    hit = 1'b0;
    for (int slot = 0; slot < 3; slot++) begin
      if (valid[slot] && (roots[slot] == root)) hit = 1'b1;
    end
    return hit;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || row_begin) begin
      head_cont <= '0;
    end else begin
      for (int index = 0; index < HEAD_DEPTH; index++) begin
        if (touched(head_mem[index].root, touch_q, touch_root)) head_cont[index] <= 1'b1;
      end
      if (read_count_q != 2'd0) begin
        head_cont[head_wr] <= continued[head_read[0].root] ||
            touched(head_read[0].root, touch_q, touch_root);
      end
      if (read_count_q == 2'd2) begin
        head_cont[head_wr+HEAD_PTR_W'(1)] <= continued[head_read[1].root] ||
            touched(head_read[1].root, touch_q, touch_root);
      end
    end
  end

  for (genvar lane = 0; lane < LAB_LANES; lane++) begin : g_head
    assign head_valid[lane]    = head_count > HEAD_CNT_W'(lane);
    assign head[lane]          = head_mem[head_rd+HEAD_PTR_W'(lane)];
    assign head_cont_now[lane] = head_cont[head_rd+HEAD_PTR_W'(lane)];
  end

  // ===========================================================================
  // Retirement
  // ===========================================================================
  // An upper run retires with its tally, or without one on a first or flush
  // row and at the row end once every tally is in. A close waits in its own
  // queue for the flatten of the row above, because that flatten's merges
  // must reach the store before any root closes. Once the table has started
  // the flatten of the row just swept, the one before is over.
  logic [CLOSE_CNT_W-1:0] close_count;
  logic                   untallied;
  logic [  LAB_LANES-1:0] retire;
  logic [  LAB_LANES-1:0] closes;
  logic [            1:0] close_push;
  logic                   drain;

  assign untallied = cur_first || cur_flush || (retiring && tally_empty);

  always_comb begin
    logic [CLOSE_CNT_W:0] room;
    logic                 ok;
    room       = (CLOSE_CNT_W + 1)'(CLOSE_DEPTH) - (CLOSE_CNT_W + 1)'(close_count);
    retire     = '0;
    closes     = '0;
    close_push = 2'd0;
    ok         = go;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      logic shut;
      shut = head[lane].marked && (head[lane].root != NO_LABEL) && !head_cont_now[lane];
      ok = ok && head_valid[lane] && (tally_valid[lane] || untallied) &&
          (!shut || ((CLOSE_CNT_W + 1)'(close_push) < room));
      if (ok) begin
        retire[lane] = 1'b1;
        closes[lane] = shut;
        close_push   = close_push + 2'(shut);
      end
    end
    retire_count = 2'(retire[0]) + 2'(retire[1]);
  end

  assign drain = go && retiring && (pass_q == 2'd0) && (stored == '0) && (head_count == '0) && (read_count_q == 2'd0);

  // An upper run that keeps its root but lost its mark sends a poisoned add,
  // tally or not, so the root's record is poisoned before any merge moves it.
  // The tally of a run that closes its root rides on the close instead,
  // which saves the store one update for every such component.
  logic [LAB_LANES-1:0] lost;
  logic [LAB_LANES-1:0] folded;

  always_comb begin
    tally_take = 2'd0;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      lost[lane]   = retire[lane] && head[lane].poison && (head[lane].root != NO_LABEL);
      folded[lane] = closes[lane] && tally_valid[lane] && !head[lane].poison;
      if ((retire[lane] || drain) && tally_valid[lane]) tally_take = 2'(lane + 1);
      add_valid[lane] = (retire[lane] && tally_valid[lane] && (head[lane].root != NO_LABEL) &&
                         !folded[lane] &&
                         ((tally_data[lane].q1 != '0) || (tally_data[lane].q2 != '0))) || lost[lane];
      add_run[lane] = head[lane];
      add_tally[lane] = tally_valid[lane] ? tally_data[lane] : '0;
    end
  end

  // ===========================================================================
  // Watch list
  // ===========================================================================
  // Once every upper run of the row has retired, the watched roots that did
  // not continue complete through the close queue
  logic [LAB_LANES-1:0]              head_continued;
  logic                              row_swept;
  logic [          1:0]              watch_room;
  logic [LAB_LANES-1:0]              watch_close;
  logic [LAB_LANES-1:0][LABEL_W-1:0] watch_close_root;
  logic                              watch_empty;
  logic [          1:0]              watch_push;

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      head_continued[lane] = head_cont_now[lane];
    end
  end

  assign row_swept = retiring && (pass_q == 2'd0) && (stored == '0) && (head_count == '0) &&
      (read_count_q == 2'd0);

  always_comb begin
    logic [CLOSE_CNT_W:0] room;
    room       = (CLOSE_CNT_W + 1)'(CLOSE_DEPTH) - (CLOSE_CNT_W + 1)'(close_count);
    watch_room = room > (CLOSE_CNT_W + 1)'(1) ? 2'd2 : 2'(room);
  end

  usk_label_watch u_watch (
      .clk            (clk),
      .rst_n          (rst_n),
      .watch_valid    (lost),
      .watch_root     ({head[1].root, head[0].root}),
      .watch_continued(head_continued),
      .touch_valid    (touch_q),
      .touch_root     (touch_root),
      .closed_valid   (closes),
      .closed_root    ({head[1].root, head[0].root}),
      .row_swept      (row_swept),
      .close_room     (watch_room),
      .close_valid    (watch_close),
      .close_root     (watch_close_root),
      .full           (watch_full),
      .empty          (watch_empty)
  );

  assign watch_push = 2'(watch_close[0]) + 2'(watch_close[1]);

  // ===========================================================================
  // Close queue
  // ===========================================================================
  typedef struct packed {
    logic [LABEL_W-1:0] label;
    usk_lab_tally_t     carry;
  } close_entry_t;

  close_entry_t                   close_mem  [CLOSE_DEPTH];
  close_entry_t                   close_entry[  LAB_LANES];
  logic         [CLOSE_PTR_W-1:0] close_rd;
  logic         [CLOSE_PTR_W-1:0] close_wr;
  logic         [            1:0] close_pop;

  always_comb begin
    close_pop = 2'd0;
    if (go && (!flat_active || flat_started)) begin
      if (close_count != '0) close_pop = 2'd1;
      if (close_count > CLOSE_CNT_W'(1)) close_pop = 2'd2;
    end
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      close_valid[lane] = close_pop > 2'(lane);
      close_label[lane] = close_mem[close_rd+CLOSE_PTR_W'(lane)].label;
      close_carry[lane] = close_mem[close_rd+CLOSE_PTR_W'(lane)].carry;
      close_entry[lane] = '{label: head[lane].root, carry: folded[lane] ? tally_data[lane] : '0};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_rd    <= '0;
      close_wr    <= '0;
      close_count <= '0;
    end else begin
      close_wr <= close_wr + CLOSE_PTR_W'(close_push) + CLOSE_PTR_W'(watch_push);
      close_rd <= close_rd + CLOSE_PTR_W'(close_pop);
      close_count <= close_count + CLOSE_CNT_W'(close_push) + CLOSE_CNT_W'(watch_push) -
          CLOSE_CNT_W'(close_pop);
    end
  end

  // Watched roots complete only after every retirement of the row, so they
  // never share a cycle with the marked runs' closes
  always_ff @(posedge clk) begin
    if (closes[0]) close_mem[close_wr] <= close_entry[0];
    if (closes[1]) close_mem[close_wr+CLOSE_PTR_W'(closes[0])] <= close_entry[1];
    if (watch_close[0]) close_mem[close_wr] <= '{label: watch_close_root[0], carry: '0};
    if (watch_close[1])
      close_mem[close_wr+CLOSE_PTR_W'(1)] <= '{label: watch_close_root[1], carry: '0};
  end

  assign empty = (pass_q == 2'd0) && (stored == '0) && (head_count == '0) && (read_count_q == 2'd0) &&
      (close_count == '0) && tally_empty && watch_empty;

endmodule
