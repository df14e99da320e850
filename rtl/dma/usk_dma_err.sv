// =============================================================================
// usk_dma_err.sv : record DMA error events, one per cycle
// =============================================================================

module usk_dma_err
  import usk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     resp_valid,
    input  usk_err_t resp_event,
    output logic     resp_busy,

    input  logic     full_valid,
    input  usk_err_t full_event,
    output logic     full_busy,

    input logic     [SLOTS-1:0] restart_valid,
    input usk_err_t [SLOTS-1:0] restart_event,

    usk_err_if.src err
);

  // ===========================================================================
  // Held events
  // ===========================================================================
  // The response and ring-full sources stall while their event is held. A
  // restart cannot stall, but it reaches each slot at most once per frame.
  logic                 resp_held;
  usk_err_t             resp_hold;
  logic                 full_held;
  usk_err_t             full_hold;
  logic     [SLOTS-1:0] restart_held;
  usk_err_t [SLOTS-1:0] restart_hold;

  assign resp_busy = resp_held;
  assign full_busy = full_held;

  // ===========================================================================
  // Pick
  // ===========================================================================
  logic                 pick_valid;
  usk_err_t             pick;
  logic                 pick_resp;
  logic                 pick_full;
  logic     [SLOTS-1:0] pick_restart;

  always_comb begin
    pick_valid   = 1'b0;
    pick         = '0;
    pick_resp    = 1'b0;
    pick_full    = 1'b0;
    pick_restart = '0;
    if (resp_held) begin
      pick_valid = 1'b1;
      pick       = resp_hold;
      pick_resp  = 1'b1;
    end else if (full_held) begin
      pick_valid = 1'b1;
      pick       = full_hold;
      pick_full  = 1'b1;
    end else begin
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (restart_held[s]) begin
          pick_valid      = 1'b1;
          pick            = restart_hold[s];
          pick_restart    = '0;
          pick_restart[s] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Hold registers
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_held    <= 1'b0;
      full_held    <= 1'b0;
      restart_held <= '0;
    end else begin
      if (resp_valid) resp_held <= 1'b1;
      else if (pick_resp) resp_held <= 1'b0;

      if (full_valid) full_held <= 1'b1;
      else if (pick_full) full_held <= 1'b0;

      for (int s = 0; s < SLOTS; s++) begin
        if (restart_valid[s]) restart_held[s] <= 1'b1;
        else if (pick_restart[s]) restart_held[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (resp_valid) resp_hold <= resp_event;
    if (full_valid) full_hold <= full_event;
    for (int s = 0; s < SLOTS; s++) begin
      if (restart_valid[s]) restart_hold[s] <= restart_event[s];
    end
  end

  // ===========================================================================
  // Log port
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
      err.err   <= '0;
    end else begin
      err.valid <= pick_valid;
      err.err   <= pick;
    end
  end

endmodule
