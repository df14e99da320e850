// =============================================================================
// usk_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module usk_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // ===========================================================================
  // ASAP7 fakeregfile macros
  // ===========================================================================
  // Footprints are the LEF sizes plus the 2 um placement halo on every side,
  // in units of 0.1 um2.
  // The 128x64 register file is left out, so 128 words take two 64x64 tiles.
  // Its M4 supply stripes start 24 nm inside its pins and the router leaves
  // DRC violations at that pin edge.
  localparam int unsigned MACROS = 2;

  function automatic int unsigned macro_depth(input int unsigned index);
    case (index)
      0:       return 32;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(input int unsigned index);
    case (index)
      0:       return 46;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_area(input int unsigned index);
    case (index)
      0:       return 2097;
      default: return 3955;
    endcase
  endfunction

  // Smallest total footprint over every macro size
  function automatic int unsigned pick_macro(input int unsigned width, input int unsigned depth);
    int unsigned     best;
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     cols;
    int unsigned     rows;
    best      = 0;
    best_area = '1;
    for (int unsigned index = 0; index < MACROS; index++) begin
      cols = (width + macro_width(index) - 1) / macro_width(index);
      rows = (depth + macro_depth(index) - 1) / macro_depth(index);
      area = longint'(cols) * longint'(rows) * longint'(macro_area(index));
      if (area < best_area) begin
        best      = index;
        best_area = area;
      end
    end
    return best;
  endfunction

`ifdef USK_ASAP7_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACROS = WIDTH * DEPTH > MACRO_MIN_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro

    // =========================================================================
    // Macro grid
    // =========================================================================
    localparam int unsigned MACRO = pick_macro(WIDTH, DEPTH);
    localparam int unsigned MACRO_W = macro_width(MACRO);
    localparam int unsigned MACRO_D = macro_depth(MACRO);
    localparam int unsigned MACRO_AW = $clog2(MACRO_D);
    localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int unsigned ROW_SEL_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_W = COLS * MACRO_W;

    logic [   WIDE_W-1:0]             wdata_wide;
    logic [     ROWS-1:0][WIDE_W-1:0] rdata_rows;
    logic [ MACRO_AW-1:0]             macro_raddr;
    logic [ MACRO_AW-1:0]             macro_waddr;
    logic [ROW_SEL_W-1:0]             read_row;
    logic [ROW_SEL_W-1:0]             write_row;
    logic [ROW_SEL_W-1:0]             read_row_q;

    assign wdata_wide = WIDE_W'(wdata);

    if (ROWS > 1) begin : g_rows
      assign macro_raddr = raddr[MACRO_AW-1:0];
      assign macro_waddr = waddr[MACRO_AW-1:0];
      assign read_row    = ROW_SEL_W'(raddr[ADDR_W-1:MACRO_AW]);
      assign write_row   = ROW_SEL_W'(waddr[ADDR_W-1:MACRO_AW]);
    end else begin : g_one_row
      assign macro_raddr = MACRO_AW'(raddr);
      assign macro_waddr = MACRO_AW'(waddr);
      assign read_row    = '0;
      assign write_row   = '0;
    end

    always_ff @(posedge clk) begin
      if (re) read_row_q <= read_row;
    end

    // Only the low WIDTH bits of the selected row carry data
    assign rdata = rdata_rows[read_row_q][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        usk_ram_1r1w_macro #(
            .MACRO  (MACRO),
            .MACRO_W(MACRO_W),
            .MACRO_D(MACRO_D)
        ) u_tile (
            .clk  (clk),
            .re   (re && read_row == ROW_SEL_W'(r)),
            .raddr(macro_raddr),
            .rdata(rdata_rows[r][c*MACRO_W+:MACRO_W]),
            .we   (we && write_row == ROW_SEL_W'(r)),
            .waddr(macro_waddr),
            .wdata(wdata_wide[c*MACRO_W+:MACRO_W])
        );
      end
    end

  end else begin : g_array

    // =========================================================================
    // Behavioral array
    // =========================================================================
    logic [WIDTH-1:0] mem[DEPTH];

    // A read of the word being written sees the old word
    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
      if (re) rdata <= mem[raddr];
    end

  end

endmodule
