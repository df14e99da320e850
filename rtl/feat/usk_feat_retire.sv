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

  // The two done banks hold every credit between them
  if (DONE_DEPTH % 2 != 0 || DONE_LANES != 2) begin : g_done_check
    $error("the done queue needs an even DONE_DEPTH and two lanes");
  end

  // ===========================================================================
  // Run retirement
  // ===========================================================================
  // Runs leave in operation order, two a cycle, once their ID is known. A
  // progress mark or frame end is known when it is placed. The pair offered on the port is
  // held in registers until taken, and the next pair moves into them as it
  // is taken. A run folded into a burst takes the winner's ID, at once if
  // the burst has it, or else when the burst's capture brings it back.
  usk_limg_run_t [ROB_DEPTH-1:0] rob;
  logic          [ROB_DEPTH-1:0] filled;
  logic          [ROB_DEPTH-1:0] wait_hot;
  logic          [    ROB_W-1:0] rob_head;
  logic          [      ROB_W:0] rob_used;
  logic          [LANES_UPD-1:0] ready_pair;
  logic          [LANES_UPD-1:0] offer_valid;
  usk_limg_run_t [LANES_UPD-1:0] offer;
  logic                          offer_load;
  logic          [      ROB_W:0] allocated;
  logic          [      ROB_W:0] retired;
  logic                          hot_now;
  logic          [    PID_W-1:0] hot_now_pid;

  always_comb begin
    ready_pair[0] = rob_used != '0 && filled[rob_head];
    ready_pair[1] = ready_pair[0] && rob_used > (ROB_W + 1)'(1) && filled[rob_head+ROB_W'(1)];
  end

  assign offer_load  = offer_valid == '0 || limg.run_ready;
  assign allocated   = (ROB_W + 1)'(rob_alloc);
  assign retired     = offer_load ? (ROB_W + 1)'(ready_pair[0]) + (ROB_W + 1)'(ready_pair[1]) : '0;
  assign rob_free    = (ROB_W + 1)'(ROB_DEPTH) - rob_used;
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
      if (offer_load && ready_pair[l]) filled_next[rob_head+ROB_W'(l)] = 1'b0;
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
      rob_head    <= '0;
      rob_tail    <= '0;
      rob_used    <= '0;
      offer_valid <= '0;
      filled      <= '0;
      wait_hot    <= '0;
    end else begin
      rob_head <= rob_head + ROB_W'(retired);
      rob_tail <= rob_tail + ROB_W'(allocated);
      rob_used <= rob_used + allocated - retired;
      if (offer_load) offer_valid <= ready_pair;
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

  always_ff @(posedge clk) begin
    if (offer_load) begin
      offer[0] <= rob[rob_head];
      offer[1] <= rob[rob_head+ROB_W'(1)];
    end
  end

  assign limg.run_valid = offer_valid;
  assign limg.run       = offer;

  // ===========================================================================
  // Links
  // ===========================================================================
  // Dispatch holds a credit for every entry, so neither queue is ever full
  // when pushed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              link_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [LINK_COUNT_W-1:0] link_count;
  logic                              link_out_valid;
  usk_link_pair_t                    link_out;
  logic                              link_waiting;

  usk_fifo #(
      .WIDTH($bits(usk_link_pair_t)),
      .DEPTH(LINK_DEPTH)
  ) u_link_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (link_push),
      .in_ready (link_push_ready),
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
  // Done output pair
  // ===========================================================================
  // done.valid and done.data come straight from the port pair. A pair is
  // formed from the sources only while the staging pair is empty, so the
  // banks never wait on done.ready, an input with half the period. The pair
  // formed goes straight to the port pair when that is empty or taken in the
  // same cycle, and waits in the staging pair otherwise. A pair is first
  // offered only with the link queue empty, because every link must reach
  // the label image before the dones behind it. A frame end takes lane 0
  // alone.
  usk_done_store_t [DONE_LANES-1:0] pushed;
  logic            [DONE_LANES-1:0] heads;
  logic            [DONE_POP_W-1:0] arrivals;
  logic            [DONE_POP_W-1:0] head_count;
  logic                             stored_seen;
  logic            [DONE_POP_W-1:0] source_count;
  usk_done_store_t [DONE_LANES-1:0] source;
  logic            [DONE_LANES-1:0] source_end;
  logic            [DONE_LANES-1:0] form;
  logic            [DONE_LANES-1:0] stage_full;
  usk_done_store_t [DONE_LANES-1:0] stage;
  logic            [DONE_LANES-1:0] out_full;
  logic            [DONE_LANES-1:0] out_valid;
  usk_done_store_t [DONE_LANES-1:0] out;
  logic                             staged;
  logic                             taken;
  logic                             out_free;
  logic            [DONE_POP_W-1:0] moved;
  logic            [DONE_POP_W-1:0] heads_moved;
  logic            [DONE_POP_W-1:0] arrivals_moved;
  logic            [DONE_POP_W-1:0] arrivals_kept;
  logic            [DONE_LANES-1:0] out_full_next;
  logic            [DONE_LANES-1:0] stage_full_next;
  logic                             offer_next;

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
  assign staged = stage_full != '0;

  always_comb begin
    form = '0;
    if (!staged) begin
      form[0] = source_count != '0;
      form[1] = source_count == 2'd2 && !source_end[0] && !source_end[1];
    end
    moved          = 2'(form[0]) + 2'(form[1]);
    heads_moved    = head_count < moved ? head_count : moved;
    arrivals_moved = moved - heads_moved;
    arrivals_kept  = arrivals - arrivals_moved;
  end

  // Port pair and staging pair
  assign taken    = out_valid[0] && done.ready;
  assign out_free = !out_full[0] || taken;

  always_comb begin
    if (out_free) begin
      out_full_next   = staged ? stage_full : form;
      stage_full_next = '0;
    end else begin
      out_full_next   = out_full;
      stage_full_next = stage_full | form;
    end
    offer_next = out_full_next[0] && ((out_valid[0] && !taken) || !link_waiting);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_full   <= '0;
      out_valid  <= '0;
      stage_full <= '0;
    end else begin
      out_full   <= out_full_next;
      out_valid  <= out_full_next & {DONE_LANES{offer_next}};
      stage_full <= stage_full_next;
    end
  end

  // The staging pair loads whenever it is empty, and only its flags say
  // whether it holds the pair
  always_ff @(posedge clk) begin
    if (out_free) out <= staged ? stage : source;
    if (!staged) stage <= source;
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

  assign done.valid = out_valid;
  assign done_pop   = taken ? 2'(out_valid[0]) + 2'(out_valid[1]) : '0;

  for (genvar l = 0; l < DONE_LANES; l++) begin : g_done
    assign done.data[l] = done_load(out[l]);
  end

endmodule
