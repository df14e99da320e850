// =============================================================================
// usk_feature_store_chk.sv : feature store handshake and hazard checks
// =============================================================================

module usk_feature_store_chk
  import usk_pkg::*;
#(
    parameter int unsigned STAGES      = 6,
    parameter int unsigned BANK_W      = 3,
    parameter int unsigned FWD_SOURCES = 6
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     featop_valid,
    input logic                                     featop_ready,
    input usk_featop_t                              featop_data,
    input logic                                     done_valid,
    input logic                                     done_ready,
    input usk_done_t                                done_data,
    input logic                                     rd_en,
    input logic        [    LABEL_W-1:0]            rd_label,
    input logic                                     wr_busy,
    input logic        [     BANK_W-1:0]            wr_busy_bank,
    input logic        [       STAGES:1][LABEL_W:0] stage_tag,
    input logic                                     p3_valid,
    input logic                                     p3_uses_old,
    input logic        [FWD_SOURCES-1:0]            p3_select,
    input logic                                     done_push,
    input logic                                     done_push_ready
);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_featop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      featop_valid && !featop_ready |=> featop_valid && $stable(
      featop_data
  ))
  else $error("featop changed while held");

  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done_data
  ))
  else $error("done changed while held");

  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_push_ready)
  else $error("done queue overflow");

  // ===========================================================================
  // RAM ports and hazards
  // ===========================================================================
  a_bank_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en && wr_busy |-> rd_label[BANK_W-1:0] != wr_busy_bank)
  else $error("read and write of one bank in one cycle");

  // A label is never read while a write of it is still in flight
  logic read_in_flight;

  always_comb begin
    read_in_flight = 1'b0;
    for (int k = 1; k <= STAGES; k++) begin
      if (stage_tag[k][LABEL_W] && stage_tag[k][LABEL_W-1:0] == rd_label) begin
        read_in_flight = 1'b1;
      end
    end
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !read_in_flight)
  else $error("label %0d read with its write in flight", rd_label);

  // Every update that needs the old record gets it from exactly one place,
  // the RAM or one forwarding source
  logic [3:1] read_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_delay <= '0;
    end else begin
      read_delay <= {read_delay[2:1], rd_en};
    end
  end

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) p3_valid |-> $onehot0(
      p3_select
  ) && (p3_uses_old ? (read_delay[3] ^ |p3_select) : !read_delay[3] && p3_select == '0))
  else $error("update without exactly one old record");

  // ===========================================================================
  // One done per close or frame end
  // ===========================================================================
  localparam int unsigned OWED_W = 16;
  logic [OWED_W-1:0] owed;
  logic [       2:0] accepted;

  always_comb begin
    accepted = 3'(featop_data.frame_end_valid);
    for (int i = 0; i < FEAT_CLOSE_LANES; i++) accepted += 3'(featop_data.close_valid[i]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + ((featop_valid && featop_ready) ? OWED_W'(accepted) : '0) -
          OWED_W'(done_valid && done_ready);
    end
  end

  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> owed != '0)
  else $error("done without a close");

endmodule
