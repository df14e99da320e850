// =============================================================================
// usk_context_track.sv : reference slot owners and commit wait
// =============================================================================

module usk_context_track
  import usk_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   commit_req,
    input  logic                   commit_ack,
    input  logic      [SLOT_W-1:0] commit_slot,
    input  usk_slot_t [ SLOTS-1:0] info,
    input  logic                   release_valid,
    input  logic      [SLOT_W-1:0] release_slot,
    input  logic                   hist_free,
    output logic      [ SLOTS-1:0] owned,
    output logic      [ SLOTS-1:0] busy,
    output logic                   free_any,
    output logic                   waiting
);

  // ===========================================================================
  // Reference owners
  // ===========================================================================
  // A slot is owned from its commit ack until its release
  always_comb begin
    for (int s = 0; s < SLOTS; s++) busy[s] = info[s].busy;
  end

  // A commit also waits for a free histogram buffer
  assign free_any = busy != '1 && hist_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (release_valid && release_slot == SLOT_W'(s)) owned[s] <= 1'b0;
        if (commit_ack && commit_slot == SLOT_W'(s)) owned[s] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Commit wait
  // ===========================================================================
  // waiting is set by a cycle in which a request sees a free slot and gets no
  // ack, so a second such cycle in a row is a stall with a slot free.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else begin
      waiting <= commit_req && !commit_ack && free_any;
    end
  end

endmodule
