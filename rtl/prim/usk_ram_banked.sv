// =============================================================================
// usk_ram_banked.sv : banked two-write RAM with per-bank write queues
// =============================================================================

module usk_ram_banked #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8192,
    parameter int unsigned BANKS = 4,
    parameter int unsigned READS = 1,
    parameter int unsigned QUEUE = 8,
    parameter int unsigned SLACK = 4
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Up to two writes per clock, never to one address, lane 1 newer
    input  logic [      1:0]                    we,
    input  logic [      1:0][$clog2(DEPTH)-1:0] waddr,
    input  logic [      1:0][        WIDTH-1:0] wdata,
    output logic                                hold,
    // A port is granted unless a lower port reads the same bank
    input  logic [READS-1:0]                    re,
    input  logic [READS-1:0][$clog2(DEPTH)-1:0] raddr,
    output logic [READS-1:0]                    grant,
    output logic [READS-1:0][        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BANK_BITS = $clog2(BANKS);
  localparam int unsigned BANK_W = BANK_BITS > 0 ? BANK_BITS : 1;
  localparam int unsigned ROW_W = ADDR_W - BANK_BITS;
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned COUNT_W = $clog2(QUEUE + 1);
  localparam int unsigned SLOT_W = $clog2(QUEUE);
  localparam int unsigned HOLD_AT = QUEUE - SLACK;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [WIDTH-1:0] word_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    row_t  row;
    word_t data;
  } entry_t;

  localparam bank_t BANK_MASK = BANK_W'(BANKS - 1);

  // ===========================================================================
  // Read grants
  // ===========================================================================
  bank_t [READS-1:0] read_bank;
  logic  [BANKS-1:0] bank_read;
  row_t  [BANKS-1:0] bank_read_row;

  row_t  [READS-1:0] read_row;

  for (genvar p = 0; p < READS; p++) begin : g_read_bank
    assign read_bank[p] = raddr[p][BANK_W-1:0] & BANK_MASK;
    assign read_row[p]  = raddr[p][ADDR_W-1:BANK_BITS];
  end

  always_comb begin
    for (int p = 0; p < READS; p++) begin
      grant[p] = re[p];
      for (int q = 0; q < p; q++) begin
        if (re[q] && read_bank[q] == read_bank[p]) grant[p] = 1'b0;
      end
    end
  end

  // The lowest port reading a bank owns it, so the row mux needs no grant
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_read[b]     = 1'b0;
      bank_read_row[b] = read_row[0];
      for (int p = READS - 1; p >= 0; p--) begin
        if (re[p] && read_bank[p] == bank_t'(b)) begin
          bank_read[b]     = 1'b1;
          bank_read_row[b] = read_row[p];
        end
      end
    end
  end

  // ===========================================================================
  // Write lanes
  // ===========================================================================
  entry_t [1:0] lane_entry;
  bank_t  [1:0] lane_bank;

  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign lane_entry[l] = '{row: waddr[l][ADDR_W-1:BANK_BITS], data: wdata[l]};
    assign lane_bank[l]  = waddr[l][BANK_W-1:0] & BANK_MASK;
  end

  // ===========================================================================
  // Banks
  // ===========================================================================
  count_t [BANKS-1:0] queue_count;
  count_t [BANKS-1:0] queue_count_next;
  logic   [BANKS-1:0] forward_hit;
  word_t  [BANKS-1:0] forward_data;
  word_t  [BANKS-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    entry_t [QUEUE-1:0] queue;
    logic   [      1:0] lane_hit;
    logic               drain;
    logic               from_queue;
    logic               bypass;
    logic               shift;
    logic   [      1:0] push;
    count_t             base;
    count_t             fill;
    entry_t             head;
    row_t               tail_row;
    logic               tail_open;
    logic   [      1:0] fold;
    count_t             tail_slot;

    assign lane_hit[0] = we[0] && lane_bank[0] == bank_t'(b);
    assign lane_hit[1] = we[1] && lane_bank[1] == bank_t'(b);

    // Queue drain or direct write
    // A bank with an empty queue and no read writes its oldest incoming word
    // straight into the RAM, and the other lane, if any, is queued.
    assign from_queue = queue_count[b] != '0;
    assign drain = !bank_read[b] && (from_queue || |lane_hit);
    assign bypass = drain && !from_queue;
    assign shift = drain && from_queue;
    assign head = from_queue ? queue[0] : lane_hit[0] ? lane_entry[0] : lane_entry[1];

    // Tail folding
    // A write to the address of the newest queued entry overwrites that
    // entry instead of taking a place, so a run of writes to one word holds
    // one place however long reads keep the bank busy. The entry about to
    // drain is left alone.
    assign tail_row = queue[SLOT_W'(queue_count[b]-count_t'(1))].row;
    assign tail_open = from_queue && !(shift && queue_count[b] == count_t'(1));
    assign tail_slot = queue_count[b] - count_t'(1) - count_t'(shift);
    assign fold[0] = lane_hit[0] && tail_open && tail_row == lane_entry[0].row;
    assign fold[1] = lane_hit[1] && tail_open && tail_row == lane_entry[1].row;
    assign push[0] = lane_hit[0] && !fold[0] && !bypass;
    assign push[1] = lane_hit[1] && !fold[1] && !(bypass && !lane_hit[0]);

    assign base = queue_count[b] - count_t'(shift);
    assign fill = base + count_t'(push[0]) + count_t'(push[1]);

    // A push into a full queue is lost, and the checker flags it
    assign queue_count_next[b] = fill > count_t'(QUEUE) ? count_t'(QUEUE) : fill;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queue_count[b] <= '0;
      end else begin
        queue_count[b] <= queue_count_next[b];
      end
    end

    for (genvar i = 0; i < QUEUE; i++) begin : g_entry
      entry_t next;

      if (i < QUEUE - 1) begin : g_shift
        assign next = queue[i+1];
      end else begin : g_last
        assign next = queue[i];
      end

      always_ff @(posedge clk) begin
        if (push[0] && base == count_t'(i)) begin
          queue[i] <= lane_entry[0];
        end else if (push[1] && base + count_t'(push[0]) == count_t'(i)) begin
          queue[i] <= lane_entry[1];
        end else if (fold[1] && tail_slot == count_t'(i)) begin
          queue[i] <= lane_entry[1];
        end else if (fold[0] && tail_slot == count_t'(i)) begin
          queue[i] <= lane_entry[0];
        end else if (shift) begin
          queue[i] <= next;
        end
      end
    end

    // Newest queued match
    // Every port compares its own row, and the port that owns the bank picks
    // its one-hot match only in front of the data mux. This keeps the read
    // enables, which the callers decide late, off the row compares.
    logic [READS-1:0][QUEUE-1:0] port_newest;
    logic [QUEUE-1:0]            newest;

    always_comb begin
      for (int p = 0; p < READS; p++) begin
        logic above;
        above = 1'b0;
        for (int i = QUEUE - 1; i >= 0; i--) begin
          logic match;
          match             = count_t'(i) < queue_count[b] && queue[i].row == read_row[p];
          port_newest[p][i] = match && !above;
          above             = above || match;
        end
      end
    end

    always_comb begin
      newest = port_newest[0];
      for (int p = READS - 1; p >= 0; p--) begin
        if (re[p] && read_bank[p] == bank_t'(b)) newest = port_newest[p];
      end
    end

    always_comb begin
      forward_hit[b]  = |newest;
      forward_data[b] = '0;
      for (int i = 0; i < QUEUE; i++) begin
        forward_data[b] = forward_data[b] | (queue[i].data & {WIDTH{newest[i]}});
      end
    end

    usk_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (bank_read[b] || drain),
        .we   (!bank_read[b]),
        .addr (bank_read[b] ? bank_read_row[b] : head.row),
        .wdata(head.data),
        .rdata(bank_rdata[b])
    );
  end

  // ===========================================================================
  // Hold
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= 1'b0;
    end else begin
      hold <= 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if (queue_count_next[b] > count_t'(HOLD_AT)) hold <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  for (genvar p = 0; p < READS; p++) begin : g_port
    bank_t bank_q;
    logic  forward_q;
    word_t forward_data_q;

    always_ff @(posedge clk) begin
      if (grant[p]) begin
        bank_q         <= read_bank[p];
        forward_q      <= forward_hit[read_bank[p]];
        forward_data_q <= forward_data[read_bank[p]];
      end
    end

    assign rdata[p] = forward_q ? forward_data_q : bank_rdata[bank_q];
  end

endmodule
