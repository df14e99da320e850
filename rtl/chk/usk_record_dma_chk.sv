// =============================================================================
// usk_record_dma_chk.sv : AXI4 manager and record DMA assertions
// =============================================================================

module usk_record_dma_chk
  import usk_pkg::*;
#(
    parameter int unsigned OUTSTANDING         = 16,
    parameter int unsigned LIMG_PORTS          = 2,
    parameter int unsigned RELABEL_IDLE        = 32,
    parameter int unsigned RELABEL_OUTSTANDING = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic [           3:0] awcache,
    input logic [           2:0] awprot,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,

    input logic           rec_valid,
    input logic           rec_ready,
    input usk_rec_entry_t rec_data,

    input usk_slot_t [ SLOTS-1:0] slot_info,
    input logic                   release_valid,
    input logic      [SLOT_W-1:0] release_slot,

    input logic [$clog2(OUTSTANDING+1)-1:0] inflight,

    input logic [LIMG_PORTS-1:0]             limg_aw_valid,
    input logic [LIMG_PORTS-1:0]             limg_aw_ready,
    input logic [LIMG_PORTS-1:0][SLOT_W-1:0] limg_aw_slot,
    input logic [LIMG_PORTS-1:0]             limg_offer,
    input logic [LIMG_PORTS-1:0]             limg_arb_valid,
    input logic [LIMG_PORTS-1:0]             limg_arb_ready,
    input logic                              rec_offer,
    input logic                              relabel_grant,
    input logic                              limg_start_valid,
    input logic                              retire,
    input logic [    SLOT_W-1:0]             retire_slot,

    input logic [$clog2(RELABEL_OUTSTANDING+1)-1:0] relabel_open,

    input logic                                aw_stage_push,
    input logic                                aw_stage_pop,
    input logic [1:0]                          aw_stage_full,
    input logic                                aw_stage_write,
    input logic                                aw_stage_read,
    input logic [1:0][AXI_ID_W+AXI_ADDR_W+7:0] aw_stage_slot,
    input logic                                w_stage_push,
    input logic                                w_stage_pop,
    input logic [1:0]                          w_stage_full,
    input logic                                w_stage_write,
    input logic                                w_stage_read,
    input logic [1:0][AXI_DATA_W+AXI_STRB_W:0] w_stage_slot
);

  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Burst bookkeeping
  // ===========================================================================
  // Burst lengths are kept in address order, because the data follows it.
  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned LEN_QUEUE = 32;
  localparam int unsigned LEN_PTR_W = $clog2(LEN_QUEUE);
  localparam int unsigned PAGE_BYTES = 4096;

  logic                                aw_fire;
  logic                                w_fire;
  logic        [             7:0]      beat;
  logic signed [             7:0]      bursts_open;
  logic        [   LEN_QUEUE-1:0][7:0] len_queue;
  logic        [   LEN_PTR_W-1:0]      len_write;
  logic        [   LEN_PTR_W-1:0]      len_read;
  logic        [             7:0]      data_len;
  logic        [AXI_STRB_W/2-1:0]      pair_low;
  logic        [AXI_STRB_W/2-1:0]      pair_high;

  assign aw_fire  = awvalid && awready;
  assign w_fire   = wvalid && wready;

  // A burst whose address is still on the bus takes its length from there
  assign data_len = (bursts_open > 0) ? len_queue[len_read] : awlen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat        <= '0;
      bursts_open <= '0;
      len_write   <= '0;
      len_read    <= '0;
    end else begin
      if (w_fire) beat <= wlast ? '0 : beat + 1'b1;
      bursts_open <= bursts_open + 8'(aw_fire) - 8'(w_fire && wlast);
      if (aw_fire) begin
        len_queue[len_write] <= awlen;
        len_write            <= len_write + 1'b1;
      end
      if (w_fire && wlast) len_read <= len_read + 1'b1;
    end
  end

  for (genvar k = 0; k < AXI_STRB_W / 2; k++) begin : g_pair
    assign pair_low[k]  = wstrb[2*k];
    assign pair_high[k] = wstrb[2*k+1];
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !awvalid && !wvalid && !bready && !rec_ready);

  // ===========================================================================
  // Write address channel
  // ===========================================================================
  a_aw_stable :
  assert property (@(posedge clk) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ));

  a_aw_fields :
  assert property (@(posedge clk) awvalid |->
      awlen < 8'(MAX_BEATS) && awsize == 3'd4 && awburst == 2'b01 &&
      awcache == 4'b0011 && awprot == 3'b000 && awaddr[3:0] == 4'd0 &&
      (awid < AXI_ID_W'(CAMERAS) || (RELABEL && awid == RELABEL_ID)));

  a_aw_page :
  assert property (@(posedge clk) awvalid |->
      int'(awaddr[11:0]) + 16 * (int'(awlen) + 1) <= PAGE_BYTES);

  // ===========================================================================
  // Write data channel
  // ===========================================================================
  a_w_stable :
  assert property (@(posedge clk) wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}));

  // Every write is of whole 16-bit pixels or entries, and records have all
  // strobes set
  a_w_strobes :
  assert property (@(posedge clk) wvalid |-> wstrb != '0 && pair_low == pair_high);

  a_w_last :
  assert property (@(posedge clk) w_fire |-> wlast == (beat == data_len));

  // Data never runs ahead of an address that has at least been presented
  a_w_announced :
  assert property (@(posedge clk) wvalid |-> int'(bursts_open) + int'(awvalid) > 0);

  // ===========================================================================
  // Responses and outstanding bursts
  // ===========================================================================
  a_b_no_hang :
  assert property (@(posedge clk) bvalid |-> ##[0:3] bready);

  a_outstanding_bound :
  assert property (@(posedge clk) inflight <= ($bits(inflight))'(OUTSTANDING));

  a_relabel_open_bound :
  assert property (@(posedge clk) relabel_open <= ($bits(relabel_open))'(RELABEL_OUTSTANDING));

  // ===========================================================================
  // Writers
  // ===========================================================================
  // The label image address each writer has handed over but that is not yet
  // granted, from the port handshakes and the grants
  logic [LIMG_PORTS-1:0]             limg_grant;
  logic [LIMG_PORTS-1:0]             limg_waiting;
  logic [LIMG_PORTS-1:0][SLOT_W-1:0] limg_waiting_slot;
  int                                quiet;

  assign limg_grant = limg_arb_valid & limg_arb_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limg_waiting <= '0;
    end else begin
      for (int p = 0; p < LIMG_PORTS; p++) begin
        if (limg_grant[p]) limg_waiting[p] <= 1'b0;
        else if (limg_aw_valid[p] && limg_aw_ready[p]) limg_waiting[p] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < LIMG_PORTS; p++) begin
      if (limg_aw_valid[p] && limg_aw_ready[p]) limg_waiting_slot[p] <= limg_aw_slot[p];
    end
  end

  // Cycles since a record or label image address was last offered
  always_ff @(posedge clk) begin
    if (!rst_n || rec_offer || |limg_offer) quiet <= 0;
    else if (quiet < int'(RELABEL_IDLE)) quiet <= quiet + 1;
  end

  for (genvar p = 0; p < LIMG_PORTS; p++) begin : g_limg_port
    // A slot is never retired while a label image burst of it waits
    a_limg_waiting_kept :
    assert property (@(posedge clk) retire && limg_waiting[p] |->
        limg_waiting_slot[p] != retire_slot);
  end

  a_relabel_after_records :
  assert property (@(posedge clk) relabel_grant |-> !rec_offer && limg_waiting == '0);

  a_relabel_idle :
  assert property (@(posedge clk) relabel_grant |-> quiet == int'(RELABEL_IDLE));

  a_limg_start :
  assert property (@(posedge clk) limg_start_valid |-> $past(|limg_grant));

  // ===========================================================================
  // Arbiter stages
  // ===========================================================================
  // The words of each channel wait in two slots used in turn. Only the slot
  // at the write pointer is loaded, and only while empty, and the read
  // pointer moves only when the bus takes the word.
  a_aw_stage_load_empty :
  assert property (@(posedge clk) aw_stage_push |-> !aw_stage_full[aw_stage_write]);

  a_aw_stage_read_moves :
  assert property (@(posedge clk) !aw_stage_pop |=> aw_stage_read == $past(aw_stage_read));

  a_w_stage_load_empty :
  assert property (@(posedge clk) w_stage_push |-> !w_stage_full[w_stage_write]);

  a_w_stage_read_moves :
  assert property (@(posedge clk) !w_stage_pop |=> w_stage_read == $past(w_stage_read));

  // Only a record enters the address stage beside a waiting address, so a
  // record offered before the bus takes that address still goes ahead of
  // every other writer
  a_aw_stage_second_record :
  assert property (@(posedge clk) |limg_grant || relabel_grant |-> aw_stage_full == '0);

  // A full slot keeps its word until the bus takes it
  logic [1:0] aw_slot_kept;
  logic [1:0] w_slot_kept;

  for (genvar s = 0; s < 2; s++) begin : g_stage_slot
    assign aw_slot_kept[s] = aw_stage_full[s] && !(aw_stage_pop && aw_stage_read == 1'(s));
    assign w_slot_kept[s]  = w_stage_full[s] && !(w_stage_pop && w_stage_read == 1'(s));

    a_aw_stage_held :
    assert property (@(posedge clk) aw_slot_kept[s] |=> $stable(aw_stage_slot[s]));

    a_w_stage_held :
    assert property (@(posedge clk) w_slot_kept[s] |=> $stable(w_stage_slot[s]));
  end

  // ===========================================================================
  // Record input and slots
  // ===========================================================================
  a_rec_stable :
  assert property (@(posedge clk) rec_valid && !rec_ready |=> rec_valid && $stable(rec_data));

  a_release_busy :
  assert property (@(posedge clk) release_valid |-> slot_info[release_slot].busy);

endmodule
