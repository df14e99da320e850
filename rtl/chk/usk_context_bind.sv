// =============================================================================
// usk_context_bind.sv : checker bind for the context unit
// =============================================================================

bind usk_context usk_context_chk u_context_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit_req   (commit.req),
    .commit_ack   (commit.ack),
    .commit_slot  (commit.slot),
    .info         (slots.info),
    .release_valid(slots.release_valid),
    .release_slot (slots.release_slot),
    .csr_req      (csr.req),
    .csr_ack      (csr.ack)
);
