// =============================================================================
// usk_feature_store_chk.sv : feature store handshake and hazard checks
// =============================================================================

module usk_feature_store_chk
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 featop_valid,
    input logic                                                 featop_ready,
    input usk_featop_t                                          featop_data,
    input logic            [ DONE_LANES-1:0]                    done_valid,
    input logic                                                 done_ready,
    input usk_done_t       [ DONE_LANES-1:0]                    done_data,
    input logic            [            1:0]                    run_valid,
    input logic                                                 run_ready,
    input usk_limg_run_t   [            1:0]                    run_data,
    input logic            [            1:0]                    link_valid,
    input logic                                                 link_ready,
    input usk_remap_t      [            1:0]                    link_data,
    input logic            [      BANKS-1:0]                    bank_rd_en,
    input logic            [      BANKS-1:0]                    bank_write,
    input logic            [  LANES_UPD-1:0]                    lane_read,
    input logic            [  LANES_UPD-1:0][      LABEL_W-1:0] issue_label,
    input logic            [  LANES_UPD-1:0]                    p1_valid,
    input usk_fop_ctl_t    [  LANES_UPD-1:0]                    p1_ctl,
    input logic            [  LANES_UPD-1:0]                    p2_valid,
    input usk_fop_ctl_t    [  LANES_UPD-1:0]                    p2_ctl,
    input logic            [  LANES_UPD-1:0]                    p3_valid,
    input usk_fop_ctl_t    [  LANES_UPD-1:0]                    p3_ctl,
    input logic            [  LANES_UPD-1:0][  SOURCES_FWD-1:0] p3_select,
    input logic            [  LANES_UPD-1:0]                    mid_valid,
    input usk_fop_ctl_t    [  LANES_UPD-1:0]                    mid_ctl,
    input logic            [  LANES_UPD-1:0]                    out_valid,
    input usk_fop_ctl_t    [  LANES_UPD-1:0]                    out_ctl,
    input logic            [  LANES_UPD-1:0]                    wr_en,
    input logic            [  LANES_UPD-1:0][      LABEL_W-1:0] wr_label,
    input usk_done_store_t [            1:0][   DONE_LANES-1:0] done_pair,
    input logic            [            1:0][   DONE_LANES-1:0] done_pair_full,
    input logic                                                 done_pair_read,
    input usk_limg_run_t   [            1:0][              1:0] run_pair,
    input logic            [            1:0][              1:0] run_pair_full,
    input logic                                                 run_pair_read,
    input logic                                                 end_valid,
    input logic            [ DONE_LANES-1:0]                    done_push,
    input logic                                                 done_push_ready,
    input logic            [        ROB_W:0]                    rob_free,
    input logic            [      BANKS-1:0][QUEUE_COUNT_W-1:0] queue_count,
    input logic            [      BANKS-1:0][  QUEUE_PTR_W-1:0] read_ptr,
    input usk_fop_t        [      BANKS-1:0][  QUEUE_DEPTH-1:0] entries,
    input usk_fop_ctl_t    [      BANKS-1:0]                    head_ctl,
    input logic            [      BANKS-1:0][    WRITE_DELAY:1] head_match,
    input logic            [      BANKS-1:0]                    head_ready,
    input logic            [     VALUES-1:0]                    value_ready,
    input usk_fop_t        [  LANES_UPD-1:0]                    p1_op,
    input logic                                                 hot_valid,
    input logic                                                 sum_valid,
    input logic            [    VALUE_W-1:0]                    sum_value,
    input logic            [  LANES_UPD-1:0]                    acc_valid,
    input logic            [ACC_COUNT_W-1:0]                    acc_outstanding,
    input logic                                                 open_load,
    input logic                                                 acc_busy
);

  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_featop_stable :
  assert property (@(posedge clk) featop_valid && !featop_ready |=> featop_valid && $stable(
      featop_data
  ))
  else $error("featop changed while held");

  a_done_stable :
  assert property (@(posedge clk) done_valid != '0 && !done_ready |=> $stable(
      done_valid
  ) && $stable(
      done_data[0]
  ) && (!done_valid[1] || $stable(
      done_data[1]
  )))
  else $error("dones changed while held");

  a_done_order :
  assert property (@(posedge clk) done_valid[1] |-> done_valid[0])
  else $error("done on lane 1 alone");

  a_done_end_alone :
  assert property (@(posedge clk) done_valid[0] && done_data[0].frame_end |-> !done_valid[1])
  else $error("frame end shares its transfer");

  a_done_end_lane :
  assert property (@(posedge clk) done_valid[1] |-> !done_data[1].frame_end)
  else $error("frame end on lane 1");

  a_run_stable :
  assert property (@(posedge clk) run_valid != '0 && !run_ready |=> $stable(
      run_valid
  ) && $stable(
      run_data[0]
  ) && (!run_valid[1] || $stable(
      run_data[1]
  )))
  else $error("label image runs changed while held");

  a_run_order :
  assert property (@(posedge clk) run_valid[1] |-> run_valid[0])
  else $error("label image run on lane 1 alone");

  a_link_stable :
  assert property (@(posedge clk) link_valid != '0 && !link_ready |=> $stable(
      link_valid
  ) && $stable(
      link_data
  ))
  else $error("links changed while held");

  a_done_room :
  assert property (@(posedge clk) done_push != '0 |-> done_push_ready)
  else $error("done queue overflow");

  a_rob_bound :
  assert property (@(posedge clk) rob_free <= (ROB_W + 1)'(ROB_DEPTH))
  else $error("run retirement buffer overflow");

  // ===========================================================================
  // Output pair queues
  // ===========================================================================
  // The done and run ports each show the pair register at a read pointer. A
  // full register is never loaded and only its transfer empties it, the
  // pointer moves exactly on a transfer, and pairs leave in the order they
  // were formed. Each pair is numbered as its lane 0 fills.
  localparam int unsigned ORDER_W = 4;

  logic                            done_move;
  logic [        1:0]              done_was_full;
  logic [        1:0]              done_fresh;
  logic [        1:0][ORDER_W-1:0] done_order;
  logic [        1:0][ORDER_W-1:0] done_number;
  logic [ORDER_W-1:0]              done_formed;
  logic [ORDER_W-1:0]              done_left;
  logic                            run_move;
  logic [        1:0]              run_was_full;
  logic [        1:0]              run_fresh;
  logic [        1:0]              run_open;
  logic [        1:0][ORDER_W-1:0] run_order;
  logic [        1:0][ORDER_W-1:0] run_number;
  logic [ORDER_W-1:0]              run_formed;
  logic [ORDER_W-1:0]              run_left;

  assign done_move = done_valid[0] && done_ready;
  assign run_move  = run_valid[0] && run_ready;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      done_fresh[p]  = done_pair_full[p][0] && !done_was_full[p];
      done_number[p] = done_fresh[p] ? done_formed : done_order[p];
      run_fresh[p]   = run_pair_full[p][0] && !run_was_full[p];
      run_number[p]  = run_fresh[p] ? run_formed : run_order[p];
      run_open[p]    = run_pair_read != 1'(p) && run_pair_full[p] == 2'b01;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_was_full <= '0;
      done_formed   <= '0;
      done_left     <= '0;
      run_was_full  <= '0;
      run_formed    <= '0;
      run_left      <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        done_was_full[p] <= done_pair_full[p][0];
        run_was_full[p]  <= run_pair_full[p][0];
      end
      done_formed <= done_formed + ORDER_W'(done_fresh != '0);
      done_left   <= done_left + ORDER_W'(done_move);
      run_formed  <= run_formed + ORDER_W'(run_fresh != '0);
      run_left    <= run_left + ORDER_W'(run_move);
    end
    done_order <= done_number;
    run_order  <= run_number;
  end

  for (genvar p = 0; p < 2; p++) begin : g_pair
    a_done_pair_load :
    assert property (@(posedge clk) done_pair_full[p][0] |=> $stable(done_pair[p]))
    else $error("done pair register %0d loaded while full", p);

    a_done_pair_empty :
    assert property (@(posedge clk) done_pair_full[p][0] |=> done_pair_full[p] == ($past(
        done_move && done_pair_read == 1'(p)
    ) ? '0 : $past(
        done_pair_full[p]
    )))
    else $error("done pair register %0d changed without its transfer", p);

    // A half-full pair behind the read pointer may still fill its lane 1
    for (genvar l = 0; l < 2; l++) begin : g_lane
      a_run_pair_load :
      assert property (@(posedge clk) run_pair_full[p][l] |=> $stable(run_pair[p][l]))
      else $error("run pair register %0d lane %0d loaded while full", p, l);
    end

    a_run_pair_empty :
    assert property (@(posedge clk) run_pair_full[p][0] |=> (run_pair_full[p] == '0) == $past(
        run_move && run_pair_read == 1'(p)
    ))
    else $error("run pair register %0d emptied without its transfer, or kept on it", p);

    a_run_pair_held :
    assert property (@(posedge clk) run_pair_full[p][0] && !run_open[p] |=> $stable(
        run_pair_full[p]
    ) || run_pair_full[p] == '0)
    else $error("run pair register %0d changed its lanes while held", p);
  end

  a_done_pair_lanes :
  assert property (@(posedge clk) done_valid != '0 |-> done_valid == done_pair_full[done_pair_read])
  else $error("done port differs from the pair at the read pointer");

  a_done_pair_head :
  assert property (@(posedge clk) done_pair_full[!done_pair_read][0] |->
      done_pair_full[done_pair_read][0])
  else $error("done pair waits behind an empty read pointer");

  a_done_pair_read :
  assert property (@(posedge clk) ##1 $changed(done_pair_read) == $past(done_move))
  else $error("done read pointer moved without a transfer, or stayed on one");

  a_done_pair_fresh :
  assert property (@(posedge clk) $onehot0(done_fresh))
  else $error("two done pairs formed in one cycle");

  a_done_pair_order :
  assert property (@(posedge clk) done_move |-> done_number[done_pair_read] == done_left)
  else $error("done pair left out of its formation order");

  a_run_pair_lanes :
  assert property (@(posedge clk) run_valid == run_pair_full[run_pair_read])
  else $error("run port differs from the pair at the read pointer");

  a_run_pair_head :
  assert property (@(posedge clk) run_pair_full[!run_pair_read][0] |->
      run_pair_full[run_pair_read][0])
  else $error("run pair waits behind an empty read pointer");

  a_run_pair_read :
  assert property (@(posedge clk) ##1 $changed(run_pair_read) == $past(run_move))
  else $error("run read pointer moved without a transfer, or stayed on one");

  a_run_pair_fresh :
  assert property (@(posedge clk) $onehot0(run_fresh))
  else $error("two run pairs formed in one cycle");

  a_run_pair_order :
  assert property (@(posedge clk) run_move |-> run_number[run_pair_read] == run_left)
  else $error("run pair left out of its formation order");

  // ===========================================================================
  // RAM ports and hazards
  // ===========================================================================
  a_bank_port :
  assert property (@(posedge clk) (bank_rd_en & bank_write) == '0)
  else $error("read and write of one bank in one cycle");

  // The banks keep one lane's write per bank, so a second write to the same
  // bank in that cycle would be lost
  logic bank_write_clash;

  always_comb begin
    bank_write_clash = 1'b0;
    for (int l = 0; l < LANES_UPD; l++) begin
      for (int k = l + 1; k < LANES_UPD; k++) begin
        if (wr_en[l] && wr_en[k] && wr_label[l][BANK_W-1:0] == wr_label[k][BANK_W-1:0]) begin
          bank_write_clash = 1'b1;
        end
      end
    end
  end

  a_bank_write :
  assert property (@(posedge clk) !bank_write_clash)
  else $error("two lanes write bank %0d in one cycle", wr_label[0][BANK_W-1:0]);

  // A label is never read from its bank while a write of it is in flight
  logic [LANES_UPD-1:0]              wb_valid;
  logic [LANES_UPD-1:0][LABEL_W-1:0] wb_label;
  logic [LANES_UPD-1:0]              read_in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid <= '0;
    end else begin
      wb_valid <= wr_en;
    end
    for (int l = 0; l < LANES_UPD; l++) wb_label[l] <= out_ctl[l].label;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic writer(input logic valid, input usk_fop_ctl_t ctl,
                                  input logic [LABEL_W-1:0] label);
    return valid && op_writes(ctl) && ctl.label == label;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int r = 0; r < LANES_UPD; r++) begin
      read_in_flight[r] = 1'b0;
      for (int l = 0; l < LANES_UPD; l++) begin
        if (writer(
                p1_valid[l], p1_ctl[l], issue_label[r]
            ) || writer(
                p2_valid[l], p2_ctl[l], issue_label[r]
            ) || writer(
                p3_valid[l], p3_ctl[l], issue_label[r]
            ) || writer(
                mid_valid[l], mid_ctl[l], issue_label[r]
            ) || writer(
                out_valid[l], out_ctl[l], issue_label[r]
            ) || (wb_valid[l] && wb_label[l] == issue_label[r])) begin
          read_in_flight[r] = 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < LANES_UPD; r++) begin : g_read
    a_read_after_write :
    assert property (@(posedge clk) lane_read[r] |-> !read_in_flight[r])
    else $error("label %0d read with its write in flight", issue_label[r]);

    // Every update that needs the old record gets it from exactly one place,
    // its bank or one forwarding source
    logic [3:1] read_delay;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_delay <= '0;
      end else begin
        read_delay <= {read_delay[2:1], lane_read[r]};
      end
    end

    a_one_source :
    assert property (@(posedge clk) p3_valid[r] |-> $onehot0(
        p3_select[r]
    ) && (op_uses_old(
        p3_ctl[r].kind, p3_ctl[r].fresh
    ) ? (read_delay[3] ^ |p3_select[r]) : !read_delay[3] && p3_select[r] == '0))
    else $error("update without exactly one old record");
  end

  // ===========================================================================
  // Prepared heads
  // ===========================================================================
  // Each bank keeps a copy of its head's control word, the head's matches
  // against the recent writes and its readiness, all set up a cycle ahead.
  // They must agree with the queue and with readiness worked out afresh.
  for (genvar b = 0; b < BANKS; b++) begin : g_head
    logic direct_ready;

    assign direct_ready = queue_count[b] != '0 && !(op_uses_old(
        head_ctl[b].kind, head_ctl[b].fresh
    ) && head_match[b] == '0 && bank_write[b]) &&
        (!head_ctl[b].chain || value_ready[head_ctl[b].value_in]) &&
        !(LABEL_IMAGE && head_ctl[b].kind == OP_FOLD && !hot_valid);

    a_head_copy :
    assert property (@(posedge clk)
        queue_count[b] != '0 |-> head_ctl[b] == entries[b][read_ptr[b]].ctl)
    else $error("bank %0d head copy differs from its queue", b);

    a_head_ready :
    assert property (@(posedge clk) head_ready[b] == direct_ready)
    else $error("bank %0d readiness prepared wrongly", b);
  end

  // An issued operation is read from its queue one cycle later, and must
  // still be the one issued
  logic [LANES_UPD-1:0][LABEL_W-1:0] issued_label;

  always_ff @(posedge clk) issued_label <= issue_label;

  for (genvar l = 0; l < LANES_UPD; l++) begin : g_issued
    a_issued_entry :
    assert property (@(posedge clk) p1_valid[l] |-> p1_op[l].ctl.label == issued_label[l])
    else $error("lane %0d read another entry than it issued", l);
  end

  // ===========================================================================
  // Value registers
  // ===========================================================================
  // A chained operation reads a value register only after its loser filled it
  logic [VALUES-1:0] value_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_full <= '0;
    end else begin
      for (int l = 0; l < LANES_UPD; l++) begin
        if (p3_valid[l] && p3_ctl[l].chain) value_full[p3_ctl[l].value_in] <= 1'b0;
      end
      for (int l = 0; l < LANES_UPD; l++) begin
        if (out_valid[l] && out_ctl[l].kind == OP_LOSER) value_full[out_ctl[l].value_out] <= 1'b1;
      end
      if (sum_valid) value_full[sum_value] <= 1'b1;
    end
  end

  for (genvar l = 0; l < LANES_UPD; l++) begin : g_value
    a_value_filled :
    assert property (@(posedge clk)
        p3_valid[l] && p3_ctl[l].chain |-> value_full[p3_ctl[l].value_in])
    else $error("chained update of label %0d before its loser", p3_ctl[l].label);
  end

  // ===========================================================================
  // Bursts
  // ===========================================================================
  // A folded operation never writes its bank, every result that reaches the
  // accumulator was counted at dispatch, a burst opens only with the
  // accumulator free, and no cycle's results carry more than two links
  logic [2:0] links_out;

  always_comb begin
    links_out = '0;
    for (int l = 0; l < LANES_UPD; l++) begin
      if (LABEL_IMAGE && out_valid[l] && out_ctl[l].kind == OP_FOLD) links_out += 3'd1;
      if (LABEL_IMAGE && out_valid[l] && out_ctl[l].kind != OP_FOLD) begin
        links_out += 3'(out_ctl[l].link) + 3'(out_ctl[l].extra_link);
      end
    end
  end

  for (genvar l = 0; l < LANES_UPD; l++) begin : g_fold
    a_fold_no_write :
    assert property (@(posedge clk) wr_en[l] |-> !out_ctl[l].acc)
    else $error("folded operation of label %0d wrote its bank", out_ctl[l].label);
  end

  a_acc_counted :
  assert property (@(posedge clk) acc_valid != '0 |-> acc_outstanding >= ACC_COUNT_W'($countones(
      acc_valid
  )))
  else $error("accumulator result without a dispatched operation");

  a_open_free :
  assert property (@(posedge clk) open_load |-> !acc_busy)
  else $error("burst opened while the accumulator is busy");

  a_link_count :
  assert property (@(posedge clk) links_out <= 3'd2)
  else $error("more than two links leave the lanes in one cycle");

  // ===========================================================================
  // One done per close or frame end
  // ===========================================================================
  // Both lanes may close in one cycle, and their dones enter the queue in
  // lane order. A frame end leaves the lanes only when they are empty.
  localparam int unsigned OWED_W = 16;
  logic [   OWED_W-1:0] owed;
  logic [          2:0] accepted;
  logic [          1:0] offered;
  logic [LANES_UPD-1:0] lane_close;

  always_comb begin
    accepted = 3'(featop_data.frame_end_valid);
    for (int i = 0; i < FEAT_CLOSE_LANES; i++) accepted += 3'(featop_data.close_valid[i]);
    offered = 2'(done_valid[0]) + 2'(done_valid[1]);
    for (int l = 0; l < LANES_UPD; l++) lane_close[l] = out_valid[l] && out_ctl[l].kind == OP_CLOSE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + ((featop_valid && featop_ready) ? OWED_W'(accepted) : '0) -
          (done_ready ? OWED_W'(offered) : '0);
    end
  end

  a_done_owed :
  assert property (@(posedge clk) done_valid != '0 |-> owed >= OWED_W'(offered))
  else $error("done without a close");

  // Each slot's closes are counted until their dones are taken, and a frame
  // end leaves only once every close of its slot has
  logic [     SLOTS-1:0][OWED_W-1:0] slot_owed;
  logic [     SLOTS-1:0][OWED_W-1:0] slot_owed_next;
  logic [DONE_LANES-1:0]             done_take;
  logic                              end_take;
  logic [    SLOT_W-1:0]             end_slot;

  assign done_take = done_valid & {DONE_LANES{done_ready}};
  assign end_take  = done_take[0] && done_data[0].frame_end;
  assign end_slot  = done_data[0].slot;

  always_comb begin
    slot_owed_next = slot_owed;
    if (featop_valid && featop_ready) begin
      for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
        if (featop_data.close_valid[i]) begin
          slot_owed_next[featop_data.close[i].slot] += OWED_W'(1);
        end
      end
    end
    for (int l = 0; l < DONE_LANES; l++) begin
      if (done_take[l] && !done_data[l].frame_end) begin
        slot_owed_next[done_data[l].slot] -= OWED_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_owed <= '0;
    end else begin
      slot_owed <= slot_owed_next;
    end
  end

  for (genvar l = 0; l < DONE_LANES; l++) begin : g_slot_owed
    a_done_slot_owed :
    assert property (@(posedge clk)
        done_take[l] && !done_data[l].frame_end |-> slot_owed[done_data[l].slot] != '0)
    else $error("slot %0d done without a close", done_data[l].slot);
  end

  // verilog_format: off
  a_end_after_dones :
  assert property (@(posedge clk) end_take |-> slot_owed[end_slot] == '0)
  else $error("slot %0d frame end leaves with %0d dones missing", end_slot,
              $sampled(slot_owed[end_slot]));
  // verilog_format: on

  // A done pair is first offered only once every link pushed before it has
  // been taken, so a merge's link entry reaches the label image before the
  // done of its winner
  logic done_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_held <= 1'b0;
    end else begin
      done_held <= done_valid[0] && !done_ready;
    end
  end

  a_done_after_links :
  assert property (@(posedge clk) done_valid[0] && !done_held |-> link_valid == '0)
  else $error("done pair offered while a link waits for the label image");

  a_done_push :
  assert property (@(posedge clk) $countones(
      done_push
  ) == $countones(
      lane_close
  ) + 32'(end_valid) && (!done_push[1] || done_push[0]))
  else $error("dones pushed differ from the closes leaving the lanes");

  a_end_alone :
  assert property (@(posedge clk) end_valid |-> lane_close == '0)
  else $error("frame end placed beside a close");

  c_two_closes :
  cover property (@(posedge clk) lane_close == '1);

  c_two_dones :
  cover property (@(posedge clk) done_valid == '1 && done_ready);

endmodule
