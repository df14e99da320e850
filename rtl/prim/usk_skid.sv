// =============================================================================
// usk_skid.sv : two-entry skid buffer with registered ready
// =============================================================================

module usk_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam int unsigned SLOTS = 2;

  logic                        push;
  logic                        pop;
  logic [SLOTS-1:0]            full;
  logic [SLOTS-1:0]            full_next;
  logic                        write_slot;
  logic                        read_slot;
  logic [SLOTS-1:0][WIDTH-1:0] slot;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ===========================================================================
  // Control
  // ===========================================================================
  // The two slots are used in turn, and the output shows the slot at the read
  // pointer. out_ready moves only the read pointer, the full flags and
  // in_ready, because it often comes from a port with half the period and
  // must not reach the enables of the data slots. in_ready is low during
  // reset, so nothing is taken before the buffer is known empty.
  always_comb begin
    full_next = full;
    if (push) full_next[write_slot] = 1'b1;
    if (pop) full_next[read_slot] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full       <= '0;
      write_slot <= 1'b0;
      read_slot  <= 1'b0;
      in_ready   <= 1'b0;
    end else begin
      full       <= full_next;
      write_slot <= write_slot ^ push;
      read_slot  <= read_slot ^ pop;
      in_ready   <= full_next != '1;
    end
  end

  assign out_valid = full[read_slot];

  // ===========================================================================
  // Data
  // ===========================================================================
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (push && write_slot == 1'(s)) slot[s] <= in_data;
    end
  end

  assign out_data = slot[read_slot];

endmodule
