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
    input  logic     [    BANKS-1:0]                    bank_write,
    input  logic     [   VALUES-1:0]                    value_alloc,
    input  logic     [   VALUES-1:0]                    value_filling,
    output logic     [    BANKS-1:0]                    bank_rd_en,
    output logic     [    BANKS-1:0][  BANK_ADDR_W-1:0] bank_rd_addr,
    output logic     [LANES_UPD-1:0]                    issue_valid,
    output usk_fop_t [LANES_UPD-1:0]                    issue_op,
    output logic     [LANES_UPD-1:0]                    issue_read,
    output logic     [LANES_UPD-1:0][       BANK_W-1:0] issue_bank,
    output logic     [LANES_UPD-1:0][  SOURCES_FWD-1:0] issue_select
);

  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);

  // Queue pointers wrap by overflow
  if ((QUEUE_DEPTH & (QUEUE_DEPTH - 1)) != 0) begin : g_depth_check
    $error("QUEUE_DEPTH must be a power of two");
  end

  // ===========================================================================
  // Bank queues
  // ===========================================================================
  // Two operations of one bank can arrive together, lane 0 first
  usk_fop_t [BANKS-1:0][QUEUE_DEPTH-1:0] entries;
  logic     [BANKS-1:0][      PTR_W-1:0] read_ptr;
  logic     [BANKS-1:0]                  pop;
  usk_fop_t [BANKS-1:0]                  head;
  logic     [BANKS-1:0]                  head_valid;

  for (genvar b = 0; b < BANKS; b++) begin : g_queue
    logic [1:0] arrivals;
    logic       first_here;
    logic       second_here;

    assign first_here  = push_valid[0] && push_op[0].ctl.label[BANK_W-1:0] == BANK_W'(b);
    assign second_here = push_valid[1] && push_op[1].ctl.label[BANK_W-1:0] == BANK_W'(b);
    assign arrivals    = 2'(first_here) + 2'(second_here);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_ptr[b]    <= '0;
        queue_count[b] <= '0;
      end else begin
        read_ptr[b]    <= read_ptr[b] + PTR_W'(pop[b]);
        queue_count[b] <= queue_count[b] + QUEUE_COUNT_W'(arrivals) - QUEUE_COUNT_W'(pop[b]);
      end
    end

    always_ff @(posedge clk) begin
      logic [PTR_W-1:0] write_ptr;
      write_ptr = read_ptr[b] + PTR_W'(queue_count[b]);
      if (first_here) entries[b][write_ptr] <= push_op[0];
      if (second_here) entries[b][write_ptr+PTR_W'(first_here)] <= push_op[1];
    end

    assign head[b]       = entries[b][read_ptr[b]];
    assign head_valid[b] = queue_count[b] != '0;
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

  usk_recent_t [BANKS-1:0][  WRITE_DELAY:1] recent;
  logic        [BANKS-1:0]                  issued_last;
  logic        [BANKS-1:0]                  lane_last;
  logic        [BANKS-1:0]                  uses_old;
  logic        [BANKS-1:0]                  in_flight;
  logic        [BANKS-1:0][SOURCES_FWD-1:0] select;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      uses_old[b]  = op_uses_old(head[b].ctl.kind, head[b].ctl.fresh);
      in_flight[b] = 1'b0;
      select[b]    = '0;
      for (int d = WRITE_DELAY; d >= 1; d--) begin
        if (recent[b][d].writes && recent[b][d].label == head[b].ctl.label) begin
          in_flight[b] = 1'b1;
          select[b]    = fwd_source(d, 32'(recent[b][d].lane));
        end
      end
      if (!uses_old[b]) select[b] = '0;
    end
  end

  // ===========================================================================
  // Issue of two banks a cycle
  // ===========================================================================
  // A bank being written cannot be read, and a chained operation waits until
  // the loser before it reaches its last read stage. At most one close and
  // one linking operation go per cycle, so each output queue takes one entry.
  logic [VALUES-1:0] value_ready;
  logic [ BANKS-1:0] needs_read;
  logic [ BANKS-1:0] eligible;
  logic [ BANKS-1:0] closes;
  logic [ BANKS-1:0] links;
  logic [ BANKS-1:0] first_pick;
  logic [ BANKS-1:0] second_pick;
  logic [BANK_W-1:0] first_bank;
  logic [BANK_W-1:0] second_bank;
  logic              first_found;
  logic              second_found;
  logic [BANK_W-1:0] rotate;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      needs_read[b] = uses_old[b] && !in_flight[b];
      eligible[b]   = head_valid[b] && !(needs_read[b] && bank_write[b]) &&
          (!head[b].ctl.chain || value_ready[head[b].ctl.value_in]);
      closes[b] = head[b].ctl.kind == OP_CLOSE;
      links[b] = LABEL_IMAGE && op_links(head[b].ctl);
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
      crowded[b] = eligible[b] && queue_count[b] >= QUEUE_COUNT_W'(QUEUE_DEPTH / 2);
      crowded_count += 32'(crowded[b]);
    end
    candidate = (crowded_count >= 2) ? crowded : eligible;
  end

  always_comb begin
    logic [BANK_W-1:0] b;
    first_pick   = '0;
    second_pick  = '0;
    first_bank   = '0;
    second_bank  = '0;
    first_found  = 1'b0;
    second_found = 1'b0;
    for (int i = 0; i < BANKS; i++) begin
      b = rotate + BANK_W'(i);
      if (candidate[b] && !first_found) begin
        first_found   = 1'b1;
        first_bank    = b;
        first_pick[b] = 1'b1;
      end
    end
    for (int i = 0; i < BANKS; i++) begin
      b = rotate + BANK_W'(i);
      if (candidate[b] && !first_pick[b] && !second_found &&
          !(closes[b] && closes[first_bank]) && !(links[b] && links[first_bank])) begin
        second_found   = 1'b1;
        second_bank    = b;
        second_pick[b] = 1'b1;
      end
    end
  end

  // A bank that issued last cycle keeps its lane, so an update right behind
  // one of the same label meets it in that lane
  logic first_lane;

  always_comb begin
    if (issued_last[first_bank]) first_lane = lane_last[first_bank];
    else if (second_found && issued_last[second_bank]) first_lane = !lane_last[second_bank];
    else first_lane = 1'b0;
  end

  assign pop = first_pick | second_pick;

  always_comb begin
    logic [BANK_W-1:0] lane_bank;
    issue_valid = '0;
    for (int l = 0; l < LANES_UPD; l++) begin
      lane_bank       = (first_lane == l[0]) ? first_bank : second_bank;
      issue_valid[l]  = (first_lane == l[0]) ? first_found : second_found;
      issue_bank[l]   = lane_bank;
      issue_op[l]     = head[lane_bank];
      issue_read[l]   = needs_read[lane_bank];
      issue_select[l] = select[lane_bank];
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_rd_en[b]   = pop[b] && needs_read[b];
      bank_rd_addr[b] = head[b].ctl.label[LABEL_W-1:BANK_W];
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
        if (first_pick[b]) lane_last[b] <= first_lane;
        if (second_pick[b]) lane_last[b] <= !first_lane;
        for (int d = WRITE_DELAY; d > 1; d--) recent[b][d] <= recent[b][d-1];
        recent[b][1].writes <= pop[b] && op_writes(head[b].ctl.kind);
        recent[b][1].label  <= head[b].ctl.label;
        recent[b][1].lane   <= first_pick[b] ? first_lane : !first_lane;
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
      value_ready <= (value_ready & ~value_alloc) | value_filling;
    end
  end

endmodule
