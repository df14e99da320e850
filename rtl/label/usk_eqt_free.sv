// =============================================================================
// usk_eqt_free.sv : eight free label lists with LFSR choice
// =============================================================================

module usk_eqt_free
  import usk_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // Labels merged away, released by the flatten sequencer (never held back)
    input  logic               merged_valid,
    input  logic [LABEL_W-1:0] merged_label,
    // Completed roots returned by the filter
    input  logic               done_valid,
    output logic               done_ready,
    input  logic [LABEL_W-1:0] done_label,
    // Allocation
    output logic               alloc_valid,
    output logic [LABEL_W-1:0] alloc_label,
    input  logic               alloc_take,
    // Error injection on the next list read, and decoder events
    input  logic               inject_pending,
    // Only the codeword's low bits can be flipped
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       63:0] inject_bits,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               inject_taken,
    output logic               list_corr,
    output logic               list_uncorr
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
  localparam int unsigned BUF_DEPTH = 4;
  localparam int unsigned BUF_PTR_W = 2;
  localparam int unsigned BUF_CNT_W = 3;
  localparam int unsigned LFSR_W = 16;

  // ===========================================================================
  // List state
  // ===========================================================================
  // Labels never handed out since reset are counted rather than stored, so no
  // loop fills the lists after reset. List 0 skips label 0. Returned labels
  // are handed out first.
  logic [     LISTS-1:0][  CNT_W-1:0] virgin_next;
  logic [     LISTS-1:0][  PTR_W-1:0] head;
  logic [     LISTS-1:0][  PTR_W-1:0] tail;
  logic [     LISTS-1:0][  CNT_W-1:0] stored;
  logic [     LISTS-1:0]              nonempty;

  logic [     LISTS-1:0]              push;
  logic [     LISTS-1:0][ENTRY_W-1:0] push_entry;
  logic [     LISTS-1:0]              pop;

  // Only the low bits steer the choice; the register is wider for a long period
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    LFSR_W-1:0]              lfsr_value;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LIST_SEL_W-1:0]              pick_next;
  logic                               pick_next_found;
  logic [LIST_SEL_W-1:0]              pick;
  logic                               pick_found;
  logic                               refill;

  logic [ BUF_CNT_W-1:0]              buf_count;
  logic                               fetch_valid;
  logic                               fetch_virgin;
  logic [   LABEL_W-1:0]              fetch_label;
  logic [LIST_SEL_W-1:0]              fetch_list;
  logic [     LISTS-1:0][ CODE_W-1:0] list_rdata;
  logic [     LISTS-1:0][ CODE_W-1:0] push_code;
  logic [   ENTRY_W-1:0]              read_entry;
  logic                               read_single;
  logic                               read_double;
  logic                               read_live;
  logic                               fetch_keep;
  logic                               check_valid;
  logic [   LABEL_W-1:0]              check_label;

  for (genvar list = 0; list < LISTS; list++) begin : g_list
    assign nonempty[list] = (virgin_next[list] < CNT_W'(LIST_DEPTH)) || (stored[list] != '0);
  end

  // ===========================================================================
  // Push arbitration
  // ===========================================================================
  // A returned root waits only when a merged label goes to the same list in
  // the same cycle, because each list has one write port.
  assign done_ready = !(merged_valid && (merged_label[LIST_SEL_W-1:0] ==
                                         done_label[LIST_SEL_W-1:0]));

  always_comb begin
    push       = '0;
    push_entry = '0;
    if (merged_valid) begin
      push[merged_label[LIST_SEL_W-1:0]]       = 1'b1;
      push_entry[merged_label[LIST_SEL_W-1:0]] = merged_label[LABEL_W-1:LIST_SEL_W];
    end
    if (done_valid && done_ready) begin
      push[done_label[LIST_SEL_W-1:0]]       = 1'b1;
      push_entry[done_label[LIST_SEL_W-1:0]] = done_label[LABEL_W-1:LIST_SEL_W];
    end
  end

  // ===========================================================================
  // List choice
  // ===========================================================================
  usk_lfsr #(
      .WIDTH(LFSR_W),
      .SEED (16'hACE1)
  ) u_lfsr (
      .clk  (clk),
      .rst_n(rst_n),
      .step (1'b1),
      .value(lfsr_value)
  );

  // First non-empty list at or after the LFSR's pick. The choice is
  // registered, and a list emptied meanwhile skips its turn.
  always_comb begin
    logic [LIST_SEL_W-1:0] candidate;
    pick_next       = '0;
    pick_next_found = 1'b0;
    for (int offset = LISTS - 1; offset >= 0; offset--) begin
      candidate = lfsr_value[LIST_SEL_W-1:0] + LIST_SEL_W'(offset);
      if (nonempty[candidate]) begin
        pick_next       = candidate;
        pick_next_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick       <= '0;
      pick_found <= 1'b0;
    end else begin
      pick       <= pick_next;
      pick_found <= pick_next_found;
    end
  end

  assign refill = pick_found && nonempty[pick] &&
      ((buf_count + BUF_CNT_W'(fetch_valid) + BUF_CNT_W'(check_valid)) < BUF_CNT_W'(BUF_DEPTH));

  always_comb begin
    pop = '0;
    if (refill && (stored[pick] != '0)) pop[pick] = 1'b1;
  end

  // ===========================================================================
  // List memories and pointers
  // ===========================================================================
  for (genvar list = 0; list < LISTS; list++) begin : g_mem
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

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        virgin_next[list] <= (list == 0) ? CNT_W'(1) : '0;
        head[list]        <= '0;
        tail[list]        <= '0;
        stored[list]      <= '0;
      end else begin
        if (refill && (pick == LIST_SEL_W'(list)) && (stored[list] == '0)) begin
          virgin_next[list] <= virgin_next[list] + CNT_W'(1);
        end
        if (pop[list]) head[list] <= head[list] + PTR_W'(1);
        if (push[list]) tail[list] <= tail[list] + PTR_W'(1);
        stored[list] <= stored[list] + CNT_W'(push[list]) - CNT_W'(pop[list]);
      end
    end
  end

  // ===========================================================================
  // Allocation buffer
  // ===========================================================================
  logic [BUF_DEPTH-1:0][LABEL_W-1:0] buf_label;
  logic [BUF_PTR_W-1:0]              buf_head;
  logic [BUF_PTR_W-1:0]              buf_tail;
  logic [  LABEL_W-1:0]              fetched;

  // A stored label with a double-bit error is dropped, so it is never handed
  // out twice. The decoded label is registered before it enters the buffer.
  assign read_live    = fetch_valid && !fetch_virgin;
  assign inject_taken = inject_pending && read_live;
  assign fetch_keep   = fetch_valid && !(read_live && read_double);
  assign list_corr    = read_live && read_single;
  assign list_uncorr  = read_live && read_double;

  usk_secded_dec #(
      .DATA_W(ENTRY_W)
  ) u_dec (
      .code       (list_rdata[fetch_list]),
      .inject_mask(inject_taken ? inject_bits[CODE_W-1:0] : '0),
      .data       (read_entry),
      .single     (read_single),
      .double     (read_double)
  );

  assign fetched = fetch_virgin ? fetch_label : {read_entry, fetch_list};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid  <= 1'b0;
      fetch_virgin <= 1'b0;
      fetch_label  <= '0;
      fetch_list   <= '0;
      check_valid  <= 1'b0;
      check_label  <= '0;
      buf_head     <= '0;
      buf_tail     <= '0;
      buf_count    <= '0;
    end else begin
      fetch_valid  <= refill;
      fetch_virgin <= stored[pick] == '0;
      fetch_label  <= {virgin_next[pick][ENTRY_W-1:0], pick};
      fetch_list   <= pick;
      check_valid  <= fetch_keep;
      check_label  <= fetched;
      if (check_valid) buf_tail <= buf_tail + BUF_PTR_W'(1);
      if (alloc_take && alloc_valid) buf_head <= buf_head + BUF_PTR_W'(1);
      buf_count <= buf_count + BUF_CNT_W'(check_valid) - BUF_CNT_W'(alloc_take && alloc_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid) buf_label[buf_tail] <= check_label;
  end

  assign alloc_valid = buf_count != '0;
  assign alloc_label = buf_label[buf_head];

endmodule
