// =============================================================================
// usk_tb_tests_rate.svh : sustained rate and latency on tall frames
// =============================================================================

// ===========================================================================
// Tall patterns
// ===========================================================================
// Teeth of one pixel on every other column, joined by a bar on the last row
function automatic void rate_comb(usk_tb_frame job);
  job.clear();
  for (int y = 0; y < int'(job.height); y++)
  for (int x = 0; x < int'(job.width); x++)
  if (x % 2 == 0 || y == int'(job.height) - 1) job.mark(x, y);
endfunction

// Bands of eight rows: three rows of teeth, a full row, three rows of teeth
// and an empty row, so each band is one component
function automatic void rate_comb_two_sided(usk_tb_frame job);
  job.clear();
  for (int y = 0; y < int'(job.height); y++) begin
    case (y % 8)
      3:       for (int x = 0; x < int'(job.width); x++) job.mark(x, y);
      7:       ;
      default: for (int x = 0; x < int'(job.width); x += 2) job.mark(x, y);
    endcase
  end
endfunction

// Two bands of teeth on every other column, each closed by a full row, with
// a gap of empty rows between them
function automatic void rate_gap_between(usk_tb_frame job, int gap);
  int band;
  band = (int'(job.height) - gap) / 2;
  job.clear();
  for (int y = 0; y < int'(job.height); y++) begin
    if (y >= band && y < band + gap) continue;
    if (y == band - 1 || y == int'(job.height) - 1)
      for (int x = 0; x < int'(job.width); x++) job.mark(x, y);
    else for (int x = 0; x < int'(job.width); x += 2) job.mark(x, y);
  end
endfunction

// A gap of empty rows on top, then teeth on every other column down to a
// full last row
function automatic void rate_gap_above(usk_tb_frame job, int gap);
  job.clear();
  for (int y = gap; y < int'(job.height); y++) begin
    if (y == int'(job.height) - 1) for (int x = 0; x < int'(job.width); x++) job.mark(x, y);
    else for (int x = 0; x < int'(job.width); x += 2) job.mark(x, y);
  end
endfunction

// Empty rows above and below a comb of teeth on every other column, closed
// by a full row
function automatic void rate_comb_between_gaps(usk_tb_frame job, int gap);
  job.clear();
  for (int y = gap; y < int'(job.height) - gap; y++) begin
    if (y == int'(job.height) - gap - 1) for (int x = 0; x < int'(job.width); x++) job.mark(x, y);
    else for (int x = 0; x < int'(job.width); x += 2) job.mark(x, y);
  end
endfunction

function automatic void rate_checker(usk_tb_frame job);
  job.clear();
  for (int y = 0; y < int'(job.height); y++)
  for (int x = y % 2; x < int'(job.width); x += 2) job.mark(x, y);
endfunction

// Stripes on every other column, the one on column 2j starting on row j mod
// 64 and all joined by a bar on the last row, so each row opens 64 labels
function automatic void rate_staggered_starts(usk_tb_frame job);
  job.clear();
  for (int x = 0; x < int'(job.width); x += 2)
  for (int y = (x / 2) % 64; y < int'(job.height); y++) job.mark(x, y);
  for (int x = 0; x < int'(job.width); x++) job.mark(x, int'(job.height) - 1);
endfunction

// Stripes on every other column from the first row, the one on column 2j
// ending j mod 64 rows above the last row, so 64 components end on each row
function automatic void rate_staggered_ends(usk_tb_frame job);
  job.clear();
  for (int x = 0; x < int'(job.width); x += 2)
  for (int y = 0; y < int'(job.height) - (x / 2) % 64; y++) job.mark(x, y);
endfunction

// Dashes of 62 rows on every other column, the one on column 2j starting on
// row j mod 64 of each 64 rows, so each row opens and ends 64 components. A
// bar on the last row joins the dashes that reach it into one component.
function automatic void rate_dashes(usk_tb_frame job);
  job.clear();
  for (int x = 0; x < int'(job.width); x += 2)
  for (int y = 0; y < int'(job.height); y++) if ((y - (x / 2) % 64 + 64) % 64 < 62) job.mark(x, y);
  for (int x = 0; x < int'(job.width); x++) job.mark(x, int'(job.height) - 1);
endfunction

// Groups of 32 nested U shapes across the width, in bands of 128 rows. The
// arms of every U start on the band's first row and each U closes two rows
// above the one around it, so the innermost arms merge 64 rows down.
localparam int RATE_NEST = 32;
localparam int RATE_BAND = 128;

function automatic void rate_nested_u(usk_tb_frame job);
  job.clear();
  for (int top = 0; top + RATE_BAND <= int'(job.height); top += RATE_BAND) begin
    for (int x0 = 0; x0 + 4 * RATE_NEST <= int'(job.width); x0 += 4 * RATE_NEST) begin
      for (int i = 0; i < RATE_NEST; i++) begin
        int left;
        int right;
        int bottom;
        left   = x0 + 2 * i;
        right  = x0 + 4 * RATE_NEST - 2 - 2 * i;
        bottom = top + RATE_BAND - 2 - 2 * i;
        for (int y = top; y < bottom; y++) begin
          job.mark(left, y);
          job.mark(right, y);
        end
        for (int x = left; x <= right; x++) job.mark(x, bottom);
      end
    end
  end
endfunction

// Staircases of chained merges side by side, repeated down the frame.
// In each block of 2 * steps columns tooth k stands on column 2k and starts
// steps - 1 - k rows into the period, so every tooth is older than the one on
// its left. On the chain row one pixel between each pair of teeth links
// steps - 1 labels in one chain, and stems under those pixels look up the
// chain on the rows below. The stems run on into the next period and stop two
// rows above the teeth they would touch, so the rows that build the next
// chain stay dense. Before the first chain, stripes of their own stand in
// for the stems.
function automatic void rate_chains(usk_tb_frame job, int steps, int dense, output int chains,
                                    output int merges_per_row);
  job.clear();
  rate_chain_band(job, steps, dense, 0, int'(job.height), 1'b0, chains, merges_per_row);
endfunction

// The staircases of rate_chains on rows first to last - 1 only. When
// joined, a full row under each chain row looks the chains up and joins
// them into one component, and no stripes stand before the first chain,
// which keeps short chains within the ring and the bus bandwidth.
function automatic void rate_chain_band(usk_tb_frame job, int steps, int dense, int first, int last,
                                        bit joined, output int chains, output int merges_per_row);
  int period;
  int blocks;
  int top;
  period = steps + 1 + dense;
  blocks = int'(job.width) / (2 * steps);
  chains = 0;
  for (top = first; top + steps + 1 < last; top += period) begin
    for (int b = 0; b < blocks; b++) begin
      int x0;
      x0 = 2 * steps * b;

      // Teeth and the chain row
      for (int k = 0; k < steps; k++)
      for (int y = top + steps - 1 - k; y < top + steps; y++) job.mark(x0 + 2 * k, y);
      for (int k = 0; k + 1 < steps; k++) job.mark(x0 + 2 * k + 1, top + steps);
      if (joined && top + steps + 1 < last)
        for (int x = x0; x < x0 + 2 * steps; x++) job.mark(x, top + steps + 1);

      // Stems or stripes down to two rows above the teeth they would touch
      if (joined && top == first) continue;
      for (int k = 0; k + 1 < steps; k++) begin
        int start;
        start = top == first ? first : top - dense;
        for (int y = start; y <= top + steps - 4 - k; y++) job.mark(x0 + 2 * k + 1, y);
      end
    end
    chains += blocks;
  end

  // The stems of the last chain run to the bottom
  for (int b = 0; b < blocks; b++)
  for (int k = 0; k + 1 < steps; k++)
  for (int y = top - dense; y < last; y++) job.mark(2 * steps * b + 2 * k + 1, y);
  merges_per_row = blocks * (steps - 1);
endfunction

// Three bands of joined staircases, of 3, 7 and 15 merges from the top, with
// an empty row between bands
function automatic void rate_stair_bands(usk_tb_frame job, int dense, output int chains,
                                         output int merges_per_row);
  int band;
  int steps;
  int band_chains;
  int band_merges;
  band           = (int'(job.height) + 1) / 3;
  chains         = 0;
  merges_per_row = 0;
  job.clear();
  for (int i = 0; i < 3; i++) begin
    steps = 4 << i;
    rate_chain_band(job, steps, dense, i * band, (i + 1) * band - 1, 1'b1, band_chains,
                    band_merges);
    chains += band_chains;
    if (band_merges > merges_per_row) merges_per_row = band_merges;
  end
endfunction

// Comb with depth-one unions. A bar on the period's first row carries teeth
// down to the union rows. In each gap a dot x right of the tooth starts two
// rows down and a dot y left of the next tooth one row later. On the union
// row a run covers x, y and the next tooth, so y joins a new set owned by x
// and x then meets the comb, which already owns a set from the first gap.
// The row below repeats the union row and looks those labels up. Every other
// period puts x as an arch with a spare right arm over a wider y, and a lone
// run on y stores it before y loses to x. The spare arm keeps the union apart
// from the merge of y in its own clock, so the union is not folded away, and
// the row below looks up a label of a forwarded set whichever label the
// sweep stores for a run.
localparam int RATE_M1_PITCH = 7;
localparam int RATE_M1_WIDE_PITCH = 12;

function automatic int rate_m1_period(usk_tb_frame job, int top, bit wide);
  int pitch;
  int last;
  pitch = wide ? RATE_M1_WIDE_PITCH : RATE_M1_PITCH;
  last  = wide ? top + 6 : top + 5;
  for (int x = 0; x < int'(job.width); x++) job.mark(x, top);
  for (int c = 0; c < int'(job.width); c += pitch) begin
    for (int y = top; y <= last; y++) job.mark(c, y);
    if (c + pitch >= int'(job.width)) continue;
    if (!wide) begin
      job.mark(c + 2, top + 2);
      job.mark(c + 2, top + 3);
      job.mark(c + 5, top + 3);
      for (int y = top + 4; y <= last; y++) for (int x = c + 2; x <= c + pitch; x++) job.mark(x, y);
    end else begin
      for (int x = c + 2; x <= c + 9; x++) job.mark(x, top + 2);
      for (int y = top + 3; y <= top + 4; y++) begin
        job.mark(c + 2, y);
        job.mark(c + 7, y);
        job.mark(c + 9, y);
      end
      job.mark(c + 4, top + 4);
      job.mark(c + 5, top + 4);
      for (int y = top + 5; y <= last; y++) begin
        job.mark(c + 4, y);
        for (int x = c + 6; x <= c + pitch; x++) job.mark(x, y);
      end
    end
  end
  return last + 2 - top;
endfunction

function automatic void rate_m1_comb(usk_tb_frame job, output int gaps_per_row);
  int top;
  bit wide;
  job.clear();
  top  = 0;
  wide = 0;
  while (top + 8 <= int'(job.height)) begin
    top += rate_m1_period(job, top, wide);
    wide = !wide;
  end
  gaps_per_row = (int'(job.width) - 1) / RATE_M1_PITCH;
endfunction

// ===========================================================================
// Nested merge sets
// ===========================================================================
// Structures that end in one union row u, drawn from column c, each
// returning its width. A pair is an arch x from row u - 3 over a dot y on
// row u - 1, joined by one run of row u, so x owns a new set. A lone label
// is an arch whose left arm a run of row u stores alone, and whose right arm
// then meets the enclosing comb. A comb is a bar with one tooth after each
// part, each part's run reaching that tooth, so the first part's set is
// renamed to the comb and every later part is a set union into it. Row
// u + 1 repeats row u, so every label stored on row u is looked up. A comb
// of depth d has its bar on row u - 2d - 3.
//
// The sweep folds merges of one clock that form a chain into merges to the
// last winner, so every upper run that causes a merge is followed by one
// that does not: the right arm of each arch and a last spare tooth of each
// comb.
function automatic int nest_pair(usk_tb_frame job, int c, int u);
  for (int x = c; x < c + 5; x++) job.mark(x, u - 3);
  for (int y = u - 2; y < u; y++) begin
    job.mark(c, y);
    job.mark(c + 4, y);
  end
  job.mark(c + 2, u - 1);
  for (int x = c; x < c + 5; x++) begin
    job.mark(x, u);
    job.mark(x, u + 1);
  end
  return 5;
endfunction

function automatic int nest_lone(usk_tb_frame job, int c, int u);
  for (int x = c; x < c + 3; x++) job.mark(x, u - 3);
  for (int y = u - 2; y <= u + 1; y++) begin
    job.mark(c, y);
    job.mark(c + 2, y);
  end
  return 3;
endfunction

// The run reaches the tooth one column after the part that ends at col - 1
function automatic int nest_tooth(usk_tb_frame job, int col, int depth, int u);
  job.mark(col, u);
  job.mark(col, u + 1);
  for (int y = u - 2 * depth - 3; y <= u + 1; y++) job.mark(col + 1, y);
  return 2;
endfunction

function automatic int nest_close(usk_tb_frame job, int c, int col, int depth, int u);
  col += nest_tooth(job, col, depth, u);
  for (int x = c; x < col; x++) job.mark(x, u - 2 * depth - 3);
  return col - c;
endfunction

// Two equal halves, 2^h pairs in all, so the comb's set has height h
function automatic int nest_balanced(usk_tb_frame job, int h, int c, int u);
  int col;
  if (h == 0) return nest_pair(job, c, u);
  col = c;
  col += nest_balanced(job, h - 1, col, u);
  col += nest_tooth(job, col, h, u);
  col += 1;
  col += nest_balanced(job, h - 1, col, u);
  col += nest_tooth(job, col, h, u);
  return nest_close(job, c, col, h, u);
endfunction

// A comb over two balanced halves of height h - 1 and a chain of one level
// less, so the chain's set is forwarded into a strictly taller set at each
// level. The lone label of the innermost comb is then h hops from its root
// whichever set a union of equal heights keeps.
function automatic int nest_chain(usk_tb_frame job, int h, int c, int u);
  int col;
  col = c;
  if (h == 0) begin
    col += nest_pair(job, col, u);
    col += nest_tooth(job, col, 1, u);
    col += 1;
    col += nest_lone(job, col, u);
    col += nest_tooth(job, col, 1, u);
    return nest_close(job, c, col, 1, u);
  end
  col += nest_balanced(job, h - 1, col, u);
  col += nest_tooth(job, col, h + 1, u);
  col += 1;
  col += nest_balanced(job, h - 1, col, u);
  col += nest_tooth(job, col, h + 1, u);
  col += 1;
  col += nest_chain(job, h - 1, col, u);
  col += nest_tooth(job, col, h + 1, u);
  return nest_close(job, c, col, h + 1, u);
endfunction

// Three-hop structures side by side, a chain of 15 sets and a balanced
// comb of 8 sets in turn, repeated down the frame. Below each union row
// and its lookup row come dense rows of one-pixel stripes on every other
// column hanging from the lookup row, then an empty row.
localparam int NEST_CHAIN_DEPTH = 4;
localparam int NEST_CHAIN_WIDTH = 171;
localparam int NEST_BALANCED_WIDTH = 89;

function automatic void rate_three_hop(usk_tb_frame job, int dense, output int structures);
  int top;
  int u;
  int c;
  int width;
  int period;
  bit balanced;
  job.clear();
  structures = 0;
  period     = 2 * NEST_CHAIN_DEPTH + 6 + dense;
  for (top = 0; top + period <= int'(job.height); top += period) begin
    u        = top + 2 * NEST_CHAIN_DEPTH + 3;
    c        = 0;
    balanced = 0;
    forever begin
      width = balanced ? NEST_BALANCED_WIDTH : NEST_CHAIN_WIDTH;
      if (c + width > int'(job.width)) break;
      if (balanced) void'(nest_balanced(job, NEST_CHAIN_DEPTH - 1, c, u));
      else void'(nest_chain(job, NEST_CHAIN_DEPTH - 1, c, u));
      c += width + 1;
      balanced = !balanced;
      structures++;
    end
    for (int y = u + 2; y < u + 2 + dense; y++)
    for (int x = 0; x < int'(job.width); x += 2) job.mark(x, y);
  end
endfunction

// ===========================================================================
// Measurement
// ===========================================================================
// Beats between the block input and the run encoder input, just before each
// beat is taken by the run encoder, from the beat times of both sides
function automatic longint unsigned rate_peak_fill(usk_tb_frame job, usk_tb_encoder_frame encoder);
  int              bpl;
  int              total;
  int              entered;
  longint unsigned peak;
  bpl     = job.beats_per_line();
  total   = bpl * int'(job.height);
  entered = 0;
  peak    = 0;
  for (int i = 0; i < total; i++) begin
    int key;
    key = encoder_key(i / bpl, i % bpl);
    if (!encoder.beat_time.exists(key)) continue;
    while (entered < total && job.beat_time[entered] < encoder.beat_time[key]) entered++;
    if (entered - i > int'(peak)) peak = entered - i;
  end
  return peak;
endfunction

// Rows in at both ends every 100,000 cycles while the frame runs
task automatic rate_heartbeat(usk_tb_frame job, usk_tb_encoder_frame encoder);
  while (!job.sent || encoder.row_end.num() < int'(job.height)) begin
    repeat (100_000) @(posedge clk);
    $display("[%0d] rate %s: %0d rows sent, %0d rows at the run encoder, %0d input stall cycles",
             cycle, job.name, job.beat_time.size() == 0 ? 0 : rate_rows_sent(job),
             encoder.row_end.num(), cam_stalls(0));
    $fflush();
  end
endtask

function automatic int rate_rows_sent(usk_tb_frame job);
  int bpl;
  bpl = job.beats_per_line();
  for (int y = int'(job.height) - 1; y >= 0; y--) if (job.beat_time[y*bpl+bpl-1] != 0) return y + 1;
  return 0;
endfunction

// ===========================================================================
// Per-row overhead
// ===========================================================================
// The densest rows are those with the most cycles that took input events.
// Their overhead is every other cycle of the row that did not wait for the
// input. The worst of them must leave at least 16 of the 32 blanking cycles.
localparam int RATE_OVERHEAD_MAX = 16;

function automatic void rate_row_overhead(string name);
  longint unsigned densest;
  longint unsigned overhead;
  longint unsigned worst;
  longint unsigned total;
  int              rows;
  if (!label_probed) begin
    fail($sformatf("rate %s: the labeler is not probed, so no row overhead can be measured", name));
    return;
  end
  densest = 0;
  foreach (label_rows[r]) if (label_rows[r].takes > densest) densest = label_rows[r].takes;
  worst = 0;
  total = 0;
  rows  = 0;
  foreach (label_rows[r]) begin
    if (label_rows[r].takes != densest) continue;
    overhead = label_rows[r].period - label_rows[r].takes - label_rows[r].waits;
    if (overhead > worst) worst = overhead;
    total += overhead;
    rows++;
  end
  if (rows == 0) begin
    fail($sformatf("rate %s: the labeler finished no row", name));
    return;
  end
  $display(
      "[%0d] rate %s: per-row overhead of the %0d densest rows (%0d event cycles) max %0d mean %0d cycles, %0d of 32 blanking cycles left",
      cycle, name, rows, densest, worst, total / rows, worst > 32 ? 0 : 32 - worst);
  if (worst > RATE_OVERHEAD_MAX)
    miss("overhead", $sformatf(
         "rate %s: a densest row has %0d cycles of overhead, beyond %0d of its 32 blanking cycles",
         name,
         worst,
         RATE_OVERHEAD_MAX
         ));
endfunction

// ===========================================================================
// Sustained rate
// ===========================================================================
// One frame per pattern on camera 0 at width 8,192 with 32 cycles of
// blanking, the memory under random backpressure. Every pattern keeps its
// records within the bus bandwidth, so every record is held to the latency
// bound, and no input stall is allowed.
task automatic test_rate();
  string               mix;
  string               patterns  [$];
  int                  heights   [$];
  int                  width;
  int                  bus;
  int                  steps;
  int                  dense;
  int                  gap;
  int                  override;
  int unsigned         line_time;
  int unsigned         bound;
  usk_ref_ctx          ctx;
  usk_tb_frame         job;
  usk_tb_encoder_frame encoder;
  longint unsigned     stalls;
  longint unsigned     lag;
  longint unsigned     lag_peak;
  longint unsigned     lag_floor;
  int                  lag_row;
  longint unsigned     held;
  longint unsigned     held_peak;
  longint unsigned     row_held;
  longint unsigned     fill_peak;
  longint unsigned     lag_first;
  longint unsigned     lag_last;
  longint unsigned     lag_before;
  longint unsigned     recovered_peak;
  int                  burst;
  int                  chains;
  int                  merges;
  int                  gaps;
  int                  nests;
  int                  bpl;

  mix   = "comb";
  width = MAX_WIDTH;
  bus   = 70;
  steps = 64;
  dense = 2;
  gap   = 16;
  void'($value$plusargs("rate_mix=%s", mix));
  void'($value$plusargs("tp_bus=%d", bus));
  void'($value$plusargs("chain_steps=%d", steps));
  void'($value$plusargs("chain_dense=%d", dense));
  void'($value$plusargs("gap_rows=%d", gap));
  case (mix)
    "comb": begin
      patterns = '{"comb"};
      heights  = '{256};
    end
    "comb2": begin
      patterns = '{"two-sided comb"};
      heights  = '{384};
    end
    "checker": begin
      patterns = '{"checkerboard", "spiral"};
      heights  = '{256, 128};
    end
    "nest": begin
      patterns = '{"nested U"};
      heights  = '{256};
    end
    "dash": begin
      patterns = '{"dashes"};
      heights  = '{128};
    end
    "chain": begin
      patterns = '{"chains"};
      heights  = '{268};
    end
    "stairs": begin
      patterns = '{"staircase bands"};
      heights  = '{268};
    end
    "m1": begin
      patterns = '{"union comb"};
      heights  = '{270};
    end
    "hop3": begin
      patterns = '{"three-hop nests"};
      heights  = '{270};
    end
    "gaps": begin
      patterns = '{"gap between bands", "gap above teeth"};
      heights  = '{64, 64};
    end
    "empty": begin
      patterns = '{"comb between empty rows"};
      heights  = '{256};
      gap      = 64;
    end
    default: begin
      patterns = '{mix};
      heights  = '{64};
    end
  endcase
  if ($value$plusargs("rate_height=%d", override)) foreach (heights[p]) heights[p] = override;

  set_backpressure(bus, bus, bus, 2, 40);
  program_ring(0, {8'h30, 32'h0}, 16384);
  measure_latency    = 1;
  encoder_beat_times = 1;
  line_time          = (width + 3) / 4 + 32;
  bound              = 2 * line_time + 256;

  foreach (patterns[p]) begin
    ctx = make_ctx(width, heights[p]);
    program_set(0, 1 + p, ctx);
    select_set(0, 1 + p);
    job    = new_frame(0, 1 + p);
    chains = 0;
    merges = 0;
    gaps   = 0;
    nests  = 0;
    case (patterns[p])
      "comb":              rate_comb(job);
      "two-sided comb":    rate_comb_two_sided(job);
      "checkerboard":      rate_checker(job);
      "spiral":            job.fill_spiral();
      "nested U":          rate_nested_u(job);
      "staggered starts":  rate_staggered_starts(job);
      "staggered ends":    rate_staggered_ends(job);
      "dashes":            rate_dashes(job);
      "chains":            rate_chains(job, steps, dense, chains, merges);
      "staircase bands":   rate_stair_bands(job, dense, chains, merges);
      "union comb":        rate_m1_comb(job, gaps);
      "three-hop nests":   rate_three_hop(job, dense, nests);
      "gap between bands": rate_gap_between(job, gap);
      "gap above teeth":   rate_gap_above(job, gap);
      "comb between empty rows": rate_comb_between_gaps(job, gap);
      default:             fail($sformatf("rate: no pattern %s", patterns[p]));
    endcase
    job.hblank_min = 32;
    job.hblank_max = 32;
    job.vblank     = 64;
    job.name       = patterns[p];
    if (patterns[p] == "chains")
      job.name = $sformatf("chains of %0d merges, %0d per chain row", steps - 1, merges);
    if (patterns[p] == "staircase bands") job.name = "staircases of 3, 7 and 15 merges";
    if (patterns[p] == "union comb")
      job.name = $sformatf("union comb, %0d gaps per union row", gaps);
    if (patterns[p] == "three-hop nests")
      job.name = $sformatf("three-hop nests, %0d structures", nests);
    if (patterns[p] == "gap between bands" || patterns[p] == "gap above teeth" ||
        patterns[p] == "comb between empty rows")
      job.name = $sformatf("%s, %0d empty rows", patterns[p], gap);
    stalls = cam_stalls(0);
    limg_queue_peak = 0;
    encoder_frames.delete();
    label_rows.delete();
    send(job);

    // The scoreboard takes the probe's frame at frame end, so keep it here
    while (encoder_frames.size() == 0 && cycle < max_cycles) @(posedge clk);
    encoder = encoder_frames[0];
    if ($test$plusargs("rate_trace"))
      fork
        rate_heartbeat(job, encoder);
      join_none
    wait_done(longint'(job.height) * (job.beats_per_line() + 64) + 200_000, job.name);
    stalls    = cam_stalls(0) - stalls;

    // Lag of each row's last beat at the run encoder behind the block input
    bpl       = job.beats_per_line();
    lag_peak  = 0;
    lag_floor = '1;
    lag_row   = 0;
    held      = 0;
    held_peak = 0;
    lag_first = 0;
    lag_last  = 0;
    recovered_peak = 0;
    for (int y = 0; y < int'(job.height); y++) begin
      if (!encoder.row_end.exists(y)) begin
        fail($sformatf("rate %s: row %0d never reached the run encoder", job.name, y));
        break;
      end
      lag = encoder.row_end[y] - job.beat_time[y*bpl+bpl-1];
      if (y == 0) lag_first = lag;
      else if (lag_before > lag && lag_before - lag > recovered_peak)
        recovered_peak = lag_before - lag;
      lag_before = lag;
      lag_last   = lag;
      if (lag < lag_floor) lag_floor = lag;
      if (lag > lag_peak) begin
        lag_peak = lag;
        lag_row  = y;
      end
      row_held = encoder.held.exists(y) ? encoder.held[y] : 0;
      held += row_held;
      if (row_held > held_peak) held_peak = row_held;
      if ($test$plusargs("rate_trace"))
        $display("rate %s row %0d: lag %0d, held %0d", job.name, y, lag, row_held);
    end
    fill_peak = rate_peak_fill(job, encoder);
    burst     = most_records_on_one_row(job);
    rate_row_overhead(job.name);

    $display(
        "[%0d] rate %s %0dx%0d%s: %0d input stall cycles, %0d records (at most %0d end on one row), latency max %0d mean %0d against %0d (%0d from the run encoder input), lag at the run encoder input peak %0d cycles on row %0d and %0d above the least row, peak %0d beats between the block input and the run encoder input, run encoder input held %0d cycles (at most %0d on one row)",
        cycle, job.name, width, job.height, job.limg_on ? " with label image" : "", stalls,
        job.model.kept.size(), burst, latency_max, latency_count ? latency_sum / latency_count : 0,
        bound, encoder_latency_max, lag_peak, lag_row, lag_peak - lag_floor, fill_peak, held, held_peak);
    $display(
        "[%0d] rate %s: lag %0d cycles on the first row and %0d on the last, at most %0d recovered from one row to the next, label-image run queue peak %0d of 16 entries",
        cycle, job.name, lag_first, lag_last, recovered_peak, limg_queue_peak);
    if (chains > 0)
      $display(
          "[%0d] rate %s: %0d chains, %0d merges on each chain row", cycle, job.name, chains, merges
      );

    if (stalls != 0)
      miss("stall", $sformatf(
           "rate %s: %0d input stall cycles at width %0d with 32 cycles of blanking, none allowed",
           job.name,
           stalls,
           width
           ));
    if (latency_count != job.model.kept.size())
      fail($sformatf(
           "rate %s: latency measured for %0d of %0d records",
           job.name,
           latency_count,
           job.model.kept.size()
           ));
    if (latency_max > bound)
      miss("latency", $sformatf(
           "rate %s: a record is written %0d cycles after the input beat that completes its last pixel's windows, beyond two line times plus 256 cycles (%0d)",
           job.name,
           latency_max,
           bound
           ));
    latency_max         = 0;
    latency_sum         = 0;
    latency_count       = 0;
    encoder_latency_max = 0;
  end
  measure_latency    = 0;
  encoder_beat_times = 0;
  check_error_log("rate");
endtask
