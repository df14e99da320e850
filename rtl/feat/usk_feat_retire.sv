// =============================================================================
// usk_feat_retire.sv : in-order label image runs, links and dones
// =============================================================================

module usk_feat_retire
  import usk_pkg::*;
  import usk_feat_pkg::*;
#(
    parameter int unsigned DONE_DEPTH = 8,
    parameter int unsigned LINK_DEPTH = 8
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic             [ROB_ALLOC_W-1:0]            rob_alloc,
    // The count comes as rob_alloc, which is zero unless the transfer is taken
    /* verilator lint_off UNUSEDSIGNAL */
    input  usk_rob_list_t                                 rob_list,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          rob_open,
    input  logic                                          hot_valid,
    input  logic             [      PID_W-1:0]            hot_pid,
    input  logic                                          capture_valid,
    input  logic             [      PID_W-1:0]            capture_pid,
    output logic             [      ROB_W-1:0]            rob_tail,
    output logic             [        ROB_W:0]            rob_free,
    input  logic             [  LANES_UPD-1:0]            rob_fill,
    input  logic             [  LANES_UPD-1:0]            rob_fill_pair,
    input  logic             [  LANES_UPD-1:0][ROB_W-1:0] rob_fill_index,
    input  logic             [  LANES_UPD-1:0][PID_W-1:0] rob_fill_pid,
    input  logic                                          done_push,
    input  usk_done_t                                     done_entry,
    output logic                                          done_pop,
    input  logic                                          link_push,
    input  usk_link_pair_t                                link_entry,
    output logic                                          link_pop,
    output logic                                          link_pending,
           usk_done_if.src                                done,
           usk_limg_if.store                              limg
);

  localparam int unsigned DONE_COUNT_W = $clog2(DONE_DEPTH + 1);
  localparam int unsigned LINK_COUNT_W = $clog2(LINK_DEPTH + 1);

  // ===========================================================================
  // Run retirement
  // ===========================================================================
  // Runs leave in operation order, two a cycle, once their ID is known. A
  // progress mark or frame end is known when it is placed. The pair offered on the port is
  // held in registers until taken, and the next pair moves into them as it
  // is taken. A run folded into a burst takes the winner's ID, at once if
  // the burst has it, or else when the burst's capture brings it back.
  usk_limg_run_t [ROB_DEPTH-1:0] rob;
  logic          [ROB_DEPTH-1:0] filled;
  logic          [ROB_DEPTH-1:0] wait_hot;
  logic          [    ROB_W-1:0] rob_head;
  logic          [      ROB_W:0] rob_used;
  logic          [LANES_UPD-1:0] ready_pair;
  logic          [LANES_UPD-1:0] offer_valid;
  usk_limg_run_t [LANES_UPD-1:0] offer;
  logic                          offer_load;
  logic          [      ROB_W:0] allocated;
  logic          [      ROB_W:0] retired;
  logic                          hot_now;
  logic          [    PID_W-1:0] hot_now_pid;

  always_comb begin
    ready_pair[0] = rob_used != '0 && filled[rob_head];
    ready_pair[1] = ready_pair[0] && rob_used > (ROB_W + 1)'(1) && filled[rob_head+ROB_W'(1)];
  end

  assign offer_load  = offer_valid == '0 || limg.run_ready;
  assign allocated   = (ROB_W + 1)'(rob_alloc);
  assign retired     = offer_load ? (ROB_W + 1)'(ready_pair[0]) + (ROB_W + 1)'(ready_pair[1]) : '0;
  assign rob_free    = (ROB_W + 1)'(ROB_DEPTH) - rob_used;
  assign hot_now     = capture_valid || (hot_valid && !rob_open);
  assign hot_now_pid = capture_valid ? capture_pid : hot_pid;

  logic [ROB_DEPTH-1:0] filled_next;
  logic [ROB_DEPTH-1:0] wait_hot_next;

  always_comb begin
    filled_next   = filled;
    wait_hot_next = wait_hot;
    if (capture_valid) begin
      filled_next   = filled | wait_hot;
      wait_hot_next = '0;
    end
    for (int l = 0; l < LANES_UPD; l++) begin
      if (offer_load && ready_pair[l]) filled_next[rob_head+ROB_W'(l)] = 1'b0;
    end
    for (int l = 0; l < LANES_UPD; l++) begin
      if (rob_fill[l]) filled_next[rob_fill_index[l]] = 1'b1;
      if (rob_fill_pair[l]) filled_next[rob_fill_index[l]+ROB_W'(1)] = 1'b1;
    end
    for (int i = 0; i < ROB_ALLOC; i++) begin
      if (ROB_ALLOC_W'(i) < rob_alloc) begin
        filled_next[rob_tail+ROB_W'(i)] = rob_list.entry[i].frame_end ||
            rob_list.entry[i].mark || (rob_list.hot[i] && hot_now);
        wait_hot_next[rob_tail+ROB_W'(i)] = rob_list.hot[i] && !hot_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rob_head    <= '0;
      rob_tail    <= '0;
      rob_used    <= '0;
      offer_valid <= '0;
      filled      <= '0;
      wait_hot    <= '0;
    end else begin
      rob_head <= rob_head + ROB_W'(retired);
      rob_tail <= rob_tail + ROB_W'(allocated);
      rob_used <= rob_used + allocated - retired;
      if (offer_load) offer_valid <= ready_pair;
      filled   <= filled_next;
      wait_hot <= wait_hot_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ROB_ALLOC; i++) begin
      if (ROB_ALLOC_W'(i) < rob_alloc) begin
        rob[rob_tail+ROB_W'(i)]     <= rob_list.entry[i];
        rob[rob_tail+ROB_W'(i)].pid <= rob_list.hot[i] ? hot_now_pid : '0;
      end
    end
    for (int l = 0; l < LANES_UPD; l++) begin
      if (rob_fill[l]) rob[rob_fill_index[l]].pid <= rob_fill_pid[l];
      if (rob_fill_pair[l]) rob[rob_fill_index[l]+ROB_W'(1)].pid <= rob_fill_pid[l];
    end
    if (capture_valid) begin
      for (int e = 0; e < ROB_DEPTH; e++) begin
        if (wait_hot[e]) rob[e].pid <= capture_pid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (offer_load) begin
      offer[0] <= rob[rob_head];
      offer[1] <= rob[rob_head+ROB_W'(1)];
    end
  end

  assign limg.run_valid = offer_valid;
  assign limg.run       = offer;

  // ===========================================================================
  // Links
  // ===========================================================================
  // Dispatch holds a credit for every entry, so neither queue is ever full
  // when pushed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              link_push_ready;
  logic           [LINK_COUNT_W-1:0] link_count;
  logic                              done_push_ready;
  logic           [DONE_COUNT_W-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              link_out_valid;
  usk_link_pair_t                    link_out;

  usk_fifo #(
      .WIDTH($bits(usk_link_pair_t)),
      .DEPTH(LINK_DEPTH)
  ) u_link_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (link_push),
      .in_ready (link_push_ready),
      .in_data  (link_entry),
      .out_valid(link_out_valid),
      .out_ready(limg.link_ready),
      .out_data (link_out),
      .count    (link_count)
  );

  assign limg.link_valid = link_out_valid ? link_out.valid : '0;
  assign limg.link       = link_out.entry;
  assign link_pop        = link_out_valid && limg.link_ready;
  assign link_pending    = link_out_valid;

  // ===========================================================================
  // Dones
  // ===========================================================================
  // A done is first offered only when every link before it has been taken,
  // and then held until taken
  logic            done_out_valid;
  logic            done_out_ready;
  logic            done_offered;
  usk_done_store_t done_out;

  usk_fifo #(
      .WIDTH(DONE_STORE_W),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push),
      .in_ready (done_push_ready),
      .in_data  (done_store(done_entry)),
      .out_valid(done_out_valid),
      .out_ready(done_out_ready),
      .out_data (done_out),
      .count    (done_count)
  );

  assign done.data = done_load(done_out);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_offered <= 1'b0;
    end else if (done.valid) begin
      done_offered <= !done.ready;
    end
  end

  assign done.valid     = done_out_valid && (done_offered || !link_out_valid);
  assign done_out_ready = done.ready && (done_offered || !link_out_valid);
  assign done_pop       = done.valid && done.ready;

endmodule
