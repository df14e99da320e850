// =============================================================================
// usk_limg_banks.sv : remap buffers with per-bank write queues
// =============================================================================

module usk_limg_banks
  import usk_pkg::*;
  import usk_limg_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = WRITE_QUEUE
) (
    input logic clk,
    input logic rst_n,

    input  logic             [ENTRY_LANES-1:0] write_valid,
    input  usk_remap_write_t [ENTRY_LANES-1:0] write,
    output logic                               write_ready,

    output logic [BUFFERS-1:0] buffer_idle,

    input  logic                                             pass_active,
    input  logic             [BUFFER_W-1:0]                  pass_buffer,
    input  logic             [   BANKS-1:0]                  pass_en,
    input  logic                                             pass_we,
    input  logic             [   BANKS-1:0][BANK_ADDR_W-1:0] pass_addr,
    input  usk_remap_entry_t [   BANKS-1:0]                  pass_wdata,
    output usk_remap_entry_t [   BANKS-1:0]                  pass_rdata
);

  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned HELD_W = $clog2(BANKS * QUEUE_DEPTH + 1);
  localparam int unsigned PUSH_W = $clog2(ENTRY_LANES + 1);

  typedef struct packed {
    logic [BUFFER_W-1:0]    buffer;
    logic [BANK_ADDR_W-1:0] addr;
    usk_remap_entry_t       entry;
  } usk_queued_t;

  // ===========================================================================
  // Write queues
  // ===========================================================================
  // Up to ENTRY_LANES entries per cycle go into eight queues, one per bank.
  // Ready comes from the levels alone, with room for every lane in every
  // queue, because all of them can name the same bank.
  logic        [      BANKS-1:0]              pop;
  logic        [      BANKS-1:0]              head_valid;
  usk_queued_t [      BANKS-1:0]              head;
  logic        [      BANKS-1:0][LEVEL_W-1:0] level;
  logic        [      BANKS-1:0][LEVEL_W-1:0] level_next;
  logic        [      BANKS-1:0]              full_next;
  logic        [ENTRY_LANES-1:0]              take;

  for (genvar k = 0; k < ENTRY_LANES; k++) begin : g_take
    assign take[k] = write_valid[k] && write_ready;
  end

  for (genvar q = 0; q < BANKS; q++) begin : g_queue
    usk_queued_t [QUEUE_DEPTH-1:0] mem;
    logic        [      PTR_W-1:0] write_ptr;
    logic        [      PTR_W-1:0] read_ptr;
    logic        [ENTRY_LANES-1:0] hit;
    logic        [     PUSH_W-1:0] push_count;
    logic        [  ENTRY_LANES:0] over;

    for (genvar k = 0; k < ENTRY_LANES; k++) begin : g_hit
      assign hit[k] = take[k] && write[k].bank == BANK_W'(q);
    end

    always_comb begin
      push_count = '0;
      for (int k = 0; k < ENTRY_LANES; k++) push_count += PUSH_W'(hit[k]);
    end

    // Lanes keep their order inside a queue
    always_ff @(posedge clk) begin
      int unsigned offset;
      offset = 0;
      for (int k = 0; k < ENTRY_LANES; k++) begin
        if (hit[k]) begin
          mem[PTR_W'(write_ptr+PTR_W'(offset))] <= '{
              buffer: write[k].buffer,
              addr: write[k].addr,
              entry: write[k].entry
          };
          offset++;
        end
      end
    end

    assign level_next[q] = level[q] + LEVEL_W'(push_count) - LEVEL_W'(pop[q]);

    // The level is compared for every push count before the count is known,
    // so the lanes' valids reach write_ready through the count and a select.
    // The valids come from an input port with half the period.
    always_comb begin
      for (int n = 0; n <= ENTRY_LANES; n++) begin
        over[n] = {1'b0, level[q]} + (LEVEL_W + 1)'(n) - (LEVEL_W + 1)'(pop[q]) >
            (LEVEL_W + 1)'(QUEUE_DEPTH - ENTRY_LANES);
      end
    end

    assign full_next[q] = over[push_count];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
        level[q]  <= '0;
      end else begin
        write_ptr <= write_ptr + PTR_W'(push_count);
        read_ptr  <= read_ptr + PTR_W'(pop[q]);
        level[q]  <= level_next[q];
      end
    end

    assign head_valid[q] = level[q] != '0;
    assign head[q]       = mem[read_ptr];

    // The pass owns its buffer, so a write for it waits
    assign pop[q]        = head_valid[q] && !(pass_active && head[q].buffer == pass_buffer);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ready <= 1'b0;
    end else begin
      write_ready <= full_next == '0;
    end
  end

  // ===========================================================================
  // Entries held per buffer
  // ===========================================================================
  logic [BUFFERS-1:0][HELD_W-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        int unsigned added;
        int unsigned removed;
        added   = 0;
        removed = 0;
        for (int k = 0; k < ENTRY_LANES; k++) begin
          if (take[k] && write[k].buffer == BUFFER_W'(b)) added++;
        end
        for (int q = 0; q < BANKS; q++) begin
          if (pop[q] && head[q].buffer == BUFFER_W'(b)) removed++;
        end
        held[b] <= held[b] + HELD_W'(added) - HELD_W'(removed);
      end
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_idle
    assign buffer_idle[b] = held[b] == '0;
  end

  // ===========================================================================
  // Buffers
  // ===========================================================================
  usk_remap_entry_t [BUFFERS-1:0][BANKS-1:0] rdata;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    for (genvar q = 0; q < BANKS; q++) begin : g_bank
      logic                               owned;
      logic                               en;
      logic                               we;
      logic             [BANK_ADDR_W-1:0] addr;
      usk_remap_entry_t                   wdata;

      assign owned = pass_active && pass_buffer == BUFFER_W'(b);
      assign en    = owned ? pass_en[q] : pop[q] && head[q].buffer == BUFFER_W'(b);
      assign we    = owned ? pass_we : 1'b1;
      assign addr  = owned ? pass_addr[q] : head[q].addr;
      assign wdata = owned ? pass_wdata[q] : head[q].entry;

      usk_ram_sp #(
          .WIDTH(ENTRY_W),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata[b][q])
      );
    end
  end

  for (genvar q = 0; q < BANKS; q++) begin : g_rdata
    assign pass_rdata[q] = rdata[pass_buffer][q];
  end

endmodule
