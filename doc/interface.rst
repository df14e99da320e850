==========================================
Ustka-CCL Interface Specification
==========================================

1 Overview
==========

Ustka-CCL labels the 8-connected foreground components of images from four
cameras and writes one 64-byte record per finished component into a
per-camera descriptor ring in memory. It runs on one clock ``clk`` with one
synchronous active-low reset ``rst_n`` and takes four pixels per clock. Frames
from the four cameras share one pixel pipeline and one labeling core, one frame
at a time. No frame is stored.

This document specifies what is seen at the ports and registers. A block that
meets it is correct.

2 Ports
=======

The top module ``usk_top`` has flat ports, listed below. Every port is
synchronous to ``clk``. Vectors indexed by camera hold camera ``c`` at
``[c]`` for one-bit signals and at ``[48*c+47:48*c]`` for ``s_axis_tdata``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - clk
     - in
     - 1
     - Core clock, 575 MHz
   * - rst_n
     - in
     - 1
     - Synchronous reset, active low
   * - s_axis_tvalid
     - in
     - 4
     - Video input valid, one bit per camera
   * - s_axis_tready
     - out
     - 4
     - Video input ready
   * - s_axis_tdata
     - in
     - 4 x 48
     - Four 12-bit pixels per beat
   * - s_axis_tuser
     - in
     - 4
     - Start of frame, on the first beat of a frame
   * - s_axis_tlast
     - in
     - 4
     - End of line, on the last beat of each line
   * - paddr
     - in
     - 16
     - APB4 byte address
   * - psel, penable, pwrite
     - in
     - 1 each
     - APB4 control
   * - pwdata
     - in
     - 32
     - APB4 write data
   * - pstrb
     - in
     - 4
     - APB4 write strobes
   * - pprot
     - in
     - 3
     - APB4 protection (ignored)
   * - prdata
     - out
     - 32
     - APB4 read data
   * - pready
     - out
     - 1
     - APB4 ready
   * - pslverr
     - out
     - 1
     - APB4 error
   * - m_axi_aw*
     - out/in
     - AXI4
     - Write address: awid (4), awaddr (40), awlen (8), awsize (3),
       awburst (2), awcache (4), awprot (3), awvalid, awready
   * - m_axi_w*
     - out/in
     - AXI4
     - Write data: wdata (128), wstrb (16), wlast, wvalid, wready
   * - m_axi_b*
     - in/out
     - AXI4
     - Write response: bid (4), bresp (2), bvalid, bready
   * - m_axi_ar*
     - out/in
     - AXI4
     - Read address: arid (4), araddr (40), arlen (8), arsize (3),
       arburst (2), arcache (4), arprot (3), arvalid, arready
   * - m_axi_r*
     - in/out
     - AXI4
     - Read data: rid (4), rdata (128), rresp (2), rlast, rvalid, rready
   * - irq_cam
     - out
     - 4
     - Per-camera interrupt, level, active high
   * - irq_err
     - out
     - 1
     - Error interrupt, level, active high

The read channels are used only by the relabel engine (section 7.5). In a
build without RELABEL, arvalid and rready are held low and the other read
outputs are zero.

3 Video Input
=============

3.1 Beat Format
---------------

Each camera input is an AXI4-Stream with 48-bit TDATA. Pixel ``i`` of a beat
is ``TDATA[12*i+11:12*i]``, and pixel 0 is the leftmost. ``TUSER[0]`` is set
on the first beat of a frame and ``TLAST`` on the last beat of each line. A
line of width W has ceil(W/4) beats, and the pixels past W in its last beat
are ignored. Horizontal and vertical blanking are gaps in TVALID. The width W
and height H of a frame come from the context set committed for it (section
4).

The input sustains one beat per clock on the granted camera. Section 12 gives
the blanking and record rate at which TREADY of the granted camera stays
high. Each camera has an input buffer of eight beats. A camera that is not
granted sees TREADY fall once its input buffer is full, so its receiver must
hold its data. Section 10 gives TREADY during and just after reset.

3.2 Arbitration
---------------

The arbiter grants one camera from the start of frame until the frame ends,
in round-robin order, starting after the camera granted last, among cameras
whose buffered data begins with a start of frame. Enable is sampled on each
start-of-frame beat. A frame that starts while the camera's
``CAM_CTRL.ENABLE`` bit, or the global ``CTRL.ENABLE`` bit, is clear is
accepted and discarded whole without an error. A discarded frame is not
committed, so it takes no slot and no sequence number and is not counted in
CAM_FRAMES. Setting the bit therefore takes effect at the next start of
frame.

3.3 Frame Integrity
-------------------

Every line is checked against the frame's width and height. The table below
gives the action for each fault. Every fault is logged with the camera and
the frame's sequence number (section 9), and the other cameras continue.

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Status bit
   * - Short line (TLAST before W pixels)
     - The rest of the line is padded with background, the frame is
       truncated and ended. The camera's data is dropped until its next start
       of frame.
     - short_line
   * - Long line (no TLAST at W pixels)
     - Beats are dropped until TLAST. The frame continues.
     - long_line
   * - Data before any start of frame
     - Beats are dropped until the next start of frame.
     - none (no frame)
   * - Start of frame before H lines
     - The current frame is truncated and ended, and the new frame starts
       with that beat.
     - early_sof
   * - Lines after H before the next start of frame
     - Dropped.
     - none (the frame has ended)
   * - No beat for the context's timeout while granted
     - The current line is padded, the frame is truncated and ended, and the
       grant is released.
     - timeout

Beats without a start of frame after reset, after a timeout, or after the
rest of a short line's frame are dropped. Only those after reset or a timeout
are logged (NO_SOF), once per run of dropped beats. EXTRA_LINE is logged once
per frame. A long line is logged on every long line.

A frame ends with its last pixel. The rest of a long last line is dropped
without an entry while the camera keeps the grant until TLAST. A timeout or
start of frame meanwhile releases the grant and does not truncate the frame,
and beats of that line after a timeout are dropped as lines after H
(EXTRA_LINE).

Padded pixels are background, and the frame's bit-quad windows are counted
over the padded rows as over any other rows.

A truncated frame has a cut point, the row R and column C of its first
missing pixel, where C is four times the beats of row R received before the
cut. C is 0 when row R is missing whole (start of frame or timeout at a row
boundary). The rest of row R is padded with background. When C > 0 and
R < H - 1, one more row of background follows, so the frame's last processed
row is R + 1. Otherwise it is R. Rows past that are not processed. The cut
point is stored in the frame's slot before any padded pixel leaves the
ingress.

4 Frames, Contexts and Slots
============================

Each camera has eight context sets (section 5.4) and a selector
(``CAM_SELECT``). When the arbiter grants a frame, before the frame's first
beat leaves the camera's input buffer, the selected set is copied into one of
four in-flight slots, together with the camera number, the set number and the
camera's 16-bit sequence number, which is 0 after reset and then increments by
one per committed frame. The copy is the commit. Because a camera's first beats
can wait in its input buffer, the commit can come after TREADY accepted them.
CAM_SEQ shows when the commit has happened. A register write in the same cycle
as a commit does not reach the copy. Firmware rewrites a set that the selector
does not name and then switches with one selector write.

A slot stays in use until the record DMA has written or discarded the frame's
frame-end record and every write of the frame has its response. While all
four slots are in use, the commit waits and TREADY of the waiting camera falls
once its buffer is full.

After a frame ends (section 3.3), the block pads the pipeline on its own, so
the frame-end record never waits for data of a later frame.

5 Registers
===========

5.1 Access Rules
----------------

The register port is APB4 with 32-bit data. Every access completes within
four cycles of the access phase, except a context-set access and a LUT_DATA
write, which complete within 16. A write takes effect in the first cycle of
its access phase, except a LUT_DATA write (section 5.5), which takes effect
before it completes. An access to an unmapped or unaligned address, or to a
global or camera register of a feature that is not built, completes with
PSLVERR and has no effect. The context-set registers exist in every build.
Writes to read-only registers are ignored without error, and reads of
write-only registers return 0. PSTRB must be all ones for a write. A write
with other strobes is ignored and answers PSLVERR. Reserved bits read as
zero.

Counters are 32 bits wide and wrap, except ECC_CORR and ECC_UNCORR, which
saturate.

Write-one-to-clear bits are cleared by writing 1. If hardware sets a bit in
the same cycle, the bit stays set. A counter write clears the counter, and an
event in the same cycle is counted after the clear, so the counter reads 1.

5.2 Global Registers
--------------------

The global registers are listed below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x55530101
     - [7:0] minor version, [15:8] major version, [31:16] block code
       0x5553
   * - 0x004
     - BUILD
     - RO
     - build
     - [0] GRAY_STAGE, [1] MORPH, [2] GRAY_STATS, [3] LABEL_IMAGE,
       [4] RELABEL, [15:8] log2(LABELS), [23:16] log2(MAX_WIDTH), [31:24] log2(MAX_HEIGHT)
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE: cameras are processed only while set
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [3:0] slot in use, one bit per slot, [6:4] relabel jobs held,
       the running job included (section 7.5)
   * - 0x010
     - ERR_IRQ
     - W1C
     - 0
     - [0] ENTRY: an error was logged, [1] OVERFLOW: an error was lost
   * - 0x014
     - ERR_IRQ_EN
     - RW
     - 0
     - Enables of ERR_IRQ bits. irq_err = \|(ERR_IRQ & ERR_IRQ_EN)
   * - 0x020
     - ERRLOG_COUNT
     - RO
     - 0
     - [7:0] entries held, [31:16] entries lost, with the errors lost in
       front of the log (saturating)
   * - 0x024
     - ERRLOG_HEAD0
     - RO
     - 0
     - Oldest entry: [4:0] code, [9:8] camera, [31:16] sequence number
   * - 0x028
     - ERRLOG_HEAD1
     - RO
     - 0
     - Oldest entry: [15:0] detail, [31] valid
   * - 0x02C
     - ERRLOG_POP
     - WO
     - -
     - Any write removes the oldest entry
   * - 0x030
     - ECC_CORR
     - RW
     - 0
     - Corrected single-bit errors (saturating). A write clears it
   * - 0x034
     - ECC_UNCORR
     - RW
     - 0
     - Detected double-bit errors (saturating). A write clears it
   * - 0x038
     - INJECT
     - RW
     - 0
     - [0] ARM, [3:1] memory, [4] DOUBLE, [5] REFUSED (read-only). ARM
       clears when the injection has been applied. Section 9.1 gives when
       a write is refused
   * - 0x03C
     - INJECT_BITS
     - RW
     - 0
     - [9:0] first bit, [25:16] second bit
   * - 0x040
     - LUT_ADDR
     - RW
     - 0
     - [11:0] index, [12] page
   * - 0x044
     - LUT_DATA
     - WO
     - -
     - [0] LUT bit written at LUT_ADDR in all four lane copies. The write
       then increments LUT_ADDR, wrapping from page 1 index 4095 to page 0
       index 0. Reads return 0

5.3 Camera Registers
--------------------

Each camera ``c`` has the registers below at ``0x100 + 0x80*c`` plus the
offset.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - CAM_CTRL
     - RW
     - 0
     - [0] ENABLE, [1] RESTART (write 1 to restart a halted ring, reads 0)
   * - 0x04
     - CAM_SELECT
     - RW
     - 0
     - [2:0] context set for the next frame
   * - 0x08
     - RING_BASE_LO
     - RW
     - 0
     - [31:6] ring base address bits 31:6 (64-byte aligned)
   * - 0x0C
     - RING_BASE_HI
     - RW
     - 0
     - [7:0] ring base address bits 39:32
   * - 0x10
     - RING_SIZE
     - RW
     - 0
     - [23:0] ring size in 64-byte slots
   * - 0x14
     - RING_HEAD
     - RO
     - 0
     - [23:0] next slot the block will publish
   * - 0x18
     - RING_TAIL
     - RW
     - 0
     - [23:0] next slot software will read
   * - 0x1C
     - CAM_STATUS
     - RO
     - 0
     - [0] HALTED
   * - 0x20
     - CAM_IRQ
     - W1C
     - 0
     - [0] FRAME published, [1] DROP, [2] HALT, [3] TRUNC, [4] RELABEL
       (a relabel job of the camera ended, section 7.7, built with RELABEL
       only)
   * - 0x24
     - CAM_IRQ_EN
     - RW
     - 0
     - Enables of CAM_IRQ bits. irq_cam[c] = \|(CAM_IRQ & CAM_IRQ_EN)
   * - 0x28
     - CAM_FRAMES
     - RW
     - 0
     - Frames committed. A commit is counted two cycles after the set is
       copied. A write clears it
   * - 0x2C
     - CAM_DROPS
     - RW
     - 0
     - Frames dropped by the record DMA. A write clears it
   * - 0x30
     - CAM_TRUNCS
     - RW
     - 0
     - Truncated frames. A write clears it
   * - 0x34
     - LIMG_BASE_LO
     - RW
     - 0
     - [31:6] label image address bits 31:6 (section 7.4)
   * - 0x38
     - LIMG_BASE_HI
     - RW
     - 0
     - [7:0] label image address bits 39:32
   * - 0x3C
     - LIMG_STRIDE
     - RW
     - 0
     - [23:6] label image row stride in bytes
   * - 0x40
     - REMAP_BASE_LO
     - RW
     - 0
     - [31:6] remap table address bits 31:6
   * - 0x44
     - REMAP_BASE_HI
     - RW
     - 0
     - [7:0] remap table address bits 39:32
   * - 0x48
     - CAM_SEQ
     - RO
     - 0
     - [15:0] sequence number of the camera's next frame
   * - 0x4C
     - FINAL_BASE_LO
     - RW
     - 0
     - [31:6] final image address bits 31:6 (section 7.6)
   * - 0x50
     - FINAL_BASE_HI
     - RW
     - 0
     - [7:0] final image address bits 39:32
   * - 0x54
     - FINAL_STRIDE
     - RW
     - 0
     - [23:6] final image row stride in bytes
   * - 0x58
     - RELABEL_STATUS
     - RO
     - 0
     - [15:0] sequence number and [18:16] outcome of the camera's last
       ended relabel job (section 7.7)
   * - 0x5C
     - RELABEL_DROPS
     - RW
     - 0
     - Relabel jobs dropped for a full queue. A write clears it

5.4 Context Sets
----------------

Set ``s`` of camera ``c`` is at ``0x1000 + 0x400*c + 0x80*s`` plus the
offset in the table below. Every set register can be read back. Reserved
offsets read as zero and ignore writes. The sets are held in RAM and are not
reset, so firmware writes every set before it selects it. The label image
and relabel options (SET_OPTIONS bits 1 and 2) are the exception. They are
kept in registers that reset to 0, so after a reset they read 0 and frames of
the set have no label image and no relabel job until SET_OPTIONS is written
again. Bit 1 reads as written in every build, and bit 2 reads 0 in a build
without RELABEL. A width or height of 0 is taken as
1, and one above the build's maximum as that maximum. The ROI coordinate
fields are given for the largest build. A build with a smaller MAX_WIDTH or
MAX_HEIGHT keeps only log2 of it in bits of each x or y field, and the bits
above read as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - SET_FRAME_SIZE
     - [13:0] width W (1 to MAX_WIDTH), [29:16] height H (1 to MAX_HEIGHT)
   * - 0x04
     - SET_TIMEOUT
     - [23:0] cycles without a beat while granted before the frame is
       truncated. 0 disables the timeout
   * - 0x08
     - SET_THRESH
     - [11:0] low threshold, [27:16] high threshold
   * - 0x0C
     - SET_CLASSIFY
     - [2:0] threshold source, [6:4] LUT source A, [10:8] LUT source B,
       [12] LUT pair addressing, [13] LUT page, [18:16] combination,
       [20] invert, [25:24] Sobel shift
   * - 0x10
     - SET_ROI_ENABLE
     - [7:0] one enable per ROI
   * - 0x14
     - SET_MORPH
     - [8:0] stage 0 mask, [10:9] stage 0 mode, [24:16] stage 1 mask,
       [26:25] stage 1 mode
   * - 0x18
     - SET_AREA_MIN
     - [26:0] smallest area kept
   * - 0x1C
     - SET_AREA_MAX
     - [26:0] largest area kept, 0 for no limit
   * - 0x20
     - SET_OPTIONS
     - [0] border removal, [1] label image (reset to 0), [2] relabel
       (reset to 0)
   * - 0x40 + 8r
     - SET_ROI_X(r)
     - [12:0] x0, [28:16] x1 of ROI r
   * - 0x44 + 8r
     - SET_ROI_Y(r)
     - [12:0] y0, [28:16] y1 of ROI r

The sources are 0 raw gray, 1 smoothed, 2 Sobel magnitude, 3 3x3 maximum and
4 3x3 minimum, and codes 5 to 7 select the raw gray. Without the gray stage
every source is the raw gray. The combinations are 0 threshold, 1 LUT, 2 AND,
3 OR and 4 XOR, and codes 5 to 7 mean threshold only. Morphology modes
are 0 pass, 1 erode and 2 dilate.

5.5 Classification
------------------

A pixel of value v is foreground by threshold when low <= v <= high, with v
taken from the threshold source. The LUT bit is ``LUT[page][a]``, where a is
the 12-bit LUT source A, or ``{A[11:6], B[11:6]}`` when pair addressing is
set. The combination of the two is then inverted when invert is set. When any
ROI is enabled, a pixel stays foreground only inside the union of the enabled
rectangles, with x0 <= x <= x1 and y0 <= y <= y1. Pixels past the width are
background.

A LUT write takes effect between two beats. A write that needs a LUT word the
classifier does not hold yet (the first write after reset or after a LUT_ADDR
write, or one that crosses a 64-entry boundary) holds the pixel input for a few
cycles. Pixels of an in-flight frame classified after the write see the new
bit, so the boundary inside a frame is not defined. Firmware writes the page
that no in-flight frame uses and switches pages through a context set.

5.6 Gray Stage
--------------

When the gray stage is built, the sources 1 to 4 are computed over the 3x3
neighborhood of each pixel. Neighbors outside the frame take the value of
the nearest pixel inside it, and padded pixels of a truncated row count as
gray 0. The smoothed value is the binomial kernel [1 2 1; 2 4 2; 1 2 1]
divided by 16 and rounded down. The Sobel magnitude is \|Gx\| + \|Gy\| with
the usual 3x3 kernels, shifted right by the context's Sobel shift and
saturated at 4,095. The maximum and minimum are taken over the nine pixels.
The gray value that the features use is always the raw input gray.

5.7 Morphology
--------------

When the morphology is built, two 3x3 binary stages follow the classifier,
stage 0 first. Each applies its context's mode to the foreground with a
9-bit mask whose bit 3 dy + dx (dy and dx from 0 to 2, top left first)
enables one position of the window, bit 4 being the pixel itself. Erode
makes a pixel foreground when every enabled position is foreground, and
dilate when any enabled position is, so the pixel itself counts only through
bit 4, and an empty mask gives all foreground under erode and none under
dilate. Pass, and mode 3, keep the pixel as it is. Pixels outside the frame
are background in every mode, and padded pixels of a truncated frame stay
background at the output of each stage. Each stage takes its parameters from
the frame of the row it outputs.

6 Records
=========

6.1 Component Record
--------------------

Every record is 512 bits. The component record holds exact values for frames
up to 8,192 x 8,192 in the fields below. Coordinates are x (column, 0 at the
left) and y (row, 0 at the top) within the frame.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 7:0
     - flags
     - [1:0] kind (0 component, 1 frame end), [2] border, [3] incomplete,
       [4] poisoned, [5] overflowed
   * - 34:8
     - area
     - Pixel count
   * - 47:35
     - x_min
     - Smallest x
   * - 60:48
     - x_max
     - Largest x
   * - 73:61
     - y_min
     - Smallest y
   * - 86:74
     - y_max
     - Largest y
   * - 98:87
     - gray_min
     - Smallest raw gray value
   * - 110:99
     - gray_max
     - Largest raw gray value
   * - 148:111
     - gray_sum
     - Sum of raw gray values
   * - 186:149
     - sum_x
     - Sum of x
   * - 224:187
     - sum_y
     - Sum of y
   * - 275:225
     - sum_x2
     - Sum of x squared
   * - 326:276
     - sum_y2
     - Sum of y squared
   * - 376:327
     - sum_xy
     - Sum of x times y
   * - 390:377
     - span_xpy
     - max(x + y) - min(x + y)
   * - 404:391
     - span_xmy
     - max(x - y) - min(x - y)
   * - 431:405
     - quad_corner
     - Q1 + Q3
   * - 458:432
     - quad_edge
     - Q2
   * - 485:459
     - quad_diag
     - QD
   * - 511:486
     - euler
     - (Q1 - Q3 - 2 QD) / 4, two's complement

The bit-quad counts are taken over every 2x2 window of the frame padded with
background on all four sides, so a window may hang one pixel over any edge.
A window belongs to the component whose pixels it holds. Q1 counts windows
with one foreground pixel, Q2 windows with two pixels sharing an edge, Q3
windows with three, and QD windows with two pixels on a diagonal. The
perimeter estimate of the Image Analysis Preprocessor (Fujii, section 3.5) is
then (Q1 + Q3) / sqrt2 + Q2 + 2 QD / sqrt2, and the 8-connected Euler number
is the euler field.

The gray fields are accumulated only when GRAY_STATS is built. In a build
without it, gray_min, gray_max and gray_sum read 0 in every component record.

The border flag is set when the bounding box touches column 0, column W - 1,
row 0 or row H - 1. The poisoned flag marks a record that an uncorrectable
memory error may have changed. In a frame that ran out of labels, the
overflowed flag is set in every component record whose bottom row lies below
the row of the first unlabeled run. A record that ends earlier can carry it
or not. The frame-end record reports the overflow in its status bit 1.

6.2 Incomplete Components
-------------------------

For a truncated frame with cut point (R, C), let S be the number of 3x3 stages
built (one for the gray stage, two for the morphology). A component is
flagged incomplete when y_max >= R - S, or when y_max = R - S - 1 and its
rightmost run on row y_max ends at column C - S - 1 or later. Components of a
frame that was not truncated are never incomplete.

6.3 Filter
----------

A component record is dropped when its area is below SET_AREA_MIN, when
SET_AREA_MAX is not 0 and the area is above it, or when border removal is set
and the border flag is set. A dropped record is counted in the frame-end
record and is not written.

6.4 Frame-End Record
--------------------

Each frame ends with one frame-end record, written after all of its component
records. Its fields are listed below.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 7:0
     - flags
     - Kind 1, other flag bits 0
   * - 15:8
     - reserved
     - 0
   * - 39:16
     - records
     - Component records written for the frame before this one
   * - 47:40
     - camera
     - Camera number
   * - 55:48
     - set
     - Context set number
   * - 71:56
     - seq
     - Sequence number of the frame
   * - 87:72
     - status
     - [0] truncated, [1] overflowed, [2] short_line, [3] long_line,
       [4] early_sof, [5] timeout, [6] the 16 records before this one hold the frame's histogram, [7] label image
       valid, [8] frames were dropped since the previous frame-end record
       of this ring
   * - 101:88
     - width
     - W
   * - 115:102
     - height
     - H
   * - 128:116
     - last_row
     - Last row processed
   * - 155:129
     - components
     - Components found, kept or dropped
   * - 182:156
     - filtered
     - Components dropped by the filter
   * - 209:183
     - fg_pixels
     - Foreground pixels of the frame
   * - 236:210
     - unlabeled
     - Foreground pixels that got no label (label exhaustion)
   * - 252:237
     - ecc_corrected
     - Single-bit errors corrected in the equivalence table, merge log,
       free lists, rightmost-run table and feature store since the previous
       frame-end record of any camera was formed, saturating at 65,535. The
       count restarts from 0 when a frame-end record is formed, and an error
       in that clock cycle is counted in the next record.
   * - 268:253
     - ecc_uncorrected
     - Double-bit errors detected in the same memories, counted in the same
       way as ecc_corrected
   * - 285:269
     - ids
     - Provisional IDs given for the label image (section 7.4), 0 when
       no label image was written
   * - 511:286
     - reserved
     - 0

The sum of the areas of all components of a frame, kept or dropped, plus
``unlabeled`` equals ``fg_pixels``.

6.5 Histogram Records
---------------------

When GRAY_STATS is built, every frame has a 256-bin histogram of the raw
gray values of its received pixels. Bin b counts the pixels whose gray value
has b as its top eight bits (gray[11:4]). Padded pixels and the pixels past
the width are not counted. The histogram is written as 16 records between
the frame's last component record and its frame-end record. Record k holds
bins 16k to 16k + 15, bin 16k + j as a 32-bit count in bits
[32j+31:32j]. These records have no flags byte, so software tells them by
their place before the frame-end record, whose status bit 6 is then set. A
commit waits while both histogram buffers are held by frames in flight.

7 Record Rings
==============

7.1 Ring Protocol
-----------------

Each camera has a ring of RING_SIZE slots of 64 bytes at RING_BASE. Slot i is
at RING_BASE + 64 i. The block writes slot RING_HEAD onward and software reads
from RING_TAIL. The ring is empty when RING_HEAD equals RING_TAIL. The block
never writes the slot before RING_TAIL, so at most RING_SIZE - 1 slots hold
unread records.

A frame's component records are written in an order that is not defined,
followed by its histogram records when GRAY_STATS is built (section 6.5) and
its frame-end record, in consecutive slots. RING_HEAD moves past the frame-end
record, and CAM_IRQ.FRAME is set, only after every write of the frame has
returned OKAY. RING_HEAD never stops in the middle of a frame.

If a frame's records would reach the slot before RING_TAIL, the frame is
dropped whole. Its slots past RING_HEAD may have been written and are not
published, its later records are discarded, CAM_DROPS increments,
CAM_IRQ.DROP is set, an error is logged, and the next frame-end record
written to the ring has status bit 8 set.

7.2 Bus Transfers
-----------------

Every record is one INCR burst of four 16-byte beats (AWLEN 3, AWSIZE 4,
AWBURST INCR, all strobes set) to its 64-byte aligned slot, so no burst
crosses a 4 KB boundary. Beat k carries record bits [128k+127:128k], and byte
j of a beat is bits [8j+7:8j] of that beat. AWID is the camera number.
AWCACHE is 0011 and AWPROT 000. Write data of a burst may be sent before,
with or after its address. Several bursts may be outstanding, and their
responses may return in any order allowed by AXI4 for their IDs.

A response that matches no outstanding write is ignored and logged as
STRAY_RESP with camera ID[1:0], sequence number 0 and the ID as detail. Up to
16 record, label-image and remap bursts are outstanding, and up to eight
final-image bursts (section 7.5) besides. Frames are published, and their slots
released, in the order their frame-end records reached the DMA, so a slow
response on one camera can delay another camera's publication.

7.3 Bus Errors
--------------

An SLVERR or DECERR response halts that camera's ring. Neither the frame in
progress nor any later frame of the camera still waiting for publication is
published. Later records of that camera are discarded, CAM_STATUS.HALTED and
CAM_IRQ.HALT are set, and the error is logged once. Further error
responses on a halted ring are not logged. The other cameras continue.
A frame discarded while the ring is halted is not counted in CAM_DROPS if it
releases its slot before a restart, and the next frame-end record written to
the ring has status bit 8 set.

Writing CAM_CTRL.RESTART clears HALTED. A restart of a ring that is not halted
is ignored. Writing starts again with the first frame of the camera committed
after the restart. Its records follow the camera's last frame that will still
be published, or start at RING_HEAD when there is none. A frame of the camera
that still holds its slot at the restart, the one whose write met the error
included, is dropped whole, counted in CAM_DROPS, sets CAM_IRQ.DROP and is
logged as RESTART_DROP. A frame that will still be published is not dropped,
and one already dropped for a full ring is counted once and not logged again.

7.4 Label Image
---------------

When LABEL_IMAGE is built and the frame's context set has SET_OPTIONS bit 1
set, the block writes a label image and a remap table for the frame beside
its records. The camera's LIMG_BASE, LIMG_STRIDE and REMAP_BASE registers are
copied into the frame's slot at commit, like the context set, so a write
takes effect with the camera's next committed frame.

The label image holds a 16-bit provisional ID for every pixel of the frame.
Pixel (x, y) is the little-endian halfword at LIMG_BASE + y LIMG_STRIDE + 2x.
Background pixels, padded pixels and foreground pixels that got no ID hold
0xFFFF. IDs are numbered from 0 within the frame in the order the labeler
takes new labels, which is the raster order of the runs that take them, so
ID order is rank order. A run takes a new label when it touches no run of
the row above. A run that spans more than one beat can be taken in pieces,
and its label is chosen at its first piece, so such a run also takes a new
label when it touches the row above only to the right of that piece. Where
pieces end is not defined, so the number of IDs is not either, but it is
never less than the number of runs that touch no run of the row above. A foreground pixel holds an ID given to a
run of its own component, on its own row or above. Which of the component's
IDs a pixel holds depends on the order of merges and is not defined, and the
remap table resolves it.

The remap table has one 16-bit entry per ID given in the frame. Entry i is the
little-endian halfword at REMAP_BASE + 2i. It holds the index of the
component record of the component that ID i belongs to, counted from 0 over
the component records written for the frame in ring order, or 0xFFFF when
the filter dropped that component's record. The table is written after the
frame's last component has completed, in 64-byte blocks from REMAP_BASE, and
entries past the last ID in the last block hold 0xFFFF. A frame with no ID
writes no table.

LIMG_BASE, LIMG_STRIDE and REMAP_BASE (section 5.3) set the two areas. Each
address is 64-byte aligned, and
LIMG_STRIDE must be at least 2W. Rows 0 to last_row of the frame-end record
are written, each from its
first byte as INCR bursts of 16-byte beats that never cross a 4 KB
boundary, with the strobes of the bytes at and past 2W clear. Bytes between
2W and the stride are never written.

Rows are written in order. The labeler passes the label image, in order
with the labeled runs, a mark of how far it has scanned each row and a mark
at every row end, so a beat is sent once the sweep has passed it, blank rows
included, and never waits for a later run. The writer sends one beat per
clock, whatever runs the beat holds (section 12).

Label image and remap writes use the AWID, AWCACHE and AWPROT of the records
(section 7.2), and may be interleaved with them in
any order. Record addresses take priority on the write address channel, and
the data of every burst follows the order of the addresses, as AXI4
requires. When the bus cannot keep up, the
label image and the remap table hold back the labeler, and in the end the
input, rather than drop data. The frame is published only after every write
of the frame, its label image and remap table included, has returned OKAY.
An error response on any of them halts the ring as in section 7.3, and a
halted camera writes no further label image or remap data, apart from
bursts that were queued at the bus interface when the response arrived or
reached it in the three cycles after. A frame dropped
for a full ring still writes its label image and remap table, because they
lie outside the ring, but it is never published.

The frame-end record tells the outcome. Its ids field counts the IDs given,
and its status bit 7 is set when the label image and the remap table were
written and every foreground pixel got an ID. A frame with no foreground
writes its label image and no table, and has status bit 7 set. A frame gives
at most 65,534 IDs (0 to 65,533), so record indices never use the codes
0xFFFE and 0xFFFF. In a frame that needs more than 65,534 IDs, labels taken
after ID 65,533 get no ID, the pixels of runs that carry such a label hold
0xFFFF, ids reads 65,534, status bit 7 is clear and LIMG_FULL is logged
once. A frame that ran out of labels also has status
bit 7 clear.

A poisoned record may carry a damaged ID, so the block does not trust the
IDs of a frame with a poisoned component, whether the filter keeps its record
or drops it. Such a frame writes its label image as usual, except that
pixels of the poisoned component can hold 0xFFFF, and writes every entry of
its remap table as 0xFFFF. Its ids field counts the IDs given, and status
bit 7 is clear.

The remap table is collected on chip in two buffers of 65,536 entries. A
frame whose context set has the label image on takes one at commit and
releases it when its frame-end record has passed the DMA and every write of
the frame has its response. Such a commit waits while both buffers are
held, so a camera can see TREADY fall when two frames with label images are
still being written. Frames without the label image take no buffer.

7.5 Relabel Jobs
----------------

When RELABEL is built, a relabel engine turns the published label image of a
frame into a final image in which every pixel holds the ring index of its
component's record (section 7.6). RELABEL needs LABEL_IMAGE. The engine reads
through the AXI4 read channels, which nothing else uses, and writes beside
the records and the label image on the write channels.

A frame queues a relabel job when it is published (RING_HEAD moves past its
frame-end record, section 7.1), if its context set had SET_OPTIONS bits 1 and
2 both set at commit. A frame that is dropped or discarded is never published
and queues no job. The job takes its addresses from the frame's slot, which
holds the camera's LIMG_BASE, LIMG_STRIDE, REMAP_BASE, FINAL_BASE and
FINAL_STRIDE as copied at commit, and the frame's width W and, from its
frame-end record, last_row, ids and status bit 7. Firmware may therefore
rewrite the camera registers for the next frame at any time.

The queue holds four jobs, the running job included, and STATUS[6:4] shows
how many it holds. A job that finds four jobs held is dropped. It is then
reported at once with outcome DROPPED (section 7.7), RELABEL_DROPS of its
camera increments and RELABEL_DROP is logged. The frame's records and its
publication are not affected by the drop. Jobs of every camera run one at a
time in the order they were queued.

A job whose frame has status bit 7 clear makes no bus access and, unless it was
aborted, ends with outcome INVALID when it reaches the head of the queue. Every
other job first loads the remap table and then makes the image pass.

The remap load reads ceil(ids / 8) beats from REMAP_BASE into the relabel
table. A job with ids 0 reads no table. Entries past ids in the last beat are
not used.

The image pass runs over rows 0 to last_row. For row y it reads ceil(W / 8)
beats from LIMG_BASE + y LIMG_STRIDE and writes ceil(W / 8) beats to
FINAL_BASE + y FINAL_STRIDE, in order of ascending address within the row
and row after row. Beat k of a row holds pixels 8k to 8k + 7, pixel 8k + j in
bytes 2j and 2j + 1.

The bursts of the engine are listed below. No burst crosses a 256-byte
boundary, so none crosses a 4 KB boundary, and none is longer than 16 beats.

.. list-table::
   :header-rows: 1

   * - Channel
     - ID
     - Bursts
   * - AR (remap table and label image)
     - ARID 4
     - INCR, ARSIZE 4, ARLEN 0 to 15, ARCACHE 0011, ARPROT 000. A burst
       covers part of one row or of the remap table
   * - AW and W (final image)
     - AWID 4
     - INCR, AWSIZE 4, AWLEN 0 to 15, AWCACHE 0011, AWPROT 000. A burst
       covers part of one row. Strobes of the bytes at and past 2W are clear,
       all others set

At most four read bursts are outstanding. R beats are taken in order and
their RID is not checked. The engine accepts every R beat it asked for without
waiting on its write side, because it issues a read only when its buffer has
room for the whole burst. At most eight final-image bursts are outstanding.
The address of a final-image burst is issued only when every beat of it is
buffered, and the next one only when at most one beat of the last is still
to be sent, so final-image data holds the write data channel for at most 17
beats at a time.
Final-image writes have the lowest priority on the write channels, below
records, the label image and the remap table. A final-image address is first
offered at least 33 cycles after the latest record, label-image or remap
address was first offered. The final-image address is granted from the
state of the cycle before, so a label-image or remap address that becomes
ready in the cycle a final-image address is taken follows that address.
Their responses carry BID 4 and touch no ring. A response with BID 4 while
no final-image burst is outstanding is a stray response (section 7.2).

With the bus otherwise idle and a read latency of up to 12 cycles, the remap
load takes about one beat of eight entries per cycle and the image pass at
least four pixels per cycle (``top_relabel_bank``, ``make test``), as long
as no beat of eight pixels holds more than four runs of foreground, which
every label image written by the block satisfies. The engine reads at most
64 beats ahead, so a longer read latency lowers both rates.
A beat with more runs takes one extra cycle per two runs beyond four. When
the labeling path uses most of the bus the engine falls behind, and the queue
and the drop rule bound how far.

7.6 Final Image
---------------

Pixel (x, y) of the final image is the little-endian halfword at
FINAL_BASE + y FINAL_STRIDE + 2x. FINAL_BASE is 64-byte aligned and
FINAL_STRIDE must be at least 2W. Bytes between 2W and the stride are never
written. The final value f of a pixel follows from its provisional ID p in
the label image and entry e(p) of the remap table, as listed below.

.. list-table::
   :header-rows: 1

   * - Provisional ID p
     - Final value f
   * - 0xFFFF
     - 0xFFFF (background)
   * - p >= ids
     - 0xFFFE
   * - p < ids and e(p) = 0xFFFF
     - 0xFFFE (dropped component)
   * - p < ids and e(p) other
     - e(p), the ring index of the component's record within the frame

The final
image area must not overlap a ring, a label image or a remap area that is
still in use, or the image areas of the job itself. Otherwise the content
of both is not defined.

7.7 Relabel Outcomes and Overwrite Protection
---------------------------------------------

A job reads its image area, from LIMG_BASE to LIMG_BASE +
(last_row + 1) LIMG_STRIDE, and its remap area, from REMAP_BASE to
REMAP_BASE + 64 ceil(ids / 32). A frame with the label image on writes its
image area, from LIMG_BASE to LIMG_BASE + H LIMG_STRIDE with H from its
context set, and its remap area, from REMAP_BASE to REMAP_BASE + 128 KB.
Each area ends just below its end address, which is computed without wrap.
Two areas overlap when each starts below the end of the other. An empty area
overlaps nothing.

A job is protected against later frames by these rules:

- When any frame's first label-image or remap burst is granted the write
  channel, at or before its AW handshake, every queued or running job whose
  image or remap area overlaps that frame's image or remap area is aborted.
- When a job is queued while another frame has issued its first label-image
  or remap burst and has not yet released its slot, and an area of that frame
  overlaps an area of the job, the job is queued as aborted. It makes no bus
  access and ends with outcome ABORTED when it reaches the head of the queue.

The later frame is written normally and never waits for the job. An abort
takes effect within 16 cycles of that AW handshake. From then on the job
offers no new read or write address, its outstanding read data is taken and
discarded, and its final-image bursts whose address was issued are completed.
A read address already offered stays offered until it is taken, as AXI4
requires, and the job ends only after that.
A job that runs into an error response stops in the same way. The outcomes
are listed below.

.. list-table::
   :header-rows: 1

   * - Code
     - Outcome
     - Cause
     - Error log
   * - 0
     - NONE
     - No job of the camera has ended since reset
     - None
   * - 1
     - DONE
     - Every read and every final-image write returned OKAY
     - None
   * - 2
     - DROPPED
     - The queue was full when the job was queued
     - RELABEL_DROP
   * - 3
     - ABORTED
     - A later frame wrote over an area of the job
     - RELABEL_ABORT
   * - 4
     - INVALID
     - The frame's label image is not valid (status bit 7 clear)
     - None
   * - 5
     - READ_ERROR
     - An R beat of the job returned SLVERR or DECERR
     - RELABEL_READ
   * - 6
     - WRITE_ERROR
     - A final-image write of the job returned SLVERR or DECERR
     - RELABEL_WRITE

The first cause that stops a job gives its outcome, and causes in one cycle
rank as write error, then read error, then abort. Each job logs at most one
entry. A job ends only when every final-image burst it issued has its
response, whatever its outcome, and the next job starts after that without
waiting for outstanding reads. When a job ends, RELABEL_STATUS of its camera
takes the job's sequence number and outcome, and CAM_IRQ.RELABEL is set. A
dropped job ends when it is dropped.

8 Interrupts
============

Both interrupt outputs are levels. ``irq_cam[c]`` is high while any bit of
CAM_IRQ of camera c is set together with its enable in CAM_IRQ_EN, and
``irq_err`` likewise with ERR_IRQ and ERR_IRQ_EN. Both follow a change of an
interrupt bit at the edge that changes the bit. ``irq_err`` follows a write
of ERR_IRQ_EN one cycle after that register takes it, and ``irq_cam`` follows
CAM_IRQ_EN at once. CAM_IRQ.TRUNC is set when a
truncated frame of the camera is published, while CAM_TRUNCS counts every
truncated frame when the ingress cuts it, so a truncated frame that is later
dropped is counted without an interrupt.

9 Errors
========

The error log holds up to 16 entries in arrival order. Entries that arrive
in the same cycle are stored in the order ingress, labeler, filter, record
DMA, memory errors, relabel engine. Relabel entries carry the camera and
sequence number of the job's frame. The feature store's ECC_DOUBLE entries
carry the camera and sequence number of the frame whose runs the labeler took
last. Each entry has a code,
the camera, the frame's sequence number and a detail word. When the log is
full a new entry is lost, the lost count increments and ERR_IRQ.OVERFLOW is
set. The codes are listed below.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Detail
   * - 1
     - SHORT_LINE
     - Row of the short line
   * - 2
     - LONG_LINE
     - Row of the long line
   * - 3
     - NO_SOF
     - 0
   * - 4
     - EARLY_SOF
     - Rows received
   * - 5
     - EXTRA_LINE
     - 0
   * - 6
     - TIMEOUT
     - Row being received
   * - 7
     - ECC_DOUBLE
     - Memory number
   * - 8
     - EXHAUSTED
     - Row of the first unlabeled run
   * - 9
     - RING_FULL
     - 0
   * - 10
     - SLVERR
     - 0
   * - 11
     - DECERR
     - 0
   * - 12
     - STRAY_RESP
     - Response ID
   * - 13
     - WATCH_FULL
     - 0
   * - 14
     - LIMG_FULL
     - 0
   * - 15
     - RESTART_DROP
     - 0
   * - 16
     - RELABEL_DROP
     - 0
   * - 17
     - RELABEL_ABORT
     - 0
   * - 18
     - RELABEL_READ
     - Response code (2 SLVERR, 3 DECERR)
   * - 19
     - RELABEL_WRITE
     - Response code (2 SLVERR, 3 DECERR)

NO_SOF and EXTRA_LINE carry the sequence number of the camera's last
committed frame, or 0 before the first.

Every uncorrectable error in the labeling core (memories 0, 1, 2, 4 and 5) is
logged as an entry of its own, also when several come from one memory in the
same clock cycle. The feature store logs at most one ECC_DOUBLE entry per
cycle. The labeling core sends its entries to the log at one per cycle. Its
ECC_DOUBLE and WATCH_FULL entries first wait in a queue that holds the errors
of four cycles. The errors of one cycle leave in memory order, with
WATCH_FULL last, and carry the camera and sequence number of the frame whose
row the labeler is sweeping when they reach the queue. Errors of the
rightmost-run table reach it a cycle after they are detected, and errors of
the equivalence table, merge log and free lists two cycles after. An
EXHAUSTED entry goes ahead of the queue. When the queue holds four cycles of
errors and none leaves it in a cycle, every error that arrives in that cycle
is lost. Each one adds 1 to the lost count of ERRLOG_COUNT and
ERR_IRQ.OVERFLOW is set, as for an entry that finds the log full. A cycle can
bring up to 30 such errors (8 in each codeword of the equivalence table, 8 in
the merge log, 2 in the free lists, 2 in the rightmost-run table and 2 full
watch lists).

ECC_CORR, ECC_UNCORR and the ecc_corrected and ecc_uncorrected counts of the
frame-end record take at most one error per cycle from the labeling core and
one from the feature store, so they can count fewer errors than occurred, and
fewer double-bit errors than the log holds, when two arrive in one cycle.

9.1 Error Injection
-------------------

Writing INJECT with ARM set flips the chosen bit, or both chosen bits when
DOUBLE is set, of the codeword presented to the decoder on the next read of
the chosen memory. ARM clears at the first error that the unit holding the
chosen memory reports after the write (the labeling core for memories 0, 1,
2, 4 and 5, the feature store for memory 3), which is the injected one
unless a real error in another memory of that unit comes first. The bit
numbers are copied from INJECT_BITS when INJECT is written, so an
INJECT_BITS write applies from the next INJECT write. A single-bit
injection is corrected and counted in ECC_CORR. A double-bit injection is
counted in ECC_UNCORR and logged as ECC_DOUBLE with the memory number as
its detail. What else it does depends on the memory.

The codeword width is the data width plus the check bits of an extended
Hamming code, which is the smallest r for which 2^(r-1) is at least the data
width plus r. The data widths depend on the build through LABELS, MAX_WIDTH
and MAX_HEIGHT (BUILD gives their logarithms). The table below gives the
data widths, the codeword widths of a build with 8,192 labels, columns and
rows (such as the default and minimal builds) and what a double-bit error
does.

.. list-table::
   :header-rows: 1

   * - Memory
     - Contents
     - Data bits
     - Codeword bits at 8,192
     - Double-bit error
   * - 0
     - Equivalence table, first codeword of an entry
     - log2(LABELS) + log2(MAX_WIDTH) + log2(MAX_HEIGHT)
     - 46
     - Recovered from the second codeword. No record is poisoned
   * - 1
     - Equivalence table, second codeword of an entry
     - log2(LABELS) + log2(MAX_WIDTH) + log2(MAX_HEIGHT)
     - 46
     - Recovered from the first codeword. No record is poisoned
   * - 2
     - Merge log, first codeword of an entry
     - 2 log2(LABELS) + log2(MAX_WIDTH) + log2(MAX_HEIGHT) + 1
     - 60
     - Recovered from the entry's second codeword. No record is poisoned
   * - 3
     - Feature store, one 64-bit word of a record
     - 64
     - 72
     - The record is poisoned. It still goes to the ring of the frame it
       belongs to, and a label image of that frame is not valid (section 7.4)
   * - 4
     - Free lists
     - log2(LABELS) - 3
     - 15
     - The label read is never allocated again until reset
   * - 5
     - Rightmost-run table
     - log2(MAX_WIDTH) - 1
     - 18
     - The root whose mark was read is watched, and it completes, poisoned,
       at the end of the first later row sweep that it does not continue
       into

Every entry of the equivalence table (the links that merges write and the
roots that the flatten writes) and every merge-log entry is kept in two
separately protected codewords, so a double-bit error in one of them
changes no record. The watch list holds eight roots. A root stays on the
watch list until the end of the row sweep in which its mark failed. A root
that would join a full list is not watched and WATCH_FULL is logged. If its
component ends on that row, its record is lost, so the frame's component
count is short by one and its fg_pixels by the component's area, and its
label is not freed again until reset. Otherwise it completes, poisoned.

A write with ARM set is refused when the first bit, or the second bit with
DOUBLE set, is at or above the codeword width of the chosen memory, or when
the memory number is 6 or 7. A refused write stores the memory number and
DOUBLE as written, leaves ARM clear, cancels any injection that was armed
and sets REFUSED. No memory sees an injection from it. REFUSED reads as set
until the next INJECT write.

10 Reset
========

``rst_n`` resets the whole block and all of its interfaces. The stream sources,
the APB host and the AXI4 subordinate are reset with it, as AXI4 requires. The
reset is synchronous, so s_axis_tready, pready, awvalid, wvalid, arvalid and
the interrupts are low from the first clock edge at which ``rst_n`` is sampled
low until it is sampled high, and bready and rready are low while ``rst_n`` is
low. Reset discards every frame in flight and every buffered beat, record and
error entry, and sets every register to its reset value. The context sets keep
their fields, except the label image and relabel options (section 5.4). A
stream beat or an APB access offered in the first cycle after the edge that
samples ``rst_n`` high is taken as usual. When GRAY_STATS is built, both
histogram buffers are empty from the first cycle after reset, so the commit of
a frame that starts at once does not wait for them. Reset empties the relabel
queue and ends a running job without a status, an interrupt or a log entry. Its
outstanding bursts are forgotten, because the subordinate is reset with the
block. The relabel table keeps no state that a later job uses.

11 Requests That Meet
=====================

The outcome is fixed wherever two requests meet on one register or resource,
as listed below.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Write to CAM_SELECT or a context set in the cycle of a commit
     - The commit copies the old value
   * - W1C write to an interrupt bit in the cycle hardware sets it
     - The bit stays set
   * - Counter clear in the cycle of an event
     - The counter reads 1
   * - ERRLOG_POP in the cycle an entry arrives
     - Both take effect, so with the log full the entry is stored
   * - RING_TAIL write while a frame is being written
     - The new tail is seen within four cycles. Which record first sees it
       is not defined
   * - CAM_CTRL.RESTART in the cycle of a bus error on that ring
     - The ring is halted
   * - INJECT write while an injection is armed
     - The new value replaces the armed one. A refused write cancels the
       armed one (section 9.1)
   * - INJECT_BITS write while an injection is armed
     - The armed injection keeps the bits it was armed with
   * - Errors lost in the labeler's queue in the cycle an entry finds the
       log full
     - Both add to the lost count
   * - LUT write while a frame is classified
     - Section 5.5
   * - A frame published in the cycle a job ends and leaves the queue
     - The ending job frees its place first, so the new job is queued
   * - A job dropped in the cycle another job of the same camera ends
     - The end is reported a cycle after the drop. Both set
       CAM_IRQ.RELABEL, and RELABEL_STATUS then shows the job that ended,
       while RELABEL_DROPS and the RELABEL_DROP entry keep the drop
   * - A frame's first label-image burst in the cycle a job is queued, with
       overlapping areas
     - Either the job is queued as aborted or it is aborted within 16 cycles.
       Its outcome is ABORTED either way
   * - An abort in the cycle a job ends
     - The job keeps the outcome it ends with
   * - Relabel reads and the label image or remap writes of later frames
       on one address
     - Section 7.7. The job is aborted, and the order of the accesses on
       the bus is free
   * - Final-image writes and records, label image or remap bursts on the
       write channels
     - Section 7.5
   * - Write to FINAL_BASE or FINAL_STRIDE while a job runs
     - The job keeps the values copied at its frame's commit
   * - RELABEL_DROPS clear in the cycle of a drop
     - The counter reads 1

12 Throughput and Latency
=========================

The block sustains four pixels per clock with no input stall at widths up to
8,192 and 32 cycles of horizontal blanking, as long as the record rate stays
within the bus bandwidth. Each component record is on the bus within two line
times plus 256 cycles of the input beat that completes the 3x3 windows of its
component's last pixel. A line time is the frame's ceil(W/4) beats plus its
horizontal blanking. Records beyond the bus bandwidth queue, and a full queue
holds back the labeler and then the input, without losing a record.
Repeated merge chains (section 12.2) and a narrow frame that follows a wide
one (section 12.1) miss these figures, as the known issues list.

The reference beat credits the look-ahead of the 3x3 stages and nothing
else. For a last pixel (x, y) it is the beat that carries pixel (x + S,
y + S), where S is the number of 3x3 stages built (0 in the minimal build, 3
wherever the gray stage and both morphology stages are built). Every
built stage holds back one row and one column in each of its modes, pass
included, so S depends on the build and not on the frame's context. Where
x + S lies past the row, the row's last beat is taken. Where y + S lies below
the frame, the count starts from the frame's last beat and each padded row
adds ceil(W/4) beats at one beat per cycle.

With the label image on, its writer adds no stall of its own while the bus
takes the image beside the records. The densest row at width 8,192 (4,096
one-pixel runs) gives it 1,024 beats, which at one beat per clock take 1,024
of the row's 2,080 cycles of line time, and an empty row takes it as long.

The relabel engine never holds the labeling path. Final-image data holds the
write data channel for at most 17 beats at a time (section 7.5), and records,
label image and remap bursts take the write channels ahead of it otherwise.

12.1 Frame Switch
-----------------

A frame that waits at another camera's input costs the input no cycle of its
own at a switch. Its first eight beats are already in the camera's input
buffer when the frame before ends, and the camera's next beat is taken eight
cycles after the last beat of that frame. A frame of the camera that was
granted last starts when the camera offers it, after the camera's own line
blanking. Neither case depends on a change of width or of context set.

A switch also delays the next frame inside the block. The pipeline is
padded after a frame ends (section 4), and the ended frame pushes its last
rows out at its own width, each taking ceil(W/4) cycles at the run encoder
input, while the next frame's beats wait in the elastic buffer. In the
minimal build that is the ended frame's padding row. In the default build it
is also the three rows that drain the 3x3 stages, so the next frame waits
about four row times of the ended frame. The lag is recovered from the line
blanking of the rows that follow, so it does not reach the input, but the
records of the next frame's first rows are late by that much and miss the
bound of section 12 where the next frame is narrow (known issue).

The table below gives the worst record latency from the block input, for
frames 312 to 576 wide and 6 rows high on camera 1 that were offered while a
frame of 8,192 x 6 was on the wire from camera 0, with 32 cycles of blanking
per line (``make test``, tests ``top_latency_switch`` and
``top_default_latency_switch``).

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Build
     - Frames measured
     - Worst latency, cycles
     - Bound, cycles
   * - Minimal
     - 4
     - 2,112 to 2,249
     - 476 to 608
   * - Default
     - 4
     - 9,895 to 10,215
     - 476 to 608

The table below gives the switches measured at width 5,120 with 32 cycles of
blanking per line and random memory backpressure, in the minimal and the
default build (tests ``top_cams`` and ``top_default_cams``). The figures are
the same in both builds and at every switch of a kind.

.. list-table::
   :header-rows: 1
   :widths: 46 14 20 20

   * - Switch
     - Switches per build
     - Last beat to the next beat taken at the input, cycles
     - Beats of the next frame taken before the last beat
   * - Another camera, same width and set number
     - 3
     - 8
     - 8
   * - Another camera, width 5,120 to 4,096, another set number
     - 1
     - 8
     - 8
   * - Same camera, same set
     - 1
     - 33
     - 0
   * - Same camera, another set of the same width
     - 1
     - 33
     - 0
   * - Same camera, another set and width
     - 2
     - 33
     - 0

Of the 33 cycles of a switch within one camera, 32 are the camera's own
blanking after its last line. Where the pipeline had caught up with the input
when a frame ended, the run encoder input was idle for 1,281 cycles in the
minimal build and 1,283 in the default build between the frame's last beat
and the next frame's first (1,025 in the minimal build after a frame of
4,096). Where the next frame's beats were already waiting, it was idle for
one or two cycles, and once for 258 cycles in the default build, where a
frame of 5,120 followed one of 4,096.

Over four frames of 5,120 x 128 and one of 4,096 x 128 from four cameras,
the input took 3.899 pixels per clock from the first beat to the last, which
is the rate that the line blanking leaves (1,280 beats in 1,312 cycles at
5,120). The granted camera never stalled. A camera that was not granted
stalled only while another camera's frame was in flight and for seven cycles
at its own switch. The run encoder input was at most 1,288 cycles behind the
block input in the minimal build and 5,407 in the default build, whose three
3x3 stages add about three line times. With four frames of 8,192 x 64 in the
default build (``top_default_cams_wide``), the input figures were the same,
and the lag peaked at 8,223 cycles with no stall.

12.2 Flatten Lag
----------------

The figures in this section are for width 8,192 and 32 cycles of horizontal
blanking. A line then takes 2,080 cycles, of which 2,048 carry beats.

The labeler sweeps two runs and two upper runs per clock. The densest row, a
one-pixel run on every other column, holds 4,096 runs and is swept in 2,048
cycles, so every row leaves its 32 cycles of blanking, less the row overhead of
section 12.3, to recover lag. After each row the flatten resolves that row's
merge-log entries at two per clock, and a row that looks up a label merged on
the row above waits for it. A row that carries a chain of M merges therefore
holds the next row for about M/2 + 17 cycles. While the sweep waits, the run
FIFO fills first. Its 1,024 runs are 512 beats of the densest input, and the
elastic buffer, which holds at least 2,560 beats, takes the rest of the lag.

A chain of k merges links k + 1 components whose ranks fall strictly in
sweep order. Ranks follow the raster order of each component's first run, so
these components start on k + 1 different rows, and the chain takes k + 1
rows to build. One row holds at most 4,095 chained merges (a staircase of
4,096 steps), which flatten in 2,065 cycles. The run FIFO takes 512 of
them, so the lag at the run encoder input peaks near 1,553 cycles (1,529 in
``top_stair_chain``, ``make test-release``), well inside the elastic buffer. The
dense rows that follow recover the part of their blanking that the sweep
leaves (section 12.3), so the lag is gone within a few hundred rows, long
before the 4,096 rows that the next chain of that length needs.

Only a lookup of a label whose target was itself merged later in the row
waits. Every other merged label takes its target from the table at once, so
a chain of one or two merges never holds the next row. The flatten replays
the log newest first, while the next row looks up a chain's labels oldest
first, from left to right. The first waiting lookup of that row is therefore
released only near the end of the flatten.

Shorter chains can stand side by side and return sooner. With chains of k
merges, floor(4,096/(k + 1)) of them fit in one row, and they can return
every k + 4 rows: k + 1 rows that build them, the chain row and two rows of
stems that look up the chain, with every row in between as dense as the
chains allow. Such a row recovers lag only with the part of its blanking
that the sweep leaves. In test ``top_rate_chain`` (run with ``+rate_trace``),
whose rows between the chain rows carry about 4,000 one-pixel runs, each of
them recovered 20 cycles. The table below sets the recovery of one period at
that rate against the flatten time of one chain row at two entries per
clock.

.. list-table::
   :header-rows: 1

   * - Merges per chain
     - Chains per row
     - Merges per chain row
     - Flatten, cycles
     - Period, rows
     - Recovered per period, cycles
     - Lag added per period, cycles
   * - 4,095
     - 1
     - 4,095
     - 2,065
     - 4,099
     - 81,980
     - none
   * - 1,023
     - 4
     - 4,092
     - 2,063
     - 1,027
     - 20,540
     - none
   * - 255
     - 16
     - 4,080
     - 2,057
     - 259
     - 5,180
     - none
   * - 127
     - 32
     - 4,064
     - 2,049
     - 131
     - 2,620
     - none
   * - 63
     - 64
     - 4,032
     - 2,033
     - 67
     - 1,340
     - 693
   * - 31
     - 128
     - 3,968
     - 2,001
     - 35
     - 700
     - 1,301
   * - 15
     - 256
     - 3,840
     - 1,937
     - 19
     - 380
     - 1,557
   * - 7
     - 512
     - 3,584
     - 1,809
     - 11
     - 220
     - 1,589
   * - 3
     - 1,024
     - 3,072
     - 1,553
     - 7
     - 140
     - 1,413

A single chain row, even of 4,095 merges, stays inside the run FIFO and the
elastic buffer, and chains of 127 merges or more are recovered before the
next one. Repeated chains of 3 to 63 merges add lag on every period, so at
two entries per clock the lag has no bound, and the input stalls once the
run FIFO and the elastic buffer are full.

In ``top_rate_chain`` (64 chains of 63 merges every 67 rows, 268 rows, minimal
build) the row after each chain row was held 2,702 cycles in the first
period and 3,214 to 3,269 cycles in the later ones, more than the 2,033
cycles of the flatten alone. The flatten passes its resolved merges to the
feature store through a queue of eight pairs, so it runs no faster than the
feature store takes them. The feature store folds merges into one winner at a
time, and every change of winner, 64 on each chain row, costs it cycles while
the sum of the winner before is written back. The input stalled 5,791 cycles
and the lag peaked at 4,523 cycles. In the default build
(``top_default_rate_chain``) the input stalled 6,607 cycles and the lag
peaked at 11,709 cycles, of which about three line times are the 3x3 stages
(``make test``).

A wider flatten alone does not bound the lag. By the same count, and with the
feature store's wait left out, chains of 63 merges need four entries per
clock, chains of 31 merges six, chains of 15 merges eleven and chains of 3
merges twenty-five. The lag of repeated chains is bounded only if the next
row's lookups stop waiting for the whole flatten.

12.3 Row Overhead
-----------------

The densest row at width 8,192 holds 4,096 runs, which reach the labeler as
2,048 cycles of input events. Every other cycle of such a row in which the
labeler does not wait for input is overhead. The overhead must not exceed 16
cycles, so that the densest row leaves at least 16 of its 32 blanking cycles
to recover lag, in every build and with the label image on.

Three cycles after a row's last event the labeler hands the row to the
table, which starts the row's flatten. The row's last upper runs retire
meanwhile, and the next row's upper runs are fetched once the flatten has
started. The next row begins when that retirement is over and its first
events are waiting. The flatten's merges reach the feature store only after
the retirement, because a tally names its upper run's root as of the row
before and must reach the store before a merge of the new row moves that
root. A row that ends a frame retires in full
before it is handed to the table, so that the frame-end operation follows
every close of the frame.

The feature store issues two operations per clock, the rate of the densest
row, so it falls behind only at bank conflicts and catches up in the
blanking. Its bank queues hold 16 operations and its reorder buffer 128
runs, and the rightmost-run table's write queues hold 16 words per bank.
These absorb the bank conflicts of a dense row of labels from random banks.
Closes count among the two operations, and finished components leave the
store through a done queue of 32 entries, two per clock, to the filter,
which drops, frees and maps two per clock and queues one kept record per
clock. An empty row under 4,096 one-pixel components therefore closes them
within its own line time.

The table below gives the overhead that the rate tests without input stall
print for the densest rows of each frame, the worst row and the mean (``make
test``).

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Frame
     - Densest rows
     - Overhead, worst row, cycles
     - Overhead, mean, cycles
   * - ``top_default_rate_comb``
     - Default, label image on
     - Comb, 8,192 x 512
     - 511
     - 14
     - 13
   * - ``top_default_rate_checker``
     - Default, label image on
     - Checkerboard, 8,192 x 256
     - 255
     - 25
     - 9
   * - ``top_default_rate_comb2``
     - Default, label image on
     - Two-sided comb, 8,192 x 384
     - 288
     - 25
     - 8
   * - ``top_default_rate_checker``
     - Default, label image on
     - Spirals, 8,192 x 128
     - 2
     - 9
     - 9
   * - ``top_default_rate_nest``
     - Default, label image on
     - Nested U shapes, 8,192 x 256
     - 130
     - 12
     - 10
   * - ``top_default_rate_dash``
     - Default, label image on
     - Dashes, 8,192 x 128
     - 1
     - 8
     - 8
   * - ``top_rate_comb``
     - Minimal
     - Comb, 8,192 x 256
     - 255
     - 9
     - 8
   * - ``top_rate_checker``
     - Minimal
     - Checkerboard, 8,192 x 256
     - 255
     - 9
     - 9
   * - ``top_rate_checker``
     - Minimal
     - Spirals, 8,192 x 128
     - 2
     - 9
     - 9
   * - ``top_rate_nest``
     - Minimal
     - Nested U shapes, 8,192 x 256
     - 130
     - 14
     - 11
   * - ``top_rate_comb2``
     - Minimal
     - Two-sided comb, 8,192 x 384
     - 288
     - 23
     - 8
   * - ``top_rate_dash``
     - Minimal
     - Dashes, 8,192 x 128
     - 1
     - 8
     - 8
   * - ``top_rate_gaps``
     - Minimal
     - Two bands of teeth with 16 empty rows, 8,192 x 64
     - 46
     - 9
     - 8
   * - ``top_rate_gaps``
     - Minimal
     - Teeth below 16 empty rows, 8,192 x 64
     - 47
     - 9
     - 8

The worst rows of the checkerboard in the default build and of the two-sided
comb in both builds exceed 16 cycles, as do those of the staircase tests and
of the three-hop test in the default build, which stall the input (known
issue).
