// =============================================================================
// usk_commit_if.sv : frame commit and frame status, ingress to context
// =============================================================================

// The ingress holds req and cam until a one-cycle ack names the slot. The
// slot's entry in usk_slot_if is valid from the cycle after ack. An update
// ORs its status bits into the slot and sets the cut point if none is set.
interface usk_commit_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic                           req;
  logic              [ CAM_W-1:0] cam;
  logic                           ack;
  logic              [SLOT_W-1:0] slot;

  logic                           upd_valid;
  logic              [SLOT_W-1:0] upd_slot;
  usk_frame_status_t              upd_status;
  logic                           upd_cut;
  logic              [ ROW_W-1:0] upd_cut_row;
  logic              [ COL_W-1:0] upd_cut_col;

  modport ingress(
      output req,
      output cam,
      input ack,
      input slot,
      output upd_valid,
      output upd_slot,
      output upd_status,
      output upd_cut,
      output upd_cut_row,
      output upd_cut_col
  );
  modport ctx(
      input req,
      input cam,
      output ack,
      output slot,
      input upd_valid,
      input upd_slot,
      input upd_status,
      input upd_cut,
      input upd_cut_row,
      input upd_cut_col
  );

endinterface
