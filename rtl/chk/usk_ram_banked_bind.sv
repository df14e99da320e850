// =============================================================================
// usk_ram_banked_bind.sv : checker bind for the banked two-write RAM
// =============================================================================

bind usk_ram_banked usk_ram_banked_chk #(
    .DEPTH(DEPTH),
    .BANKS(BANKS),
    .READS(READS),
    .QUEUE(QUEUE),
    .SLACK(SLACK)
) u_ram_banked_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .we         (we),
    .waddr      (waddr),
    .hold       (hold),
    .re         (re),
    .raddr      (raddr),
    .grant      (grant),
    .queue_count(queue_count)
);
