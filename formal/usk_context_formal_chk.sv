// =============================================================================
// usk_context_formal_chk.sv : slot ownership and commit progress checks
// =============================================================================

module usk_context_formal_chk
  import usk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   commit_req,
    input logic                   commit_ack,
    input logic      [SLOT_W-1:0] commit_slot,
    input usk_slot_t [ SLOTS-1:0] info,
    input logic                   release_valid,
    input logic      [SLOT_W-1:0] release_slot,
    input logic                   hist_free
);

  // ===========================================================================
  // Reference owners
  // ===========================================================================
  // A slot is owned from its commit ack until its release
  logic [SLOTS-1:0] owned;
  logic [SLOTS-1:0] busy;
  logic             free_any;
  logic             waiting;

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

  // ===========================================================================
  // Properties
  // ===========================================================================
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); p_owned :
  assert property (busy == owned)
  else $error("usk_context: busy slots differ from commits less releases");

  p_exclusive :
  assert property (commit_ack |-> !owned[commit_slot])
  else $error("usk_context: slot allocated twice");

  p_progress :
  assert property (waiting && commit_req && !commit_ack |-> !free_any)
  else $error("usk_context: commit held while a slot was free");

endmodule
