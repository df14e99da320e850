// =============================================================================
// usk_feat_retire.sv : in-order label image runs, links and dones
// =============================================================================

module usk_feat_retire
  import usk_pkg::*;
  import usk_feat_pkg::*;
#(
    parameter int unsigned DONE_DEPTH = 8,
    parameter int unsigned LINK_DEPTH = 8
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic             [ROB_ALLOC_W-1:0]            rob_alloc,
    // The count comes as rob_alloc, which is zero unless the transfer is taken
    /* verilator lint_off UNUSEDSIGNAL */
    input  usk_rob_list_t                                 rob_list,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          rob_open,
    input  logic                                          hot_valid,
    input  logic             [      PID_W-1:0]            hot_pid,
    input  logic                                          capture_valid,
    input  logic             [      PID_W-1:0]            capture_pid,
    output logic             [      ROB_W-1:0]            rob_tail,
    output logic             [        ROB_W:0]            rob_free,
    input  logic             [  LANES_UPD-1:0]            rob_fill,
    input  logic             [  LANES_UPD-1:0]            rob_fill_pair,
    input  logic             [  LANES_UPD-1:0][ROB_W-1:0] rob_fill_index,
    input  logic             [  LANES_UPD-1:0][PID_W-1:0] rob_fill_pid,
    input  logic             [ DONE_LANES-1:0]            done_push,
    input  usk_done_t        [ DONE_LANES-1:0]            done_entry,
    output logic             [ DONE_POP_W-1:0]            done_pop,
    input  logic                                          link_push,
    input  usk_link_pair_t                                link_entry,
    output logic                                          link_pop,
    output logic                                          link_pending,
           usk_done_if.src                                done,
           usk_limg_if.store                              limg
);

  localparam int unsigned HALF_DEPTH = DONE_DEPTH / 2;
  localparam int unsigned BANK_COUNT_W = $clog2(HALF_DEPTH + 1);
  localparam int unsigned LINK_COUNT_W = $clog2(LINK_DEPTH + 1);
  localparam int unsigned PAIRS = 2;

  // The two done banks hold every credit between them
  if (DONE_DEPTH % 2 != 0 || DONE_LANES != 2) begin : g_done_check
    $error("the done queue needs an even DONE_DEPTH and two lanes");
  end

  // ===========================================================================
  // Run retirement
  // ===========================================================================
  // Runs leave in operation order, two a cycle, once their ID is known. A
  // progress mark or frame end is known when it is placed. A run folded into
  // a burst takes the winner's ID, at once if the burst has it, or else when
  // the burst's capture brings it back.
  usk_limg_run_t [ROB_DEPTH-1:0] rob;
  logic          [ROB_DEPTH-1:0] filled;
  logic          [ROB_DEPTH-1:0] wait_hot;
  logic          [    ROB_W-1:0] rob_head;
  logic          [      ROB_W:0] rob_used;
  logic          [LANES_UPD-1:0] ready_pair;
  logic          [LANES_UPD-1:0] run_leave;
  logic          [      ROB_W:0] allocated;
  logic          [      ROB_W:0] retired;
  logic                          hot_now;
  logic          [    PID_W-1:0] hot_now_pid;

  always_comb begin
    ready_pair[0] = rob_used != '0 && filled[rob_head];
    ready_pair[1] = ready_pair[0] && rob_used > (ROB_W + 1)'(1) && filled[rob_head+ROB_W'(1)];
  end

  assign allocated   = (ROB_W + 1)'(rob_alloc);
  assign retired     = (ROB_W + 1)'(run_leave[0]) + (ROB_W + 1)'(run_leave[1]);
  assign hot_now     = capture_valid || (hot_valid && !rob_open);
  assign hot_now_pid = capture_valid ? capture_pid : hot_pid;

  logic [ROB_DEPTH-1:0] filled_next;
  logic [ROB_DEPTH-1:0] wait_hot_next;

  always_comb begin
    filled_next   = filled;
    wait_hot_next = wait_hot;
    if (capture_valid) begin
      filled_next   = filled | wait_hot;
      wait_hot_next = '0;
    end
    for (int l = 0; l < LANES_UPD; l++) begin
      if (run_leave[l]) filled_next[rob_head+ROB_W'(l)] = 1'b0;
    end
    for (int l = 0; l < LANES_UPD; l++) begin
      if (rob_fill[l]) filled_next[rob_fill_index[l]] = 1'b1;
      if (rob_fill_pair[l]) filled_next[rob_fill_index[l]+ROB_W'(1)] = 1'b1;
    end
    for (int i = 0; i < ROB_ALLOC; i++) begin
      if (ROB_ALLOC_W'(i) < rob_alloc) begin
        filled_next[rob_tail+ROB_W'(i)] = rob_list.entry[i].frame_end ||
            rob_list.entry[i].mark || (rob_list.hot[i] && hot_now);
        wait_hot_next[rob_tail+ROB_W'(i)] = rob_list.hot[i] && !hot_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rob_head <= '0;
      rob_tail <= '0;
      rob_used <= '0;
      filled   <= '0;
      wait_hot <= '0;
    end else begin
      rob_head <= rob_head + ROB_W'(retired);
      rob_tail <= rob_tail + ROB_W'(allocated);
      rob_used <= rob_used + allocated - retired;
      filled   <= filled_next;
      wait_hot <= wait_hot_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ROB_ALLOC; i++) begin
      if (ROB_ALLOC_W'(i) < rob_alloc) begin
        rob[rob_tail+ROB_W'(i)]     <= rob_list.entry[i];
        rob[rob_tail+ROB_W'(i)].pid <= rob_list.hot[i] ? hot_now_pid : '0;
      end
    end
    for (int l = 0; l < LANES_UPD; l++) begin
      if (rob_fill[l]) rob[rob_fill_index[l]].pid <= rob_fill_pid[l];
      if (rob_fill_pair[l]) rob[rob_fill_index[l]+ROB_W'(1)].pid <= rob_fill_pid[l];
    end
    if (capture_valid) begin
      for (int e = 0; e < ROB_DEPTH; e++) begin
        if (wait_hot[e]) rob[e].pid <= capture_pid;
      end
    end
  end

  // ===========================================================================
  // Run output pairs
  // ===========================================================================
  // Two pair registers form a queue of two, and the port shows the one at the
  // read pointer. Runs leave the buffer into an empty pair register, or into
  // lane 1 of a half-full pair behind the read pointer, so a waiting pair
  // fills up as runs become known. run_ready moves just the read pointer and
  // the full flags, because it is an input with half the period and cannot
  // also reach the load enables of the pairs and the buffer's head.
  usk_limg_run_t [PAIRS-1:0][LANES_UPD-1:0] run_pair;
  logic          [PAIRS-1:0][LANES_UPD-1:0] run_full;
  logic          [PAIRS-1:0][LANES_UPD-1:0] run_full_next;
  logic                                     run_read;
  logic                                     run_write;
  logic                                     run_room;
  logic                                     run_top;
  logic                                     run_taken;
  logic          [      1:0]                run_behind;

  assign run_write = run_read ^ run_full[run_read][0];
  assign run_room  = !run_full[run_write][0];
  assign run_top   = run_full[run_write][0] && !run_full[run_write][1];
  assign run_taken = run_full[run_read][0] && limg.run_ready;

  always_comb begin
    run_leave[0]  = (run_room || run_top) && ready_pair[0];
    run_leave[1]  = run_room && ready_pair[1];
    run_full_next = run_full;
    if (run_room) run_full_next[run_write] = ready_pair;
    if (run_top && ready_pair[0]) run_full_next[run_write][1] = 1'b1;
    if (run_taken) run_full_next[run_read] = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_full <= '0;
      run_read <= 1'b0;
    end else begin
      run_full <= run_full_next;
      run_read <= run_read ^ run_taken;
    end
  end

  // Every empty lane loads each cycle, and only its flag says whether it
  // holds a run. Lane 1 behind a full lane 0 takes the head.
  always_ff @(posedge clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      if (!run_full[p][0]) run_pair[p][0] <= rob[rob_head];
      if (!run_full[p][1]) begin
        run_pair[p][1] <= run_full[p][0] ? rob[rob_head] : rob[rob_head+ROB_W'(1)];
      end
    end
  end

  // Runs in the pair behind the read pointer still count as buffer entries,
  // so the room that dispatch sees does not depend on how early that pair
  // was filled
  assign run_behind     = 2'(run_full[!run_read][0]) + 2'(run_full[!run_read][1]);
  assign rob_free       = (ROB_W + 1)'(ROB_DEPTH) - rob_used - (ROB_W + 1)'(run_behind);

  assign limg.run_valid = run_full[run_read];
  assign limg.run       = run_pair[run_read];

  // ===========================================================================
  // Links
  // ===========================================================================
  // Dispatch holds a credit for every entry, so neither queue is ever full
  // when pushed. The link queue is credited to keep link_ready, an input with
  // half the period, off its write enables.
  logic                              link_out_valid;
  usk_link_pair_t                    link_out;
  logic           [LINK_COUNT_W-1:0] link_count;
  logic                              link_waiting;
  // Only the checker reads the ready, because the credits keep room
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              link_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  usk_fifo #(
      .WIDTH   ($bits(usk_link_pair_t)),
      .DEPTH   (LINK_DEPTH),
      .CREDITED(1'b1)
  ) u_link_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (link_push),
      .in_ready (link_in_ready),
      .in_data  (link_entry),
      .out_valid(link_out_valid),
      .out_ready(limg.link_ready),
      .out_data (link_out),
      .count    (link_count)
  );

  assign limg.link_valid = link_out_valid ? link_out.valid : '0;
  assign limg.link       = link_out.entry;
  assign link_pop        = link_out_valid && limg.link_ready;
  assign link_pending    = link_out_valid;

  // Links in the queue in the next cycle
  assign link_waiting    = link_count + LINK_COUNT_W'(link_push) - LINK_COUNT_W'(link_pop) != '0;

  // ===========================================================================
  // Done banks
  // ===========================================================================
  // Dones wait in two banks that take stored entries in turn, so each bank
  // takes and gives at most one entry a cycle and the queue two. The bank
  // counts differ by at most one, so each holds half the credits.
  logic            [DONE_LANES-1:0]                   bank_in_valid;
  logic            [DONE_LANES-1:0]                   bank_in_ready;
  usk_done_store_t [DONE_LANES-1:0]                   bank_in_data;
  logic            [DONE_LANES-1:0]                   bank_out_valid;
  logic            [DONE_LANES-1:0]                   bank_out_ready;
  usk_done_store_t [DONE_LANES-1:0]                   bank_out_data;
  logic            [DONE_LANES-1:0][BANK_COUNT_W-1:0] bank_count;
  logic                                               write_bank;
  logic                                               read_bank;
  // Only the checker reads whether every push found room
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                               done_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < DONE_LANES; b++) begin : g_bank
    usk_fifo #(
        .WIDTH(DONE_STORE_W),
        .DEPTH(HALF_DEPTH)
    ) u_done_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (bank_in_valid[b]),
        .in_ready (bank_in_ready[b]),
        .in_data  (bank_in_data[b]),
        .out_valid(bank_out_valid[b]),
        .out_ready(bank_out_ready[b]),
        .out_data (bank_out_data[b]),
        .count    (bank_count[b])
    );
  end

  assign done_push_ready = (bank_in_valid & ~bank_in_ready) == '0;

  // ===========================================================================
  // Done output pairs
  // ===========================================================================
  // Two pair registers form a queue of two, and the port shows the one at the
  // read pointer. A pair is formed from the bank heads and this cycle's dones
  // while a pair register is empty, and only an empty one is loaded.
  // done.ready moves just the read pointer and the flags, because it is an
  // input with half the period and cannot also reach the enables of the pair
  // registers or the bank pops through their buffer trees. A pair is first
  // offered only with the link queue empty, because every link must reach
  // the label image before the dones behind it. A frame end takes lane 0
  // alone.
  usk_done_store_t [DONE_LANES-1:0]                 pushed;
  logic            [DONE_LANES-1:0]                 heads;
  logic            [DONE_POP_W-1:0]                 arrivals;
  logic            [DONE_POP_W-1:0]                 head_count;
  logic                                             stored_seen;
  logic            [DONE_POP_W-1:0]                 source_count;
  usk_done_store_t [DONE_LANES-1:0]                 source;
  logic            [DONE_LANES-1:0]                 source_end;
  logic            [DONE_LANES-1:0]                 form;
  usk_done_store_t [     PAIRS-1:0][DONE_LANES-1:0] pair;
  logic            [     PAIRS-1:0][DONE_LANES-1:0] pair_full;
  logic            [     PAIRS-1:0][DONE_LANES-1:0] pair_full_next;
  logic                                             pair_read;
  logic                                             pair_write;
  logic                                             pair_room;
  logic                                             offered;
  logic                                             offered_next;
  logic                                             taken;
  logic            [DONE_POP_W-1:0]                 moved;
  logic            [DONE_POP_W-1:0]                 heads_moved;
  logic            [DONE_POP_W-1:0]                 arrivals_moved;
  logic            [DONE_POP_W-1:0]                 arrivals_kept;

  always_comb begin
    for (int l = 0; l < DONE_LANES; l++) pushed[l] = done_store(done_entry[l]);
  end

  // Dones in order: the older bank head, the other bank head, then this
  // cycle's dones, which count only when every stored done is a head
  always_comb begin
    heads[0] = bank_out_valid[read_bank];
    heads[1] = heads[0] && bank_out_valid[!read_bank];
    arrivals = 2'(done_push[0]) + 2'(done_push[1]);
    stored_seen = (BANK_COUNT_W + 1)'(bank_count[0]) + (BANK_COUNT_W + 1)'(bank_count[1]) ==
        (BANK_COUNT_W + 1)'(heads[0]) + (BANK_COUNT_W + 1)'(heads[1]);
    head_count = 2'(heads[0]) + 2'(heads[1]);
    source_count = head_count;
    if (stored_seen && head_count != 2'd2) begin
      source_count = head_count + arrivals > 2'd2 ? 2'd2 : head_count + arrivals;
    end
    case ({
      heads[1], heads[0]
    })
      2'b11: begin
        source[0] = bank_out_data[read_bank];
        source[1] = bank_out_data[!read_bank];
      end
      2'b01: begin
        source[0] = bank_out_data[read_bank];
        source[1] = pushed[0];
      end
      default: begin
        source[0] = pushed[0];
        source[1] = pushed[1];
      end
    endcase
    for (int i = 0; i < DONE_LANES; i++) source_end[i] = done_load(source[i]).frame_end;
  end

  // Pair formed this cycle
  assign pair_write = pair_read ^ pair_full[pair_read][0];
  assign pair_room  = !pair_full[pair_write][0];

  always_comb begin
    form = '0;
    if (pair_room) begin
      form[0] = source_count != '0;
      form[1] = source_count == 2'd2 && !source_end[0] && !source_end[1];
    end
    moved          = 2'(form[0]) + 2'(form[1]);
    heads_moved    = head_count < moved ? head_count : moved;
    arrivals_moved = moved - heads_moved;
    arrivals_kept  = arrivals - arrivals_moved;
  end

  // Queue of two pairs
  assign taken = offered && done.ready;

  always_comb begin
    pair_full_next = pair_full;
    if (pair_room) pair_full_next[pair_write] = form;
    if (taken) pair_full_next[pair_read] = '0;
    offered_next = pair_full_next[pair_read^taken][0] && ((offered && !taken) || !link_waiting);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_full <= '0;
      pair_read <= 1'b0;
      offered   <= 1'b0;
    end else begin
      pair_full <= pair_full_next;
      pair_read <= pair_read ^ taken;
      offered   <= offered_next;
    end
  end

  // An empty pair register loads every cycle, and only its flags say whether
  // it holds a pair
  always_ff @(posedge clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      if (!pair_full[p][0]) pair[p] <= source;
    end
  end

  // Bank heads that moved leave their banks, and dones of this cycle that
  // did not move are stored in turn
  always_comb begin
    bank_out_ready = '0;
    for (int i = 0; i < DONE_LANES; i++) begin
      if (2'(i) < heads_moved) bank_out_ready[read_bank^1'(i)] = 1'b1;
    end
    bank_in_valid = '0;
    bank_in_data  = '0;
    for (int i = 0; i < DONE_LANES; i++) begin
      if (2'(i) < arrivals_kept) begin
        bank_in_valid[write_bank^1'(i)] = 1'b1;
        bank_in_data[write_bank^1'(i)]  = pushed[arrivals_moved[0]^1'(i)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_bank <= 1'b0;
      read_bank  <= 1'b0;
    end else begin
      write_bank <= write_bank ^ arrivals_kept[0];
      read_bank  <= read_bank ^ heads_moved[0];
    end
  end

  assign done.valid = pair_full[pair_read] & {DONE_LANES{offered}};
  assign done_pop   = taken ? 2'(pair_full[pair_read][0]) + 2'(pair_full[pair_read][1]) : '0;

  for (genvar l = 0; l < DONE_LANES; l++) begin : g_done
    assign done.data[l] = done_load(pair[pair_read][l]);
  end

endmodule
