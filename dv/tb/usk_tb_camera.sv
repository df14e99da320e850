// =============================================================================
// usk_tb_camera.sv : camera stream model with blanking and faults
// =============================================================================

module usk_tb_camera #(
    parameter int CAMERA = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        tvalid,
    input  logic        tready,
    output logic [47:0] tdata,
    output logic        tuser,
    output logic        tlast
);
  import usk_tb_pkg::*;

  mailbox #(usk_tb_frame) jobs = new();
  usk_tb_frame            current;
  longint unsigned        cycle = 0;
  longint unsigned        stall_cycles = 0;
  longint unsigned        beats = 0;
  bit                     idle = 1;
  logic                   next_tvalid = 1'b0;
  logic                   next_tuser = 1'b0;
  logic                   next_tlast = 1'b0;
  logic            [47:0] next_tdata = '0;

  // The tasks set next_* with blocking writes and the pins follow at the
  // falling edge. Verilator with timing does not let the last of two
  // nonblocking writes in one step win, which lost a frame's first beat.
  always @(negedge clk) begin
    tvalid <= next_tvalid;
    tuser  <= next_tuser;
    tlast  <= next_tlast;
    tdata  <= next_tdata;
  end

  // ===========================================================================
  // Counters
  // ===========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && tvalid && !tready) stall_cycles <= stall_cycles + 1;
  end

  // ===========================================================================
  // Beat and blanking
  // ===========================================================================
  task automatic send_beat(input logic [47:0] data, input logic user, input logic last,
                           output longint unsigned when);
    next_tvalid = 1'b1;
    next_tdata  = data;
    next_tuser  = user;
    next_tlast  = last;
    @(posedge clk);
    while (!tready) @(posedge clk);
    when  = cycle;
    beats = beats + 1;
  endtask

  task automatic blank(int unsigned cycles);
    if (cycles == 0) return;
    next_tvalid = 1'b0;
    next_tuser  = 1'b0;
    next_tlast  = 1'b0;
    next_tdata  = 'x;
    repeat (cycles) @(posedge clk);
  endtask

  // ===========================================================================
  // Frame
  // ===========================================================================
  task automatic send_frame(usk_tb_frame job);
    int unsigned            bpl;
    int unsigned            count;
    longint unsigned        when;
    logic            [47:0] data;

    bpl           = job.beats_per_line();
    job.beat_time = new[bpl * job.height];
    for (int y = 0; y < int'(job.height); y++) begin
      count = bpl;
      if (job.fault == FAULT_EARLY_SOF && y == int'(job.fault_row)) return;
      if (job.fault == FAULT_SHORT && y == int'(job.fault_row)) count = job.fault_beats;
      if (job.fault == FAULT_LONG && y == int'(job.fault_row)) count = bpl + job.fault_beats;

      for (int b = 0; b < int'(count); b++) begin
        if (job.fault == FAULT_STALL && y == int'(job.fault_row) && b == int'(job.fault_beats)) begin
          blank(job.fault_cycles);
          return;
        end
        for (int lane = 0; lane < 4; lane++) begin
          if (b < int'(bpl)) data[12*lane+:12] = job.pixel(4 * b + lane, y);
          else data[12*lane+:12] = 12'($urandom_range(4095, 0));
        end
        send_beat(data, y == 0 && b == 0 && job.fault != FAULT_NO_SOF, b == int'(count) - 1, when);
        if (b < int'(bpl)) job.beat_time[y*bpl+b] = when;
        if (job.gap_percent != 0 && $urandom_range(99, 0) < job.gap_percent)
          blank($urandom_range(3, 1));
      end
      if (job.fault == FAULT_SHORT && y == int'(job.fault_row) && !job.send_rest) return;
      blank($urandom_range(job.hblank_max, job.hblank_min));
    end

    // One line past the height
    if (job.fault == FAULT_EXTRA) begin
      for (int b = 0; b < int'(bpl); b++) begin
        data = {$urandom, $urandom};
        send_beat(data, 1'b0, b == int'(bpl) - 1, when);
      end
    end
  endtask

  task automatic run_jobs();
    forever begin
      usk_tb_frame job;
      idle = (jobs.num() == 0);
      jobs.get(job);
      idle    = 0;
      current = job;
      if (job.hold) begin
        next_tvalid = 1'b0;
        while (!(job.release_start)) @(posedge clk);
      end
      job.started = 1;
      send_frame(job);

      // A frame can end on a beat with no blanking after it (a cut line or
      // an extra line), and without a next job that beat would be offered
      // again. A next frame sent at once overrides these in the same step.
      next_tvalid = 1'b0;
      next_tuser  = 1'b0;
      next_tlast  = 1'b0;

      job.sent = 1;
      current  = null;
      blank(job.vblank);
    end
  endtask

  // ===========================================================================
  // Reset aborts the frame on the wire
  // ===========================================================================
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed + 101 * (CAMERA + 1));
    tvalid = 1'b0;
    tuser  = 1'b0;
    tlast  = 1'b0;
    tdata  = '0;
    forever begin
      wait (rst_n === 1'b1);
      fork
        run_jobs();
        @(negedge rst_n);
      join_any
      disable fork;
      next_tvalid = 1'b0;
      next_tuser  = 1'b0;
      next_tlast  = 1'b0;
      if (current != null) current.sent = 1;
      current = null;
      idle    = 1;
    end
  end

  // Drop every queued frame, used around a reset
  function void flush();
    usk_tb_frame job;
    while (jobs.try_get(job)) job.sent = 1;
  endfunction

endmodule
