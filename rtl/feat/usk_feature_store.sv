// =============================================================================
// usk_feature_store.sv : per-label feature records, two updates a cycle
// =============================================================================

module usk_feature_store
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           usk_featop_if.dst featop,
           usk_done_if.src   done,
           usk_slot_if.user  slots,
           usk_limg_if.store limg,
    input  usk_inject_t      inject,
    output logic             ecc_corr,
    output logic             ecc_uncorr
);

  localparam int unsigned DONE_DEPTH = 32;
  localparam int unsigned LINK_DEPTH = 16;

  // Each update lane can close a component in every cycle
  if (DONE_LANES != LANES_UPD) begin : g_lanes_check
    $error("DONE_LANES must equal LANES_UPD");
  end

  // Frames that write a label image. The flag is registered, because a
  // slot's context is written at its commit, long before its first run
  // reaches the store.
  logic [SLOTS-1:0] slot_limg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_limg <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) slot_limg[s] <= LABEL_IMAGE && slots.info[s].ctx.label_image;
    end
  end

  // ===========================================================================
  // Input skid and operation list
  // ===========================================================================
  logic                         skid_valid;
  logic                         skid_ready;
  usk_featop_t                  skid_data;
  logic                         list_valid;
  logic                         list_ready;
  usk_fop_t      [OP_SLOTS-1:0] list_ops;
  logic          [OP_SLOTS-1:0] list_mask;
  logic          [OP_SLOTS-1:0] list_first;
  logic          [OP_SLOTS-1:0] list_second;
  usk_fop_t      [         1:0] list_front;
  usk_fop_end_t                 list_end;
  usk_rob_list_t                list_rob;
  logic                         list_open;
  logic                         burst_done;

  usk_skid #(
      .WIDTH($bits(usk_featop_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (featop.valid),
      .in_ready (featop.ready),
      .in_data  (featop.data),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_data)
  );

  usk_feat_delta u_delta (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (skid_valid),
      .in_ready  (skid_ready),
      .in_data   (skid_data),
      .slot_limg (slot_limg),
      .out_valid (list_valid),
      .out_ready (list_ready),
      .out_ops   (list_ops),
      .out_mask  (list_mask),
      .out_first (list_first),
      .out_second(list_second),
      .out_front (list_front),
      .out_end   (list_end),
      .out_rob   (list_rob),
      .out_open  (list_open),
      .acc_done  (burst_done)
  );

  // ===========================================================================
  // Dispatch and bank queues
  // ===========================================================================
  logic          [      BANKS-1:0][QUEUE_COUNT_W-1:0] queue_count;
  logic                                               queues_empty;
  logic                                               idle;
  logic          [  LANES_UPD-1:0]                    push_valid;
  usk_fop_t      [  LANES_UPD-1:0]                    push_op;
  logic                                               end_valid;
  usk_fop_end_t                                       end_info;
  logic          [ROB_ALLOC_W-1:0]                    rob_alloc;
  usk_rob_list_t                                      rob_list;
  logic                                               open_load;
  logic          [            1:0]                    acc_sent;
  logic                                               flush_sent;
  logic          [    VALUE_W-1:0]                    flush_value;
  logic                                               hot_valid;
  logic                                               hot_valid_next;
  logic          [      PID_W-1:0]                    hot_pid;
  logic          [      ROB_W-1:0]                    rob_tail;
  logic          [        ROB_W:0]                    rob_free;
  logic          [ DONE_POP_W-1:0]                    done_pop;
  logic          [            1:0]                    link_release;
  logic          [     VALUES-1:0]                    value_release;
  logic          [     VALUES-1:0]                    value_alloc;
  logic          [     VALUES-1:0]                    value_filling;
  logic          [      BANKS-1:0]                    bank_write;
  logic          [      BANKS-1:0]                    bank_write_next;
  logic          [      BANKS-1:0]                    bank_rd_en;
  logic          [      BANKS-1:0][  BANK_ADDR_W-1:0] bank_rd_addr;
  logic          [  LANES_UPD-1:0]                    issue_valid;
  logic          [  LANES_UPD-1:0]                    issue_read;
  logic          [  LANES_UPD-1:0][       BANK_W-1:0] issue_bank;
  logic          [  LANES_UPD-1:0][  SOURCES_FWD-1:0] issue_select;
  logic          [  LANES_UPD-1:0][      LABEL_W-1:0] issue_label;
  usk_fop_t      [  LANES_UPD-1:0]                    issued_op;

  usk_feat_dispatch #(
      .DONE_DEPTH(DONE_DEPTH),
      .LINK_DEPTH(LINK_DEPTH)
  ) u_dispatch (
      .clk          (clk),
      .rst_n        (rst_n),
      .list_valid   (list_valid),
      .list_ready   (list_ready),
      .list_ops     (list_ops),
      .list_mask    (list_mask),
      .list_first   (list_first),
      .list_second  (list_second),
      .list_front   (list_front),
      .list_end     (list_end),
      .list_rob     (list_rob),
      .list_open    (list_open),
      .queue_count  (queue_count),
      .idle         (idle),
      .push_valid   (push_valid),
      .push_op      (push_op),
      .end_valid    (end_valid),
      .end_info     (end_info),
      .rob_alloc    (rob_alloc),
      .rob_list     (rob_list),
      .open_load    (open_load),
      .acc_sent     (acc_sent),
      .flush_sent   (flush_sent),
      .flush_value  (flush_value),
      .rob_tail     (rob_tail),
      .rob_free     (rob_free),
      .done_pop     (done_pop),
      .link_release (link_release),
      .value_release(value_release),
      .value_alloc  (value_alloc)
  );

  usk_feat_sched u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (push_valid),
      .push_op        (push_op),
      .queue_count    (queue_count),
      .queues_empty   (queues_empty),
      .bank_write_next(bank_write_next),
      .value_alloc    (value_alloc),
      .value_filling  (value_filling),
      .hot_valid_next (hot_valid_next),
      .bank_rd_en     (bank_rd_en),
      .bank_rd_addr   (bank_rd_addr),
      .issue_valid    (issue_valid),
      .issue_read     (issue_read),
      .issue_bank     (issue_bank),
      .issue_select   (issue_select),
      .issue_label    (issue_label),
      .issued_op      (issued_op)
  );

  // ===========================================================================
  // Lanes
  // ===========================================================================
  // Each lane runs without stalls from issue to its write, so a record seen
  // d cycles after its issue is always in the same stage. An issued
  // operation is read from its queue in p1, and the first update stage works
  // on it in p3.
  logic         [LANES_UPD-1:0]                  p1_valid;
  logic         [LANES_UPD-1:0]                  p2_valid;
  logic         [LANES_UPD-1:0]                  p3_valid;
  usk_fop_t     [LANES_UPD-1:0]                  p1_op;
  usk_fop_t     [LANES_UPD-1:0]                  p2_op;
  usk_fop_ctl_t [LANES_UPD-1:0]                  p3_ctl;
  logic         [LANES_UPD-1:0]                  p1_read;
  logic         [LANES_UPD-1:0][     BANK_W-1:0] p1_bank;
  logic         [LANES_UPD-1:0][SOURCES_FWD-1:0] p1_select;
  logic         [LANES_UPD-1:0][SOURCES_FWD-1:0] p2_select;
  logic         [LANES_UPD-1:0][SOURCES_FWD-1:0] p3_select;
  logic         [LANES_UPD-1:0]                  mid_valid;
  usk_fop_ctl_t [LANES_UPD-1:0]                  mid_ctl;
  logic         [LANES_UPD-1:0]                  mid_forward;
  logic         [LANES_UPD-1:0]                  out_valid;
  usk_fop_ctl_t [LANES_UPD-1:0]                  out_ctl;
  usk_frec_t    [LANES_UPD-1:0]                  out_rec;
  logic         [LANES_UPD-1:0][      PID_W-1:0] out_loser_pid;
  logic         [LANES_UPD-1:0][      PID_W-1:0] out_extra_pid;
  usk_frec_t    [LANES_UPD-1:0][    HISTORY-1:0] history_rec;
  usk_frec_t    [LANES_UPD-1:0]                  rd_rec;
  logic         [LANES_UPD-1:0]                  rd_double;
  logic         [LANES_UPD-1:0]                  wr_en;
  logic         [LANES_UPD-1:0][    LABEL_W-1:0] wr_label;
  usk_frec_t    [   VALUES-1:0]                  value_rec;
  logic         [   VALUES-1:0][      PID_W-1:0] value_pid;
  usk_frec_t    [LANES_UPD-1:0]                  chain_rec;
  logic         [LANES_UPD-1:0][      PID_W-1:0] chain_pid;

  assign p1_op = issued_op;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= '0;
      p2_valid <= '0;
      p3_valid <= '0;
    end else begin
      p1_valid <= issue_valid;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    p1_read   <= issue_read;
    p1_bank   <= issue_bank;
    p1_select <= issue_select;
    p2_op     <= p1_op;
    p2_select <= p1_select;
    for (int l = 0; l < LANES_UPD; l++) p3_ctl[l] <= p2_op[l].ctl;
    p3_select <= p2_select;
  end

  // A chained operation in p2 takes its loser's record from the value
  // register, or from the output stage in the cycle that register is filled
  always_comb begin
    for (int l = 0; l < LANES_UPD; l++) begin
      chain_rec[l] = value_rec[p2_op[l].ctl.value_in];
      chain_pid[l] = value_pid[p2_op[l].ctl.value_in];
      for (int k = 0; k < LANES_UPD; k++) begin
        if (out_valid[k] && out_ctl[k].kind == OP_LOSER &&
            out_ctl[k].value_out == p2_op[l].ctl.value_in) begin
          chain_rec[l] = out_rec[k];
          chain_pid[l] = out_loser_pid[k];
        end
      end
    end
  end

  for (genvar l = 0; l < LANES_UPD; l++) begin : g_lane
    usk_feat_apply u_apply (
        .clk          (clk),
        .rst_n        (rst_n),
        .prep_valid   (p2_valid[l]),
        .prep_ctl     (p2_op[l].ctl),
        .prep_select  (p2_select[l]),
        .prep_run     (p2_op[l].run),
        .chain_rec    (chain_rec[l]),
        .chain_pid    (chain_pid[l]),
        .in_valid     (p3_valid[l]),
        .in_ctl       (p3_ctl[l]),
        .ram_rec      (rd_rec[l]),
        .ram_double   (rd_double[l]),
        .lane_out_rec (out_rec),
        .lane_history (history_rec),
        .mid_valid    (mid_valid[l]),
        .mid_ctl      (mid_ctl[l]),
        .mid_forward  (mid_forward[l]),
        .out_valid    (out_valid[l]),
        .out_ctl      (out_ctl[l]),
        .out_rec      (out_rec[l]),
        .out_loser_pid(out_loser_pid[l]),
        .out_extra_pid(out_extra_pid[l]),
        .history_rec  (history_rec[l])
    );

    // The write of a label whose successor took the record from this lane's
    // last two stages is dropped, because the successor writes the combined
    // record later. A stream of updates to one label then leaves its bank
    // free for the reads queued behind it.
    logic taken_from_out;

    always_comb begin
      taken_from_out = 1'b0;
      for (int j = 0; j < LANES_UPD; j++) begin
        if (p3_valid[j] && op_writes(p3_ctl[j]) && p3_select[j][SRC_OUT+l]) begin
          taken_from_out = 1'b1;
        end
      end
    end

    assign wr_en[l] = out_valid[l] && op_writes(
        out_ctl[l]
    ) && !(mid_valid[l] && op_writes(
        mid_ctl[l]
    ) && mid_forward[l]) && !taken_from_out;
    assign wr_label[l] = out_ctl[l].label;
  end

  usk_feat_banks u_banks (
      .clk            (clk),
      .rst_n          (rst_n),
      .inject         (inject),
      .bank_rd_en     (bank_rd_en),
      .bank_rd_addr   (bank_rd_addr),
      .lane_read      (p1_valid & p1_read),
      .lane_bank      (p1_bank),
      .rd_rec         (rd_rec),
      .rd_double      (rd_double),
      .wr_en          (wr_en),
      .wr_label       (wr_label),
      .wr_rec         (out_rec),
      .bank_write     (bank_write),
      .bank_write_next(bank_write_next),
      .ecc_corr       (ecc_corr),
      .ecc_uncorr     (ecc_uncorr)
  );

  assign idle = queues_empty && p1_valid == '0 && p2_valid == '0 && p3_valid == '0 &&
      mid_valid == '0 && out_valid == '0;

  // ===========================================================================
  // Burst accumulator
  // ===========================================================================
  logic      [LANES_UPD-1:0] acc_valid;
  logic                      capture_valid;
  logic      [    PID_W-1:0] capture_pid;
  logic                      sum_valid;
  logic      [  VALUE_W-1:0] sum_value;
  usk_frec_t                 sum_rec;
  // Busy only matters to the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      acc_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    capture_valid = 1'b0;
    capture_pid   = PID_NONE;
    for (int l = 0; l < LANES_UPD; l++) begin
      acc_valid[l] = out_valid[l] && out_ctl[l].acc;
      if (out_valid[l] && out_ctl[l].capture) begin
        capture_valid = 1'b1;
        capture_pid   = out_rec[l].pid;
      end
    end
  end

  usk_feat_acc u_acc (
      .clk           (clk),
      .rst_n         (rst_n),
      .open_load     (open_load),
      .acc_sent      (acc_sent),
      .flush_sent    (flush_sent),
      .flush_value   (flush_value),
      .lane_valid    (acc_valid),
      .lane_rec      (out_rec),
      .capture_valid (capture_valid),
      .capture_pid   (capture_pid),
      .sum_valid     (sum_valid),
      .sum_value     (sum_value),
      .sum_rec       (sum_rec),
      .burst_done    (burst_done),
      .hot_valid     (hot_valid),
      .hot_valid_next(hot_valid_next),
      .hot_pid       (hot_pid),
      .busy          (acc_busy)
  );

  // ===========================================================================
  // Value registers between a loser and its chained operation
  // ===========================================================================
  // A plain loser fills its register from its lane, and a burst's sum fills
  // the flush's register from the accumulator
  always_comb begin
    value_filling = '0;
    value_release = '0;
    for (int l = 0; l < LANES_UPD; l++) begin
      if (p2_valid[l] && p2_op[l].ctl.kind == OP_LOSER) begin
        value_filling[p2_op[l].ctl.value_out] = 1'b1;
      end
      if (p3_valid[l] && p3_ctl[l].chain) value_release[p3_ctl[l].value_in] = 1'b1;
    end
    if (sum_valid) value_filling[sum_value] = 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES_UPD; l++) begin
      if (out_valid[l] && out_ctl[l].kind == OP_LOSER) begin
        value_rec[out_ctl[l].value_out] <= out_rec[l];
        value_pid[out_ctl[l].value_out] <= out_loser_pid[l];
      end
    end
    if (sum_valid) begin
      value_rec[sum_value] <= sum_rec;
      value_pid[sum_value] <= PID_NONE;
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  // Up to two closes and two links leave the lanes per cycle, and a frame
  // end is placed only when the lanes are empty. Dones enter the queue in
  // lane order.
  logic           [DONE_LANES-1:0]            lane_close;
  logic           [DONE_LANES-1:0]            done_push;
  usk_done_t      [DONE_LANES-1:0]            done_entry;
  usk_done_t      [DONE_LANES-1:0]            close_entry;
  logic                                       link_push;
  logic           [           1:0]            link_cancel;
  logic                                       link_pop;
  usk_link_pair_t                             link_entry;
  logic           [ LANES_UPD-1:0]            rob_fill;
  logic           [ LANES_UPD-1:0]            rob_fill_pair;
  logic           [ LANES_UPD-1:0][ROB_W-1:0] rob_fill_index;
  logic           [ LANES_UPD-1:0][PID_W-1:0] rob_fill_pid;
  // Waiting links only matter to the retirement stage
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       link_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  // The slot of a done comes from its close, which the labeler tags, so a
  // record with an uncorrectable word still reaches its own frame's ring
  always_comb begin
    for (int l = 0; l < LANES_UPD; l++) begin
      lane_close[l]           = out_valid[l] && out_ctl[l].kind == OP_CLOSE;
      close_entry[l]          = '0;
      close_entry[l].label    = out_ctl[l].label;
      close_entry[l].slot     = out_ctl[l].slot;
      close_entry[l].poison   = out_rec[l].poison;
      close_entry[l].feat     = out_rec[l].feat;
      close_entry[l].last_end = out_rec[l].last_end;
      close_entry[l].pid      = out_rec[l].pid;
    end
  end

  always_comb begin
    done_push[0]  = end_valid || lane_close != '0;
    done_push[1]  = lane_close == '1;
    done_entry[0] = lane_close[0] ? close_entry[0] : close_entry[1];
    done_entry[1] = close_entry[1];
    if (end_valid) begin
      done_entry[0]           = '0;
      done_entry[0].frame_end = 1'b1;
      done_entry[0].slot      = end_info.info.slot;
      done_entry[0].end_info  = end_info.info;
      done_entry[0].pid_count = end_info.pid_count;
    end
  end

  always_comb begin
    for (int l = 0; l < LANES_UPD; l++) begin
      rob_fill[l]       = out_valid[l] && out_ctl[l].limg;
      rob_fill_pair[l]  = out_valid[l] && out_ctl[l].limg_pair;
      rob_fill_index[l] = out_ctl[l].rob;
      rob_fill_pid[l]   = out_rec[l].pid;
    end
  end

  always_comb begin
    logic       loser_sent;
    logic       extra_sent;
    logic       folded_sent;
    logic [1:0] placed;
    logic [1:0] linking;
    link_entry = '0;
    placed     = '0;
    linking    = '0;
    for (int l = 0; l < LANES_UPD; l++) begin
      // Links of the losers an update took in, to the winner's ID. A folded
      // loser links its own ID to the burst's winner. A loser or winner
      // without an ID, or a frame without a label image, sends nothing.
      loser_sent = out_ctl[l].kind != OP_FOLD && out_ctl[l].link && slot_limg[out_rec[l].slot] &&
          out_rec[l].pid != PID_NONE && out_loser_pid[l] != PID_NONE;
      extra_sent = out_ctl[l].extra_link && slot_limg[out_rec[l].slot] &&
          out_rec[l].pid != PID_NONE && out_extra_pid[l] != PID_NONE;
      folded_sent = out_ctl[l].kind == OP_FOLD && slot_limg[out_rec[l].slot] &&
          out_rec[l].pid != PID_NONE && hot_pid != PID_NONE;
      if (LABEL_IMAGE && out_valid[l] && op_links(out_ctl[l])) begin
        linking = linking + 1'b1;
        if (loser_sent) begin
          link_entry.entry[placed[0]] = '{
              out_rec[l].slot,
              out_loser_pid[l],
              REMAP_ID,
              out_rec[l].pid
          };
          placed = placed + 1'b1;
        end
        if (extra_sent) begin
          link_entry.entry[placed[0]] = '{
              out_rec[l].slot,
              out_extra_pid[l],
              REMAP_ID,
              out_rec[l].pid
          };
          placed = placed + 1'b1;
        end
        if (folded_sent) begin
          link_entry.entry[placed[0]] = '{out_rec[l].slot, out_rec[l].pid, REMAP_ID, hot_pid};
          placed                      = placed + 1'b1;
        end
      end
    end
    link_push        = placed != '0;
    link_entry.valid = {placed == 2'd2, placed != '0};
    link_cancel      = linking - 2'(link_push);
  end

  assign link_release = 2'(link_pop) + link_cancel;

  usk_feat_retire #(
      .DONE_DEPTH(DONE_DEPTH),
      .LINK_DEPTH(LINK_DEPTH)
  ) u_retire (
      .clk           (clk),
      .rst_n         (rst_n),
      .rob_alloc     (rob_alloc),
      .rob_list      (rob_list),
      .rob_open      (open_load),
      .hot_valid     (hot_valid),
      .hot_pid       (hot_pid),
      .capture_valid (capture_valid),
      .capture_pid   (capture_pid),
      .rob_tail      (rob_tail),
      .rob_free      (rob_free),
      .rob_fill      (rob_fill),
      .rob_fill_pair (rob_fill_pair),
      .rob_fill_index(rob_fill_index),
      .rob_fill_pid  (rob_fill_pid),
      .done_push     (done_push),
      .done_entry    (done_entry),
      .done_pop      (done_pop),
      .link_push     (link_push),
      .link_entry    (link_entry),
      .link_pop      (link_pop),
      .link_pending  (link_pending),
      .done          (done),
      .limg          (limg)
  );

endmodule
