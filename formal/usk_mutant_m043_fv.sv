// =============================================================================
// usk_mutant_m043_fv.sv : mutant wanted flag beside the relabel queue
// =============================================================================

module usk_mutant_m043_fv
  import usk_pkg::*;
  import usk_relabel_pkg::*;
#(
    parameter bit COPY = 1'b0
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rec_valid,
    input logic                        rec_ready,
    input usk_rec_entry_t              rec_data,
    input usk_slot_t      [ SLOTS-1:0] slot_info,
    input logic                        release_valid,
    input logic           [SLOT_W-1:0] release_slot,
    input logic                        publish_valid,
    input logic           [SLOT_W-1:0] publish_slot,
    input logic                        limg_start_valid,
    input logic           [SLOT_W-1:0] limg_start_slot,
    input logic                        pop
);

  // Reset in the first cycle, free afterwards
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  // ===========================================================================
  // Original queue
  // ===========================================================================
  usk_slot_if slots (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign slots.info = slot_info;
  assign rec.valid  = rec_valid;
  assign rec.ready  = rec_ready;
  assign rec.data   = rec_data;

  logic                                  head_valid;
  usk_relabel_job_t                      head_job;
  logic                                  head_aborted;
  logic             [RELABEL_JOBS_W-1:0] held;
  logic                                  drop_valid;
  logic             [         CAM_W-1:0] drop_cam;
  logic             [         SEQ_W-1:0] drop_seq;

  usk_relabel_queue u_original (
      .clk             (clk),
      .rst_n           (rst_n),
      .slots           (slots),
      .rec             (rec),
      .release_valid   (release_valid),
      .release_slot    (release_slot),
      .publish_valid   (publish_valid),
      .publish_slot    (publish_slot),
      .limg_start_valid(limg_start_valid),
      .limg_start_slot (limg_start_slot),
      .head_valid      (head_valid),
      .head_job        (head_job),
      .head_aborted    (head_aborted),
      .pop             (pop),
      .held            (held),
      .drop_valid      (drop_valid),
      .drop_cam        (drop_cam),
      .drop_seq        (drop_seq)
  );

  if (!COPY) begin : g_prove
    // =========================================================================
    // Mutant flags
    // =========================================================================
    // The mutant differs from the original only in the wanted flag that a
    // start event loads into stage 1, which then moves down to stage 4. These
    // registers take the mutant's assignments under the original's enables.
    // Where a stage holds a publication they agree with the original, and
    // push and drop read the flag of stage 4 only together with its
    // publication flag, so every other register of the mutant holds what
    // the original holds.
    logic mutant_ev1_wanted;
    logic mutant_ev2_wanted;
    logic mutant_ev3_wanted;
    logic mutant_ev4_wanted;

    always_ff @(posedge clk) begin
      if (publish_valid) begin
        mutant_ev1_wanted <= slot_info[publish_slot].ctx.label_image &&
            slot_info[publish_slot].ctx.relabel;
      end else if (u_original.start_take) begin
        mutant_ev1_wanted <= '1;
      end
      mutant_ev2_wanted <= mutant_ev1_wanted;
      mutant_ev3_wanted <= mutant_ev2_wanted;
      mutant_ev4_wanted <= mutant_ev3_wanted;
    end

    // The flags agree from the first cycle, as the two designs would start
    // from one state
    always_comb begin
      if (initial_cycle) begin
        assume (mutant_ev1_wanted == u_original.ev1_wanted);
        assume (mutant_ev2_wanted == u_original.ev2_wanted);
        assume (mutant_ev3_wanted == u_original.ev3_wanted);
        assume (mutant_ev4_wanted == u_original.ev4_wanted);
      end
    end

    always_comb begin
      if (u_original.ev1_publish) assert (mutant_ev1_wanted == u_original.ev1_wanted);
      if (u_original.ev2_publish) assert (mutant_ev2_wanted == u_original.ev2_wanted);
      if (u_original.ev3_publish) assert (mutant_ev3_wanted == u_original.ev3_wanted);
      if (u_original.ev4_publish) assert (mutant_ev4_wanted == u_original.ev4_wanted);
      assert ((u_original.ev4_publish && mutant_ev4_wanted) ==
              (u_original.ev4_publish && u_original.ev4_wanted));
    end

    // A start and a publication each reach stage 4 with the queue in use
    always_comb begin
      cover (u_original.ev4_valid && !u_original.ev4_publish && mutant_ev4_wanted &&
             !u_original.ev4_wanted && held != '0);
      cover (u_original.ev4_valid && u_original.ev4_publish && u_original.ev4_wanted && held != '0);
    end
  end else begin : g_copy
    // =========================================================================
    // Mutant copy from the same start state
    // =========================================================================
    logic                                  mutant_head_valid;
    usk_relabel_job_t                      mutant_head_job;
    logic                                  mutant_head_aborted;
    logic             [RELABEL_JOBS_W-1:0] mutant_held;
    logic                                  mutant_drop_valid;
    logic             [         CAM_W-1:0] mutant_drop_cam;
    logic             [         SEQ_W-1:0] mutant_drop_seq;

    usk_relabel_queue_mutant u_mutant (
        .clk             (clk),
        .rst_n           (rst_n),
        .slots           (slots),
        .rec             (rec),
        .release_valid   (release_valid),
        .release_slot    (release_slot),
        .publish_valid   (publish_valid),
        .publish_slot    (publish_slot),
        .limg_start_valid(limg_start_valid),
        .limg_start_slot (limg_start_slot),
        .head_valid      (mutant_head_valid),
        .head_job        (mutant_head_job),
        .head_aborted    (mutant_head_aborted),
        .pop             (pop),
        .held            (mutant_held),
        .drop_valid      (mutant_drop_valid),
        .drop_cam        (mutant_drop_cam),
        .drop_seq        (mutant_drop_seq)
    );

    always_comb begin
      assert (mutant_head_valid == head_valid);
      assert (mutant_head_job == head_job);
      assert (mutant_head_aborted == head_aborted);
      assert (mutant_held == held);
      assert (mutant_drop_valid == drop_valid);
      assert (mutant_drop_cam == drop_cam);
      assert (mutant_drop_seq == drop_seq);
    end
  end

endmodule
