// =============================================================================
// usk_record_dma_track.sv : reference frame boundaries and slot releases
// =============================================================================

module usk_record_dma_track
  import usk_pkg::*;
#(
    parameter int unsigned RING_SLOTS = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         rec_valid,
    input  logic                         rec_ready,
    // Only the kind and slot of an entry are watched
    /* verilator lint_off UNUSEDSIGNAL */
    input  usk_rec_entry_t               rec_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the ring sizes are watched
    /* verilator lint_off UNUSEDSIGNAL */
    input  usk_cam_cfg_t   [CAMERAS-1:0] cam_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         issue_valid,
    input  logic           [  CAM_W-1:0] issue_cam,
    input  logic           [ RING_W-1:0] issue_index,
    input  usk_cam_stat_t  [CAMERAS-1:0] cam_stat,
    input  logic                         release_valid,
    input  logic           [ SLOT_W-1:0] release_slot,
    output logic                         settled,
    output logic           [CAMERAS-1:0] moved,
    output logic           [CAMERAS-1:0] on_boundary,
    output logic           [  SLOTS-1:0] end_open
);

  localparam int unsigned INDEX_W = $clog2(RING_SLOTS);

  // ===========================================================================
  // Frame boundaries
  // ===========================================================================
  // boundary[c][i] is set while ring slot i - 1 of camera c holds a frame-end
  // record. Slot 0 counts as a boundary until the first write wraps onto it.
  logic                               take;
  logic                               issue_end;
  logic [ RING_W-1:0]                 after;
  logic [CAMERAS-1:0][RING_SLOTS-1:0] boundary;
  logic [CAMERAS-1:0][    RING_W-1:0] head_prev;

  assign take  = rec_valid && rec_ready;
  assign after = issue_index >= cam_cfg[issue_cam].ring_size - 1'b1 ? '0 : issue_index + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_end <= 1'b0;
      settled   <= 1'b0;
      for (int c = 0; c < CAMERAS; c++) begin
        boundary[c]  <= RING_SLOTS'(1);
        head_prev[c] <= '0;
      end
    end else begin
      issue_end <= take && rec_data.kind == ENTRY_FRAME_END;
      settled   <= 1'b1;
      if (issue_valid && after < RING_W'(RING_SLOTS)) begin
        boundary[issue_cam][after[INDEX_W-1:0]] <= issue_end;
      end
      for (int c = 0; c < CAMERAS; c++) head_prev[c] <= cam_stat[c].head;
    end
  end

  always_comb begin
    for (int c = 0; c < CAMERAS; c++) begin
      moved[c] = cam_stat[c].head != head_prev[c];
      on_boundary[c] = cam_stat[c].head < RING_W'(RING_SLOTS) &&
          boundary[c][cam_stat[c].head[INDEX_W-1:0]];
    end
  end

  // ===========================================================================
  // Frame ends per slot
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_open <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (release_valid && release_slot == SLOT_W'(s)) end_open[s] <= 1'b0;
        if (take && rec_data.kind == ENTRY_FRAME_END && rec_data.slot == SLOT_W'(s)) begin
          end_open[s] <= 1'b1;
        end
      end
    end
  end

endmodule
