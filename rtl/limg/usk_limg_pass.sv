// =============================================================================
// usk_limg_pass.sv : remap table resolve pass and table beats
// =============================================================================

module usk_limg_pass
  import usk_pkg::*;
  import usk_limg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic            req_valid,
    output logic            req_ready,
    input  usk_remap_pass_t req,

    input logic [BUFFERS-1:0] buffer_idle,

    output logic                                             pass_active,
    output logic             [BUFFER_W-1:0]                  pass_buffer,
    output logic             [   BANKS-1:0]                  pass_en,
    output logic                                             pass_we,
    output logic             [   BANKS-1:0][BANK_ADDR_W-1:0] pass_addr,
    output usk_remap_entry_t [   BANKS-1:0]                  pass_wdata,
    input  usk_remap_entry_t [   BANKS-1:0]                  pass_rdata,

    output logic           beat_valid,
    output usk_limg_beat_t beat,
    output logic           desc_valid,
    output usk_limg_desc_t desc,
    input  logic           space
);

  localparam logic [PID_W-1:0] BLANK = PID_NONE;
  // Same table block as the remap area of the relabel engine
  localparam int unsigned BLOCK_ENTRY_W = usk_relabel_pkg::REMAP_BLOCK_IDS_W;
  localparam int unsigned BLOCK_ENTRIES = 1 << BLOCK_ENTRY_W;
  localparam int unsigned BLOCK_BEATS_W = BLOCK_ENTRY_W - BANK_W;
  localparam logic [PID_COUNT_W-1:0] MAX_IDS = PID_COUNT_W'(PID_MAX_IDS);

  // ===========================================================================
  // States
  // ===========================================================================
  // One group of eight IDs, a bank row, is read, the IDs it names outside the
  // group are read one per bank and cycle, and the resolved group is written
  // back and sent as one table beat. Earlier groups are resolved already, so
  // a named ID is one read away.
  typedef enum logic [2:0] {
    P_IDLE,
    P_WAIT,
    P_READ,
    P_CAPTURE,
    P_TARGET,
    P_DRAIN,
    P_RESOLVE,
    P_EMPTY
  } pass_e;

  pass_e                                           state;
  logic             [     BUFFER_W-1:0]            frame_buffer;
  logic             [       SLOT_W-1:0]            frame_slot;
  logic             [        CAM_W-1:0]            frame_cam;
  logic             [  PID_COUNT_W-1:0]            ids;
  logic             [GROUP_COUNT_W-1:0]            groups;
  logic             [  BANK_ADDR_W-1:0]            group;
  logic             [   AXI_ADDR_W-1:0]            beat_addr;
  logic             [   AXI_ADDR_W-1:0]            burst_addr;
  logic             [  BURST_LEN_W-1:0]            burst_beats;

  // Entries of the group
  usk_remap_entry_t [        BANKS-1:0]            entry;
  logic             [        BANKS-1:0]            blank;
  logic             [        BANKS-1:0]            local_link;
  logic             [        BANKS-1:0]            need;
  logic             [        BANKS-1:0]            need_left;
  logic             [        BANKS-1:0][PID_W-1:0] target_value;

  // ===========================================================================
  // Frame setup
  // ===========================================================================
  // A count of 65,536 says that the frame asked for more IDs than exist, and
  // only IDs up to 65,533 were given. The table is a whole number of 64-byte
  // blocks, four beats each.
  logic             [  PID_COUNT_W-1:0]            req_ids;
  logic             [GROUP_COUNT_W-1:0]            req_groups;

  assign req_ids = (req.count > MAX_IDS) ? MAX_IDS : req.count;
  assign req_groups = GROUP_COUNT_W'(((req_ids + PID_COUNT_W'(BLOCK_ENTRIES - 1)) >> BLOCK_ENTRY_W)
                                    << BLOCK_BEATS_W);
  assign req_ready = state == P_IDLE;

  // ===========================================================================
  // Group decode
  // ===========================================================================
  // An ID past the frame's count is blank. A named ID inside the group is
  // resolved by pointer jumping, and one below the group is read. A named ID
  // that is not lower than its own ID is treated as blank.
  logic [BANKS-1:0] cap_blank;
  logic [BANKS-1:0] cap_local;
  logic [BANKS-1:0] cap_need;

  always_comb begin
    for (int j = 0; j < BANKS; j++) begin
      logic [PID_W-1:0] id;
      logic             is_link;
      id           = {group, BANK_W'(j)};
      is_link      = pass_rdata[j].kind == REMAP_ID;
      cap_blank[j] = PID_COUNT_W'(id) >= ids || (is_link && pass_rdata[j].value >= id);
      cap_local[j] = !cap_blank[j] && is_link && pass_rdata[j].value[PID_W-1:BANK_W] == group;
      cap_need[j]  = !cap_blank[j] && is_link && pass_rdata[j].value[PID_W-1:BANK_W] != group;
    end
  end

  // ===========================================================================
  // Reads of named IDs
  // ===========================================================================
  // Each bank serves the lowest waiting entry that names it. The read returns
  // a cycle later into that entry's value.
  logic [BANKS-1:0]             pick_valid;
  logic [BANKS-1:0][BANK_W-1:0] pick_entry;
  logic [BANKS-1:0]             picked;
  logic [BANKS-1:0]             read_valid;
  logic [BANKS-1:0][BANK_W-1:0] read_entry;

  always_comb begin
    pick_valid = '0;
    pick_entry = '0;
    picked     = '0;
    for (int q = 0; q < BANKS; q++) begin
      for (int j = BANKS - 1; j >= 0; j--) begin
        if (need_left[j] && entry[j].value[BANK_W-1:0] == BANK_W'(q)) begin
          pick_valid[q] = 1'b1;
          pick_entry[q] = BANK_W'(j);
        end
      end
      if (pick_valid[q]) picked[pick_entry[q]] = 1'b1;
    end
    if (state != P_TARGET) begin
      pick_valid = '0;
      picked     = '0;
    end
  end

  // ===========================================================================
  // Resolve
  // ===========================================================================
  // The chain ends are registered a cycle after the capture, so a group
  // always spends at least one cycle between capture and resolve.
  logic [BANKS-1:0][BANK_W-1:0] pointer;
  logic [BANKS-1:0][BANK_W-1:0] chain_end;
  logic [BANKS-1:0][ PID_W-1:0] root_value;
  logic [BANKS-1:0][ PID_W-1:0] resolved;

  always_comb begin
    logic [BANKS-1:0][BANK_W-1:0] step;
    for (int j = 0; j < BANKS; j++) begin
      pointer[j] = local_link[j] ? entry[j].value[BANK_W-1:0] : BANK_W'(j);
    end
    // Links inside the group point to lower entries, so three doublings
    // reach the end of a chain of up to seven
    for (int round = 0; round < BANK_W; round++) begin
      step = pointer;
      for (int j = 0; j < BANKS; j++) pointer[j] = step[step[j]];
    end
  end

  always_ff @(posedge clk) begin
    chain_end <= pointer;
  end

  always_comb begin
    for (int j = 0; j < BANKS; j++) begin
      if (blank[j]) root_value[j] = BLANK;
      else if (need[j]) root_value[j] = target_value[j];
      else root_value[j] = entry[j].value;
    end
    for (int j = 0; j < BANKS; j++) resolved[j] = blank[j] ? BLANK : root_value[chain_end[j]];
  end

  // ===========================================================================
  // Control
  // ===========================================================================
  logic group_last;
  logic emit;

  assign group_last = GROUP_COUNT_W'(group) == groups - 1'b1;
  assign emit       = state == P_RESOLVE && space;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= P_IDLE;
      group       <= '0;
      burst_beats <= '0;
      need_left   <= '0;
      read_valid  <= '0;
    end else begin
      read_valid <= pick_valid;
      need_left  <= need_left & ~picked;
      case (state)
        P_IDLE:
        if (req_valid) begin
          group       <= '0;
          burst_beats <= '0;
          state       <= (req_groups == '0) ? P_EMPTY : P_WAIT;
        end
        P_WAIT:   if (buffer_idle[frame_buffer]) state <= P_READ;
        P_READ:   state <= P_CAPTURE;
        P_CAPTURE: begin
          need_left <= cap_need;
          state     <= (cap_need != '0) ? P_TARGET : P_DRAIN;
        end
        P_TARGET: if ((need_left & ~picked) == '0) state <= P_DRAIN;
        P_DRAIN:  state <= P_RESOLVE;
        P_RESOLVE:
        if (emit) begin
          group       <= group + 1'b1;
          burst_beats <= desc_valid ? '0 : burst_beats + 1'b1;
          state       <= group_last ? P_IDLE : P_READ;
        end
        P_EMPTY:  if (space) state <= P_IDLE;
        default:  state <= P_IDLE;
      endcase
    end
  end

  // Frame parameters, entries and addresses are data. A poisoned frame's
  // table can hold entries that were never written, so every ID of its pass
  // is taken as past the count. The whole table is then written blank, in
  // the same bursts, and nothing read from the buffer steers the pass.
  always_ff @(posedge clk) begin
    if (state == P_IDLE && req_valid) begin
      frame_buffer <= req.buffer;
      frame_slot   <= req.slot;
      frame_cam    <= req.cam;
      ids          <= req.poisoned ? '0 : req_ids;
      groups       <= req_groups;
      beat_addr    <= req.base;
    end
    if (state == P_CAPTURE) begin
      for (int j = 0; j < BANKS; j++) begin
        entry[j]      <= pass_rdata[j];
        blank[j]      <= cap_blank[j];
        local_link[j] <= cap_local[j];
        need[j]       <= cap_need[j];
      end
    end
    for (int q = 0; q < BANKS; q++) begin
      if (read_valid[q]) target_value[read_entry[q]] <= pass_rdata[q].value;
    end
    read_entry <= pick_entry;
    if (emit) begin
      if (burst_beats == '0) burst_addr <= beat_addr;
      beat_addr <= beat_addr + AXI_ADDR_W'(AXI_STRB_W);
    end
  end

  // ===========================================================================
  // Bank access
  // ===========================================================================
  always_comb begin
    pass_active = !(state inside {P_IDLE, P_WAIT, P_EMPTY});
    pass_buffer = frame_buffer;
    pass_en     = '0;
    pass_we     = 1'b0;
    pass_addr   = '0;
    pass_wdata  = '0;
    case (state)
      P_READ: begin
        pass_en = '1;
        for (int q = 0; q < BANKS; q++) pass_addr[q] = group;
      end
      P_TARGET: begin
        pass_en = pick_valid;
        for (int q = 0; q < BANKS; q++) begin
          pass_addr[q] = entry[pick_entry[q]].value[PID_W-1:BANK_W];
        end
      end
      P_RESOLVE: begin
        pass_en = {BANKS{emit}};
        pass_we = 1'b1;
        for (int q = 0; q < BANKS; q++) begin
          pass_addr[q]        = group;
          pass_wdata[q].kind  = REMAP_RECORD;
          pass_wdata[q].value = resolved[q];
        end
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Table beats and bursts
  // ===========================================================================
  // Bursts end at every 256-byte boundary and at the end of the table.
  logic burst_end;

  assign burst_end = group_last || beat_addr[BEAT_BYTES_W+:BURST_LEN_W] == '1;

  always_comb begin
    beat_valid      = emit;
    beat.data       = resolved;
    beat.strb       = '1;
    beat.last       = burst_end;

    desc_valid      = (emit && burst_end) || (state == P_EMPTY && space);
    desc.addr       = (burst_beats == '0) ? beat_addr : burst_addr;
    desc.len        = burst_beats;
    desc.cam        = frame_cam;
    desc.slot       = frame_slot;
    desc.frame_last = group_last || state == P_EMPTY;
    desc.empty      = state == P_EMPTY;
  end

endmodule
