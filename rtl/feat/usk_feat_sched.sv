// =============================================================================
// usk_feat_sched.sv : per-bank queues and two-lane issue
// =============================================================================

module usk_feat_sched
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic     [LANES_UPD-1:0]                    push_valid,
    input  usk_fop_t [LANES_UPD-1:0]                    push_op,
    output logic     [    BANKS-1:0][QUEUE_COUNT_W-1:0] queue_count,
    output logic                                        queues_empty,
    input  logic     [    BANKS-1:0]                    bank_write_next,
    input  logic     [   VALUES-1:0]                    value_alloc,
    input  logic     [   VALUES-1:0]                    value_filling,
    input  logic                                        hot_valid_next,
    output logic     [    BANKS-1:0]                    bank_rd_en,
    output logic     [    BANKS-1:0][  BANK_ADDR_W-1:0] bank_rd_addr,
    output logic     [LANES_UPD-1:0]                    issue_valid,
    output logic     [LANES_UPD-1:0]                    issue_read,
    output logic     [LANES_UPD-1:0][       BANK_W-1:0] issue_bank,
    output logic     [LANES_UPD-1:0][  SOURCES_FWD-1:0] issue_select,
    output logic     [LANES_UPD-1:0][      LABEL_W-1:0] issue_label,
    output usk_fop_t [LANES_UPD-1:0]                    issued_op
);

  // Queue pointers wrap by overflow
  if ((QUEUE_DEPTH & (QUEUE_DEPTH - 1)) != 0) begin : g_depth_check
    $error("QUEUE_DEPTH must be a power of two");
  end

  // ===========================================================================
  // Bank queues
  // ===========================================================================
  // Two operations of one bank can arrive together, lane 0 first. The control
  // word of each head is kept in its own register, so the pick never waits
  // for the entry array.
  usk_fop_t     [BANKS-1:0][QUEUE_DEPTH-1:0] entries;
  logic         [BANKS-1:0][QUEUE_PTR_W-1:0] read_ptr;
  logic         [BANKS-1:0]                  pop;
  usk_fop_ctl_t [BANKS-1:0]                  head;
  logic         [BANKS-1:0]                  first_bank_here;
  logic         [BANKS-1:0]                  first_here;
  logic         [BANKS-1:0]                  second_here;
  logic         [BANKS-1:0]                  take_next;
  logic         [BANKS-1:0]                  take_arrival;

  for (genvar b = 0; b < BANKS; b++) begin : g_queue
    logic [            1:0] arrivals;
    logic [QUEUE_PTR_W-1:0] write_ptr;

    assign first_bank_here[b] = push_op[0].ctl.label[BANK_W-1:0] == BANK_W'(b);
    assign first_here[b]      = push_valid[0] && first_bank_here[b];
    assign second_here[b]     = push_valid[1] && push_op[1].ctl.label[BANK_W-1:0] == BANK_W'(b);
    assign arrivals           = 2'(first_here[b]) + 2'(second_here[b]);
    assign write_ptr          = read_ptr[b] + QUEUE_PTR_W'(queue_count[b]);
    assign take_next[b]       = pop[b] && queue_count[b] > QUEUE_COUNT_W'(1);
    assign take_arrival[b]    = !take_next[b] && (pop[b] || queue_count[b] == '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_ptr[b]    <= '0;
        queue_count[b] <= '0;
      end else begin
        read_ptr[b]    <= read_ptr[b] + QUEUE_PTR_W'(pop[b]);
        queue_count[b] <= queue_count[b] + QUEUE_COUNT_W'(arrivals) - QUEUE_COUNT_W'(pop[b]);
      end
    end

    // Both free places behind the tail are written in every cycle, and only
    // the count makes an arrival part of the queue, so the late valid flags
    // from dispatch select no data and enable no write. Lane 1 is pushed
    // only together with lane 0, so lane 0's bank decides which lands first.
    always_ff @(posedge clk) begin
      if (queue_count[b] < QUEUE_COUNT_W'(QUEUE_DEPTH)) begin
        entries[b][write_ptr] <= first_bank_here[b] ? push_op[0] : push_op[1];
      end
      if (queue_count[b] < QUEUE_COUNT_W'(QUEUE_DEPTH - 1)) begin
        entries[b][write_ptr+QUEUE_PTR_W'(1)] <= push_op[1];
      end
    end
  end

  always_comb begin
    queues_empty = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      if (queue_count[b] != '0) queues_empty = 1'b0;
    end
  end

  // ===========================================================================
  // Recent writes of each bank
  // ===========================================================================
  // Entry d holds the label a bank issued d cycles ago if that operation
  // writes, and its lane. A label found there takes the record from the lanes
  // (the youngest such write), and one not found reads its bank.
  typedef struct packed {
    logic               writes;
    logic [LABEL_W-1:0] label;
    logic               lane;
  } usk_recent_t;

  typedef logic [WRITE_DELAY:1] usk_match_t;

  usk_recent_t [BANKS-1:0][  WRITE_DELAY:1] recent;
  logic        [BANKS-1:0]                  issued_last;
  logic        [BANKS-1:0]                  lane_last;
  usk_match_t  [BANKS-1:0]                  match;
  logic        [BANKS-1:0]                  uses_old;
  logic        [BANKS-1:0]                  in_flight;
  logic        [BANKS-1:0][SOURCES_FWD-1:0] select;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      uses_old[b]  = op_uses_old(head[b].kind, head[b].fresh);
      in_flight[b] = match[b] != '0;
      select[b]    = '0;
      for (int d = WRITE_DELAY; d >= 1; d--) begin
        if (match[b][d]) select[b] = fwd_source(d, 32'(recent[b][d].lane));
      end
      if (!uses_old[b]) select[b] = '0;
    end
  end

  // ===========================================================================
  // Next head and its hazards
  // ===========================================================================
  // The head of the next cycle is the present head, the entry behind it or
  // an arrival. Each is checked against the writes as they will stand then,
  // and the pick of this cycle only chooses among the results. A head is
  // ready when it reads nothing from a bank being written and, if chained,
  // its loser has reached its last read stage. A loser folded into a burst
  // sends its link to the winner's ID, so with a label image it waits until
  // the burst has that ID.
  logic [VALUES-1:0] value_ready;
  logic [VALUES-1:0] value_ready_next;
  logic [ BANKS-1:0] ready;

  assign value_ready_next = (value_ready & ~value_alloc) | value_filling;

  // Matches against the writes that will be two or more cycles old
  function automatic usk_match_t older_match(input usk_recent_t [WRITE_DELAY:1] writes,
                                             input logic [LABEL_W-1:0] label);
    usk_match_t found;
    found = '0;
    for (int d = 2; d <= WRITE_DELAY; d++) begin
      found[d] = writes[d-1].writes && writes[d-1].label == label;
    end
    return found;
  endfunction

  // Only the kind, fresh, chain and value fields of the control word matter
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic head_ready(input usk_fop_ctl_t ctl, input usk_match_t found,
                                      input logic written, input logic [VALUES-1:0] filled,
                                      input logic hot);
    return !(op_uses_old(ctl.kind, ctl.fresh) && found == '0 && written) &&
        (!ctl.chain || filled[ctl.value_in]) && !(LABEL_IMAGE && ctl.kind == OP_FOLD && !hot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < BANKS; b++) begin : g_next
    usk_fop_ctl_t                 next_ctl;
    usk_match_t                   stay_match;
    usk_match_t                   next_match;
    usk_match_t   [LANES_UPD-1:0] arrival_match;
    logic                         stay_ready;
    logic                         next_ready;
    logic         [LANES_UPD-1:0] arrival_ready;
    logic                         head_writes;

    assign next_ctl    = entries[b][read_ptr[b]+QUEUE_PTR_W'(1)].ctl;
    assign head_writes = queue_count[b] != '0 && op_writes(head[b]);

    // A head that stays was not issued, so no write of its own turns one cycle old
    always_comb begin
      stay_match = older_match(recent[b], head[b].label);
      next_match = older_match(recent[b], next_ctl.label);
      next_match[1] = head_writes && head[b].label == next_ctl.label;
      stay_ready =
          head_ready(head[b], stay_match, bank_write_next[b], value_ready_next, hot_valid_next);
      next_ready =
          head_ready(next_ctl, next_match, bank_write_next[b], value_ready_next, hot_valid_next);
      for (int l = 0; l < LANES_UPD; l++) begin
        arrival_match[l] = older_match(recent[b], push_op[l].ctl.label);
        arrival_match[l][1] = head_writes && head[b].label == push_op[l].ctl.label;
        arrival_ready[l] = head_ready(push_op[l].ctl, arrival_match[l], bank_write_next[b],
                                      value_ready_next, hot_valid_next);
      end
    end

    // A head taken from the arrivals counts only if one came, and the empty
    // queue then leaves it unready
    always_ff @(posedge clk) begin
      if (take_next[b]) head[b] <= next_ctl;
      else if (take_arrival[b]) head[b] <= first_bank_here[b] ? push_op[0].ctl : push_op[1].ctl;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        match[b] <= '0;
        ready[b] <= 1'b0;
      end else begin
        if (take_next[b]) begin
          match[b] <= next_match;
          ready[b] <= next_ready;
        end else if (take_arrival[b]) begin
          match[b] <= first_bank_here[b] ? arrival_match[0] : arrival_match[1];
          ready[b] <= (first_bank_here[b] ? arrival_ready[0] : arrival_ready[1]) &&
              (first_here[b] || second_here[b]);
        end else begin
          match[b] <= stay_match;
          ready[b] <= stay_ready;
        end
      end
    end
  end

  // ===========================================================================
  // Issue of two banks a cycle
  // ===========================================================================
  // Two closes may go together, as the done queue takes two entries a
  // cycle. At most two links go, either those of one plain merge or one each
  // of two folded losers, so the link queue takes one entry.
  logic [ BANKS-1:0] needs_read;
  logic [ BANKS-1:0] links;
  logic [ BANKS-1:0] plain_links;
  logic [BANK_W-1:0] rotate;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      needs_read[b]  = uses_old[b] && !in_flight[b];
      links[b]       = LABEL_IMAGE && op_links(head[b]);
      plain_links[b] = links[b] && head[b].kind != OP_FOLD;
    end
  end

  // Round robin from the bank after the last first pick, among the banks
  // holding at least half a queue if there are two such, so that a queue
  // rarely fills and holds dispatch
  logic [BANKS-1:0] crowded;
  logic [BANKS-1:0] candidate;

  always_comb begin
    int unsigned crowded_count;
    crowded_count = 0;
    for (int b = 0; b < BANKS; b++) begin
      crowded[b] = ready[b] && queue_count[b] >= QUEUE_COUNT_W'(QUEUE_DEPTH / 2);
      crowded_count += 32'(crowded[b]);
    end
    candidate = (crowded_count >= 2) ? crowded : ready;
  end

  // The first pick is the first candidate in round-robin order and the second
  // the last one, so both are found at once. The second is taken from the
  // candidates that do not clash with the first's links, for each of the
  // three kinds the first can be, and chosen when the first is known.
  logic [BANKS-1:0]            from_rotate;
  logic [BANKS-1:0]            first_pick;
  logic [      2:0][BANKS-1:0] second_kind;
  logic [BANKS-1:0]            second_pick;
  logic                        first_found;
  logic [      1:0]            first_link;

  function automatic logic [BANKS-1:0] lowest(input logic [BANKS-1:0] set);
    return set & (~set + BANKS'(1));
  endfunction

  function automatic logic [BANKS-1:0] highest(input logic [BANKS-1:0] set);
    logic [BANKS-1:0] pick;
    logic             found;
    pick  = '0;
    found = 1'b0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (set[b] && !found) begin
        pick[b] = 1'b1;
        found   = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic logic [BANKS-1:0] last_in_turn(input logic [BANKS-1:0] set,
                                                    input logic [BANKS-1:0] upper);
    return (set & ~upper) != '0 ? highest(set & ~upper) : highest(set);
  endfunction

  // Link kinds of the first: none, a folded loser's single link, or a
  // plain merge's
  always_comb begin
    logic [BANKS-1:0] upper;
    logic [BANKS-1:0] allowed;
    for (int b = 0; b < BANKS; b++) from_rotate[b] = BANK_W'(b) >= rotate;
    upper      = candidate & from_rotate;
    first_pick = upper != '0 ? lowest(upper) : lowest(candidate);
    for (int k = 0; k < 3; k++) begin
      allowed = candidate;
      if (k == 1) allowed = allowed & ~plain_links;
      if (k == 2) allowed = allowed & ~links;
      second_kind[k] = last_in_turn(allowed, from_rotate);
    end
    first_found   = candidate != '0;
    first_link[0] = (first_pick & links & ~plain_links) != '0;
    first_link[1] = (first_pick & plain_links) != '0;
    case (first_link)
      2'b01:   second_pick = second_kind[1];
      2'b10:   second_pick = second_kind[2];
      default: second_pick = second_kind[0];
    endcase
    second_pick = second_pick & ~first_pick;
  end

  // A bank that issued last cycle keeps its lane, so an update right behind
  // one of the same label meets it in that lane
  logic                            first_lane;
  logic [LANES_UPD-1:0][BANKS-1:0] lane_pick;
  logic [   BANK_W-1:0]            first_bank;

  always_comb begin
    if ((first_pick & issued_last) != '0) first_lane = (first_pick & lane_last) != '0;
    else first_lane = (second_pick & issued_last & ~lane_last) != '0;
    lane_pick[0] = first_lane ? second_pick : first_pick;
    lane_pick[1] = first_lane ? first_pick : second_pick;
  end

  assign pop = first_pick | second_pick;

  always_comb begin
    first_bank = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (first_pick[b]) first_bank = BANK_W'(b);
    end
  end

  always_comb begin
    for (int l = 0; l < LANES_UPD; l++) begin
      issue_valid[l]  = lane_pick[l] != '0;
      issue_read[l]   = (lane_pick[l] & needs_read) != '0;
      issue_bank[l]   = '0;
      issue_select[l] = '0;
      issue_label[l]  = '0;
      for (int b = 0; b < BANKS; b++) begin
        issue_bank[l]   = issue_bank[l] | (lane_pick[l][b] ? BANK_W'(b) : '0);
        issue_select[l] = issue_select[l] | (lane_pick[l][b] ? select[b] : '0);
        issue_label[l]  = issue_label[l] | (lane_pick[l][b] ? head[b].label : '0);
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_rd_en[b]   = pop[b] && needs_read[b];
      bank_rd_addr[b] = head[b].label[LABEL_W-1:BANK_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate      <= '0;
      issued_last <= '0;
      lane_last   <= '0;
      recent      <= '0;
    end else begin
      if (first_found) rotate <= first_bank + BANK_W'(1);
      issued_last <= pop;
      for (int b = 0; b < BANKS; b++) begin
        if (lane_pick[0][b]) lane_last[b] <= 1'b0;
        if (lane_pick[1][b]) lane_last[b] <= 1'b1;
        for (int d = WRITE_DELAY; d > 1; d--) recent[b][d] <= recent[b][d-1];
        recent[b][1].writes <= pop[b] && op_writes(head[b]);
        recent[b][1].label  <= head[b].label;
        recent[b][1].lane   <= lane_pick[1][b];
      end
    end
  end

  // ===========================================================================
  // Operations issued in the cycle before
  // ===========================================================================
  // An issued entry is read from its queue one cycle later, just behind the
  // read pointer that its pop moved on. Its place can be written again only
  // at the end of that cycle, because dispatch never fills a queue past its
  // depth.
  logic     [LANES_UPD-1:0][BANKS-1:0] issued_pick;
  usk_fop_t [    BANKS-1:0]            popped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_pick <= '0;
    end else begin
      issued_pick <= lane_pick;
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) popped[b] = entries[b][read_ptr[b]-QUEUE_PTR_W'(1)];
    for (int l = 0; l < LANES_UPD; l++) begin
      issued_op[l] = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (issued_pick[l][b]) issued_op[l] = issued_op[l] | popped[b];
      end
    end
  end

  // ===========================================================================
  // Value registers ready for a chained operation
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_ready <= '0;
    end else begin
      value_ready <= value_ready_next;
    end
  end

endmodule
