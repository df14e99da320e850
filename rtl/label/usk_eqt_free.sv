// =============================================================================
// usk_eqt_free.sv : eight free label lists with LFSR choice
// =============================================================================

module usk_eqt_free
  import usk_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Labels merged away, released by the flatten sequencer
    input  logic [            1:0]              merged_valid,
    input  logic [            1:0][LABEL_W-1:0] merged_label,
    output logic                                merged_room,
    // Completed roots returned by the filter, in any lanes
    input  logic [ DONE_LANES-1:0]              done_valid,
    output logic                                done_ready,
    input  logic [ DONE_LANES-1:0][LABEL_W-1:0] done_label,
    // Allocation: the first labels of the buffer, and how many the labeler
    // took in the cycle before
    output logic [            4:0]              alloc_count,
    output logic [            3:0][LABEL_W-1:0] alloc_label,
    output logic                                alloc_dry,
    input  logic [            1:0]              alloc_take,
    // Error injection on the next list read, and decoder events
    input  logic                                inject_pending,
    // Only the codeword's low bits can be flipped
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           63:0]              inject_bits,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                inject_taken,
    output logic                                list_corr,
    output logic [ECC_EVENT_W-1:0]              list_uncorr
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned LISTS = 8;
  localparam int unsigned LIST_SEL_W = 3;
  localparam int unsigned LIST_DEPTH = LABELS / LISTS;
  localparam int unsigned ENTRY_W = LABEL_W - LIST_SEL_W;
  localparam int unsigned CODE_W = secded_code_w(ENTRY_W);
  localparam int unsigned PTR_W = $clog2(LIST_DEPTH);
  localparam int unsigned CNT_W = PTR_W + 1;
  localparam int unsigned BUF_DEPTH = 16;
  localparam int unsigned BUF_PTR_W = 4;
  localparam int unsigned BUF_CNT_W = 5;
  localparam int unsigned REL_DEPTH = 8;
  localparam int unsigned REL_PTR_W = 3;
  localparam int unsigned REL_CNT_W = 4;
  localparam int unsigned RET_DEPTH = 8;
  localparam int unsigned RET_PTR_W = 3;
  localparam int unsigned RET_CNT_W = 4;
  localparam int unsigned LFSR_W = 16;
  localparam int unsigned FETCH = 2;

  // ===========================================================================
  // List state
  // ===========================================================================
  // Labels never handed out since reset are counted rather than stored, so no
  // loop fills the lists after reset. List 0 skips label 0. Returned labels
  // are handed out first.
  logic [LISTS-1:0][  CNT_W-1:0] virgin_next;
  logic [LISTS-1:0][  PTR_W-1:0] head;
  logic [LISTS-1:0][  PTR_W-1:0] tail;
  logic [LISTS-1:0][  CNT_W-1:0] stored;
  logic [LISTS-1:0]              nonempty;

  logic [LISTS-1:0]              push;
  logic [LISTS-1:0][ENTRY_W-1:0] push_entry;
  logic [LISTS-1:0]              pop;

  for (genvar list = 0; list < LISTS; list++) begin : g_list
    assign nonempty[list] = (virgin_next[list] < CNT_W'(LIST_DEPTH)) || (stored[list] != '0);
  end

  // ===========================================================================
  // Release queue
  // ===========================================================================
  // Merged labels wait here, because two of them can name one list. Each
  // clock the first two go back when their lists differ, else only the
  // first.
  logic [REL_DEPTH-1:0][LABEL_W-1:0] rel_mem;
  logic [REL_PTR_W-1:0]              rel_head;
  logic [REL_PTR_W-1:0]              rel_tail;
  logic [REL_CNT_W-1:0]              rel_count;
  logic [          1:0]              rel_push;
  logic [          1:0]              rel_pop;
  logic [  LABEL_W-1:0]              rel_first;
  logic [  LABEL_W-1:0]              rel_second;
  logic [    LISTS-1:0]              rel_lists;

  assign merged_room = rel_count <= REL_CNT_W'(REL_DEPTH - 4);
  assign rel_first   = rel_mem[rel_head];
  assign rel_second  = rel_mem[rel_head+REL_PTR_W'(1)];
  assign rel_push    = 2'(merged_valid[0]) + 2'(merged_valid[1]);

  always_comb begin
    rel_pop = 2'd0;
    if (rel_count != '0) rel_pop = 2'd1;
    if ((rel_count > REL_CNT_W'(1)) &&
        (rel_first[LIST_SEL_W-1:0] != rel_second[LIST_SEL_W-1:0])) begin
      rel_pop = 2'd2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_head  <= '0;
      rel_tail  <= '0;
      rel_count <= '0;
    end else begin
      rel_tail  <= rel_tail + REL_PTR_W'(rel_push);
      rel_head  <= rel_head + REL_PTR_W'(rel_pop);
      rel_count <= rel_count + REL_CNT_W'(rel_push) - REL_CNT_W'(rel_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (merged_valid[0]) rel_mem[rel_tail] <= merged_label[0];
    if (merged_valid[1]) rel_mem[rel_tail+REL_PTR_W'(merged_valid[0])] <= merged_label[1];
  end

  always_comb begin
    rel_lists = '0;
    if (rel_pop != 2'd0) rel_lists[rel_first[LIST_SEL_W-1:0]] = 1'b1;
    if (rel_pop == 2'd2) rel_lists[rel_second[LIST_SEL_W-1:0]] = 1'b1;
  end

  // ===========================================================================
  // Return queue
  // ===========================================================================
  // Completed roots wait here in arrival order, oldest at index 0. Each
  // clock the oldest root whose list no release of the clock uses goes
  // back, and with it the next oldest of another such list. A root thus
  // waits only behind roots or releases of its own list. Roots of random
  // lists seldom collide, so eight places keep ready up at two roots a
  // clock.
  logic [RET_DEPTH-1:0]              returned_valid;
  logic [RET_DEPTH-1:0][LABEL_W-1:0] returned_label;
  logic [RET_DEPTH-1:0]              returned_first;
  logic [RET_DEPTH-1:0]              returned_second;
  logic [RET_DEPTH-1:0]              returned_leave;
  logic [RET_DEPTH-1:0]              returned_valid_next;
  logic [RET_DEPTH-1:0][LABEL_W-1:0] returned_label_next;

  always_comb begin
    logic                  found_first;
    logic                  found_second;
    logic [LIST_SEL_W-1:0] first_list;
    logic [LIST_SEL_W-1:0] list;
    found_first     = 1'b0;
    found_second    = 1'b0;
    first_list      = '0;
    returned_first  = '0;
    returned_second = '0;
    for (int index = 0; index < RET_DEPTH; index++) begin
      list = returned_label[index][LIST_SEL_W-1:0];
      if (returned_valid[index] && !rel_lists[list]) begin
        if (!found_first) begin
          returned_first[index] = 1'b1;
          first_list            = list;
          found_first           = 1'b1;
        end else if (!found_second && (list != first_list)) begin
          returned_second[index] = 1'b1;
          found_second           = 1'b1;
        end
      end
    end
  end

  assign returned_leave = returned_first | returned_second;

  // Each list takes one word a clock, and the releases and the two roots
  // name different lists
  always_comb begin
    push       = '0;
    push_entry = '0;
    if (rel_pop != 2'd0) begin
      push[rel_first[LIST_SEL_W-1:0]]       = 1'b1;
      push_entry[rel_first[LIST_SEL_W-1:0]] = rel_first[LABEL_W-1:LIST_SEL_W];
    end
    if (rel_pop == 2'd2) begin
      push[rel_second[LIST_SEL_W-1:0]]       = 1'b1;
      push_entry[rel_second[LIST_SEL_W-1:0]] = rel_second[LABEL_W-1:LIST_SEL_W];
    end
    for (int index = 0; index < RET_DEPTH; index++) begin
      if (returned_leave[index]) begin
        push[returned_label[index][LIST_SEL_W-1:0]] = 1'b1;
        push_entry[returned_label[index][LIST_SEL_W-1:0]] =
            returned_label[index][LABEL_W-1:LIST_SEL_W];
      end
    end
  end

  // Roots that stay close up towards index 0, and the new roots follow in
  // lane order. Ready is the register of the place two short of full, so
  // both lanes always fit.
  always_comb begin
    logic [RET_CNT_W-1:0] fill;
    fill                = '0;
    returned_valid_next = '0;
    returned_label_next = returned_label;
    for (int index = 0; index < RET_DEPTH; index++) begin
      if (returned_valid[index] && !returned_leave[index]) begin
        returned_valid_next[fill[RET_PTR_W-1:0]] = 1'b1;
        returned_label_next[fill[RET_PTR_W-1:0]] = returned_label[index];
        fill                                     = fill + 1'b1;
      end
    end
    for (int lane = 0; lane < DONE_LANES; lane++) begin
      if (done_valid[lane] && done_ready) begin
        returned_valid_next[fill[RET_PTR_W-1:0]] = 1'b1;
        returned_label_next[fill[RET_PTR_W-1:0]] = done_label[lane];
        fill                                     = fill + 1'b1;
      end
    end
  end

  assign done_ready = !returned_valid[RET_DEPTH-2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returned_valid <= '0;
    end else begin
      returned_valid <= returned_valid_next;
    end
  end

  always_ff @(posedge clk) returned_label <= returned_label_next;

  // ===========================================================================
  // List choice
  // ===========================================================================
  // Only the low bits steer the choice; the register is wider for a long period
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LFSR_W-1:0]                 lfsr_value;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ FETCH-1:0][LIST_SEL_W-1:0] pick_next;
  logic [ FETCH-1:0]                 pick_next_found;
  logic [ FETCH-1:0][LIST_SEL_W-1:0] pick;
  logic [ FETCH-1:0]                 pick_found;
  logic [ FETCH-1:0]                 refill;

  usk_lfsr #(
      .WIDTH(LFSR_W),
      .SEED (16'hACE1)
  ) u_lfsr (
      .clk  (clk),
      .rst_n(rst_n),
      .step (1'b1),
      .value(lfsr_value)
  );

  // The first non-empty list at or after the LFSR's pick, and the first
  // other non-empty list at or after the opposite one. The choice is
  // registered, and a list emptied meanwhile skips its turn.
  always_comb begin
    logic [LIST_SEL_W-1:0] candidate;
    pick_next       = '0;
    pick_next_found = '0;
    for (int offset = LISTS - 1; offset >= 0; offset--) begin
      candidate = lfsr_value[LIST_SEL_W-1:0] + LIST_SEL_W'(offset);
      if (nonempty[candidate]) begin
        pick_next[0]       = candidate;
        pick_next_found[0] = 1'b1;
      end
    end
    for (int offset = LISTS - 1; offset >= 0; offset--) begin
      candidate = lfsr_value[LIST_SEL_W-1:0] + LIST_SEL_W'(LISTS / 2) + LIST_SEL_W'(offset);
      if (nonempty[candidate] && (candidate != pick_next[0])) begin
        pick_next[1]       = candidate;
        pick_next_found[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick       <= '0;
      pick_found <= '0;
    end else begin
      pick       <= pick_next;
      pick_found <= pick_next_found;
    end
  end

  logic [BUF_CNT_W-1:0] buf_count;
  logic [    FETCH-1:0] fetch_valid;
  logic [    FETCH-1:0] check_valid;
  logic [  BUF_CNT_W:0] in_flight;

  always_comb begin
    in_flight = (BUF_CNT_W + 1)'(buf_count);
    for (int lane = 0; lane < FETCH; lane++) begin
      in_flight = in_flight + (BUF_CNT_W + 1)'(fetch_valid[lane]) +
          (BUF_CNT_W + 1)'(check_valid[lane]);
    end
    refill[0] = pick_found[0] && nonempty[pick[0]] && (in_flight < (BUF_CNT_W + 1)'(BUF_DEPTH));
    refill[1] = pick_found[1] && nonempty[pick[1]] &&
        (in_flight + (BUF_CNT_W + 1)'(refill[0]) < (BUF_CNT_W + 1)'(BUF_DEPTH));
  end

  always_comb begin
    pop = '0;
    for (int lane = 0; lane < FETCH; lane++) begin
      if (refill[lane] && (stored[pick[lane]] != '0)) pop[pick[lane]] = 1'b1;
    end
  end

  // ===========================================================================
  // List memories and pointers
  // ===========================================================================
  logic [LISTS-1:0][CODE_W-1:0] list_rdata;
  logic [LISTS-1:0][CODE_W-1:0] push_code;

  for (genvar list = 0; list < LISTS; list++) begin : g_mem
    logic fresh;

    usk_secded_enc #(
        .DATA_W(ENTRY_W)
    ) u_enc (
        .data(push_entry[list]),
        .code(push_code[list])
    );

    usk_ram_1r1w #(
        .WIDTH(CODE_W),
        .DEPTH(LIST_DEPTH)
    ) u_list (
        .clk  (clk),
        .re   (pop[list]),
        .raddr(head[list]),
        .rdata(list_rdata[list]),
        .we   (push[list]),
        .waddr(tail[list]),
        .wdata(push_code[list])
    );

    always_comb begin
      fresh = 1'b0;
      for (int lane = 0; lane < FETCH; lane++) begin
        if (refill[lane] && (pick[lane] == LIST_SEL_W'(list)) && (stored[list] == '0)) begin
          fresh = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        virgin_next[list] <= (list == 0) ? CNT_W'(1) : '0;
        head[list]        <= '0;
        tail[list]        <= '0;
        stored[list]      <= '0;
      end else begin
        if (fresh) virgin_next[list] <= virgin_next[list] + CNT_W'(1);
        if (pop[list]) head[list] <= head[list] + PTR_W'(1);
        if (push[list]) tail[list] <= tail[list] + PTR_W'(1);

        // Push and pop settle late, so they pick a precomputed count
        if (push[list] && !pop[list]) stored[list] <= stored[list] + CNT_W'(1);
        else if (pop[list] && !push[list]) stored[list] <= stored[list] - CNT_W'(1);
      end
    end
  end

  // ===========================================================================
  // Fetch and allocation buffer
  // ===========================================================================
  logic [BUF_DEPTH-1:0][   LABEL_W-1:0] buf_label;
  logic [BUF_PTR_W-1:0]                 buf_head;
  logic [BUF_PTR_W-1:0]                 buf_tail;
  logic [    FETCH-1:0]                 fetch_virgin;
  logic [    FETCH-1:0][   LABEL_W-1:0] fetch_label;
  logic [    FETCH-1:0][LIST_SEL_W-1:0] fetch_list;
  logic [    FETCH-1:0][   ENTRY_W-1:0] read_entry;
  logic [    FETCH-1:0]                 read_single;
  logic [    FETCH-1:0]                 read_double;
  logic [    FETCH-1:0]                 read_live;
  logic [    FETCH-1:0]                 read_inject;
  logic [    FETCH-1:0]                 fetch_keep;
  logic [    FETCH-1:0][   LABEL_W-1:0] fetched;
  logic [    FETCH-1:0][   LABEL_W-1:0] check_label;
  logic [          1:0]                 check_count;

  // A stored label with a double-bit error is dropped, so it is never handed
  // out twice. The decoded label is registered before it enters the buffer.
  always_comb begin
    for (int lane = 0; lane < FETCH; lane++) begin
      read_live[lane]  = fetch_valid[lane] && !fetch_virgin[lane];
      fetch_keep[lane] = fetch_valid[lane] && !(read_live[lane] && read_double[lane]);
    end
    read_inject[0] = inject_pending && read_live[0];
    read_inject[1] = inject_pending && read_live[1] && !read_live[0];
  end

  assign inject_taken = |read_inject;
  assign list_corr = |(read_live & read_single);
  assign list_uncorr  = ECC_EVENT_W'(read_live[0] && read_double[0]) +
      ECC_EVENT_W'(read_live[1] && read_double[1]);

  for (genvar lane = 0; lane < FETCH; lane++) begin : g_fetch
    usk_secded_dec #(
        .DATA_W(ENTRY_W)
    ) u_dec (
        .code       (list_rdata[fetch_list[lane]]),
        .inject_mask(read_inject[lane] ? inject_bits[CODE_W-1:0] : '0),
        .data       (read_entry[lane]),
        .single     (read_single[lane]),
        .double     (read_double[lane])
    );

    assign fetched[lane] = fetch_virgin[lane] ? fetch_label[lane] :
        {read_entry[lane], fetch_list[lane]};
  end

  assign check_count = 2'(check_valid[0]) + 2'(check_valid[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid  <= '0;
      fetch_virgin <= '0;
      fetch_label  <= '0;
      fetch_list   <= '0;
      check_valid  <= '0;
      check_label  <= '0;
      buf_head     <= '0;
      buf_tail     <= '0;
      buf_count    <= '0;
    end else begin
      for (int lane = 0; lane < FETCH; lane++) begin
        fetch_valid[lane]  <= refill[lane];
        fetch_virgin[lane] <= stored[pick[lane]] == '0;
        fetch_label[lane]  <= {virgin_next[pick[lane]][ENTRY_W-1:0], pick[lane]};
        fetch_list[lane]   <= pick[lane];
      end
      // Kept labels move to the low lanes, so the buffer fills in order
      check_valid <= '0;
      if (fetch_keep[0]) begin
        check_valid[0] <= 1'b1;
        check_label[0] <= fetched[0];
        if (fetch_keep[1]) begin
          check_valid[1] <= 1'b1;
          check_label[1] <= fetched[1];
        end
      end else if (fetch_keep[1]) begin
        check_valid[0] <= 1'b1;
        check_label[0] <= fetched[1];
      end
      buf_tail  <= buf_tail + BUF_PTR_W'(check_count);
      buf_head  <= buf_head + BUF_PTR_W'(alloc_take);
      buf_count <= buf_count + BUF_CNT_W'(check_count) - BUF_CNT_W'(alloc_take);
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid[0]) buf_label[buf_tail] <= check_label[0];
    if (check_valid[1]) buf_label[buf_tail+BUF_PTR_W'(1)] <= check_label[1];
  end

  // The table's buffer register feeds the labeler directly
  assign alloc_count = buf_count;
  for (genvar index = 0; index < 4; index++) begin : g_offer
    assign alloc_label[index] = buf_label[buf_head+BUF_PTR_W'(index)];
  end

  // Nothing left in any list, in flight or in the buffer
  assign alloc_dry = (nonempty == '0) && (fetch_valid == '0) && (check_valid == '0) &&
      (buf_count == '0);

endmodule
