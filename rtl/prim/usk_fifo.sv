// =============================================================================
// usk_fifo.sv : first-word-fall-through FIFO, flops or RAM
// =============================================================================

module usk_fifo #(
    parameter int unsigned WIDTH    = 32,
    parameter int unsigned DEPTH    = 16,
    parameter bit          CREDITED = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned RAM_MIN_BITS = 4096;
  localparam bit USE_RAM = WIDTH * DEPTH > RAM_MIN_BITS;

  if (!USE_RAM) begin : g_flop

    usk_fifo_flop #(
        .WIDTH   (WIDTH),
        .DEPTH   (DEPTH),
        .CREDITED(CREDITED)
    ) u_store (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );

  end else begin : g_ram

    // =========================================================================
    // RAM with an output queue
    // =========================================================================
    // Three output entries let the next read be issued from registered state
    // alone, so out_ready never reaches the RAM read enable. A push goes
    // straight to the output queue while nothing older sits in the RAM or in
    // a read still in flight.
    localparam int unsigned OUT_DEPTH = 3;
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
    localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

    logic                   push;
    logic                   pop;
    logic                   space;
    logic                   bypass;
    logic                   ram_write;
    logic                   ram_read;
    logic                   read_pending;
    logic [     ADDR_W-1:0] write_addr;
    logic [     ADDR_W-1:0] read_addr;
    logic [    COUNT_W-1:0] ram_count;
    logic [      WIDTH-1:0] ram_rdata;
    logic                   queue_valid;
    logic                   queue_ready;
    logic [      WIDTH-1:0] queue_data;
    logic [OUT_COUNT_W-1:0] queue_count;

    assign pop = out_valid && out_ready;
    assign push = in_valid && in_ready;
    assign in_ready = CREDITED ? space : space || pop;

    assign bypass    = push && ram_count == '0 && !read_pending
                     && queue_count < OUT_COUNT_W'(OUT_DEPTH);
    assign ram_write = push && !bypass;
    assign ram_read = ram_count != '0 && 32'(queue_count) + 32'(read_pending) < OUT_DEPTH;

    assign queue_valid = read_pending || bypass;
    assign queue_data = read_pending ? ram_rdata : in_data;

    // =========================================================================
    // Pointers and counts
    // =========================================================================
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_addr   <= '0;
        read_addr    <= '0;
        ram_count    <= '0;
        read_pending <= 1'b0;
        count        <= '0;
        space        <= 1'b0;
      end else begin
        if (ram_write) write_addr <= write_addr == LAST ? '0 : write_addr + 1'b1;
        if (ram_read) read_addr <= read_addr == LAST ? '0 : read_addr + 1'b1;
        ram_count    <= ram_count + COUNT_W'(ram_write) - COUNT_W'(ram_read);
        read_pending <= ram_read;
        count        <= count + COUNT_W'(push) - COUNT_W'(pop);
        space        <= count + COUNT_W'(push) - COUNT_W'(pop) < COUNT_W'(DEPTH);
      end
    end

    usk_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .re   (ram_read),
        .raddr(read_addr),
        .rdata(ram_rdata),
        .we   (ram_write),
        .waddr(write_addr),
        .wdata(in_data)
    );

    usk_fifo_flop #(
        .WIDTH   (WIDTH),
        .DEPTH   (OUT_DEPTH),
        .CREDITED(1'b1)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (queue_valid),
        .in_ready (queue_ready),
        .in_data  (queue_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (queue_count)
    );

    // The read and bypass conditions leave room in the output queue, so it
    // is credited and queue_ready is never read
    logic unused_queue_ready;
    assign unused_queue_ready = queue_ready;

  end

endmodule
