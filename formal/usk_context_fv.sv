// =============================================================================
// usk_context_fv.sv : proof harness for usk_context
// =============================================================================

module usk_context_fv
  import usk_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input usk_cam_cfg_t      [   CAMERAS-1:0] cam_cfg,
    input logic                               csr_req,
    input logic                               csr_write,
    input logic              [CSR_ADDR_W-1:0] csr_addr,
    input logic              [CSR_DATA_W-1:0] csr_wdata,
    input logic                               commit_req,
    input logic              [     CAM_W-1:0] commit_cam,
    input logic                               upd_valid,
    input logic              [    SLOT_W-1:0] upd_slot,
    input usk_frame_status_t                  upd_status,
    input logic                               upd_cut,
    input logic                               release_valid,
    input logic              [    SLOT_W-1:0] release_slot,
    input logic                               hist_free
);

  // Reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  usk_csr_if csr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_commit_if commit (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_slot_if slots (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign csr.req             = csr_req;
  assign csr.write           = csr_write;
  assign csr.addr            = csr_addr;
  assign csr.wdata           = csr_wdata;
  assign commit.req          = commit_req;
  assign commit.cam          = commit_cam;
  assign commit.upd_valid    = upd_valid;
  assign commit.upd_slot     = upd_slot;
  assign commit.upd_status   = upd_status;
  assign commit.upd_cut      = upd_cut;
  assign commit.upd_cut_row  = '0;
  assign commit.upd_cut_col  = '0;
  assign slots.release_valid = release_valid;
  assign slots.release_slot  = release_slot;

  // ===========================================================================
  // Requester rules
  // ===========================================================================
  // The ingress holds req and cam until ack
  logic             held_req;
  logic [CAM_W-1:0] held_cam;

  always_ff @(posedge clk) begin
    held_req <= rst_n && commit_req && !commit.ack;
    held_cam <= commit_cam;
  end

  always_comb begin
    if (rst_n && held_req) assume (commit_req && commit_cam == held_cam);
  end

  usk_context u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .cam_cfg       (cam_cfg),
      .commit        (commit),
      .slots         (slots),
      .overflow_valid(1'b0),
      .overflow_cam  ('0),
      .overflow_seq  ('0),
      .hist_free     (hist_free),
      .remap_free    (1'b1)
  );

  usk_context_prop u_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .commit_req   (commit_req),
      .commit_ack   (commit.ack),
      .commit_slot  (commit.slot),
      .info         (slots.info),
      .release_valid(release_valid),
      .release_slot (release_slot),
      .hist_free    (hist_free)
  );

endmodule
