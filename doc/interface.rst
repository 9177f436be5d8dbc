.. =============================================================================
.. interface.rst: Belfort-ATW interface specification
.. =============================================================================

=====================================
Belfort-ATW Interface Specification
=====================================

1. Function
===========

Belfort-ATW is a late-stage reprojection engine for two eyes. It reads one
rendered eye buffer per eye from memory through a 512-bit AXI4 read port,
warps it to the newest head pose with per-channel lens distortion and
chromatic-aberration correction, and sends two video streams in display order
on AXI4-Stream. Software programs it through APB4 and submits eye buffers and
timestamped poses into queues. The display controller supplies vsync and
line-start pulses.

Each frame is cut into slices. At a programmed point before each slice the
engine latches the newest pose that has become due and forms one 3x3
homography per eye. Every output pixel is mapped through the distortion mesh
and the homography to one source coordinate per color channel, sampled with a
bilinear filter and rounded to 10 bits per channel.

This document gives everything that is visible at the ports and registers, and
every arithmetic step, so that a reference model can match the output bit for
bit.

2. Parameters
=============

The top level, ``bat_top``, has the parameters below. Every listed value
builds, passes lint and runs the top-level tests.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Values
     - Meaning
   * - PIX_PER_CLK
     - 2
     - 1, 2, 4
     - Pixels per video beat, and pixels per clock of each eye's pipeline
   * - MAX_WIDTH
     - 2880
     - 1280, 2880, 4096
     - Largest active width in pixels
   * - OUTSTANDING
     - 512
     - 64, 256, 512
     - AXI reads in flight
   * - CACHE_LINES
     - 8192
     - 256, 512, 1024, 4096, 8192
     - Cache lines (texel tiles) per eye
   * - REQ_DEPTH
     - 1024
     - 256 to 2048
     - Request-queue entries per eye

The active height is at most 4,096 lines in every build.

3. Ports
========

All ports are synchronous to ``clk``. The table below lists them.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - Engine clock, 450 MHz in the reference flow
   * - rst_n
     - in
     - 1
     - Asynchronous reset, active low
   * - apb_psel, apb_penable, apb_pwrite
     - in
     - 1
     - APB4 control
   * - apb_paddr
     - in
     - 12
     - Byte address, word-aligned
   * - apb_pwdata
     - in
     - 32
     - Write data
   * - apb_pstrb
     - in
     - 4
     - Byte strobes
   * - apb_pprot
     - in
     - 3
     - Ignored
   * - apb_prdata
     - out
     - 32
     - Read data
   * - apb_pready
     - out
     - 1
     - Wait state when low
   * - apb_pslverr
     - out
     - 1
     - Error response
   * - axi_arvalid, axi_arready
     - out, in
     - 1
     - Read address handshake
   * - axi_arid
     - out
     - 8
     - Read ID
   * - axi_araddr
     - out
     - 40
     - Byte address, 64-byte aligned
   * - axi_arlen
     - out
     - 8
     - Beats minus one
   * - axi_arsize, axi_arburst
     - out
     - 3, 2
     - Always 6 (64 bytes) and INCR
   * - axi_arcache, axi_arprot, axi_arlock, axi_arqos
     - out
     - 4, 3, 1, 4
     - Always 0011, 000, 0 and 0000
   * - axi_rvalid, axi_rready
     - in, out
     - 1
     - Read data handshake
   * - axi_rid
     - in
     - 8
     - Read ID
   * - axi_rdata
     - in
     - 512
     - Read data
   * - axi_rresp
     - in
     - 2
     - OKAY, EXOKAY, SLVERR or DECERR
   * - axi_rlast
     - in
     - 1
     - Last beat of a burst
   * - vid0_tdata, vid1_tdata
     - out
     - 30 x PIX_PER_CLK
     - Pixels of the left (0) and right (1) eye
   * - vid0_tvalid, vid1_tvalid
     - out
     - 1
     - Beat valid
   * - vid0_tready, vid1_tready
     - in
     - 1
     - Display ready
   * - vid0_tuser, vid1_tuser
     - out
     - 1
     - Start of frame, on the first beat of the first active line
   * - vid0_tlast, vid1_tlast
     - out
     - 1
     - End of line, on the last beat of every line
   * - disp_vsync
     - in
     - 1
     - One-cycle pulse at the start of each frame
   * - disp_line_start
     - in
     - 1
     - One-cycle pulse at the start of each line
   * - irq
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set

4. Clock and Reset
==================

The engine has one clock and one reset domain. ``rst_n`` asserts
asynchronously and is released through a three-stage synchronizer, so the
engine leaves reset on the third rising edge of ``clk`` after ``rst_n`` rises.
A reset clears every register, queue, counter, cache line and band buffer. The
memory system must be reset together with the engine, as AXI requires.

No port accepts a transfer while the logic behind it is in reset. Until the
synchronized reset is released ``axi_arvalid``, ``axi_rready``,
``vid0_tvalid``, ``vid1_tvalid`` and ``irq`` are low, and ``apb_pready`` is
low. ``axi_rready`` is driven by a register and rises one cycle after the
synchronized reset is released, on the fourth rising edge of ``clk`` after
``rst_n`` rises. It then stays high until the next reset. An APB access that
starts while the synchronized reset is still asserted, including one in the
first cycle after ``rst_n`` rises, is held with wait states and completes
normally once the reset is released. Pulses on
``disp_vsync`` and ``disp_line_start`` during reset are ignored.

After reset each tag bank clears its line state, one set per cycle, in the
first CACHE_LINES / 32 cycles after the synchronized reset is released (256
cycles at the default 8,192 lines). The band walker's first pixels wait until
then, and no lookup is accepted before the cache state is cleared. The time
base starts at zero in the first cycle after the synchronized reset is
released.

5. Register Map
===============

5.1 Access Rules
----------------

Registers are 32 bits wide at word-aligned byte addresses. An APB transfer
completes without wait states once the engine is out of reset, except for one
wait state in the first cycle after the reset is released. PPROT is ignored.
Byte strobes apply to read-write registers. A write to a command register acts
whatever its strobes, and so does a write to IRQ_STATUS, which clears every
bit written as 1. Bits outside the listed fields read as zero and are ignored
when written. A read of a write-only register returns zero. Writes to
read-only registers are ignored without error. An access to an address that is
not listed or not word-aligned completes with ``apb_pslverr`` high, and a read
of it returns zero.

Read-write registers marked F are frame-shadowed: the value in effect is
copied from the register at each frame start. Registers marked S are
slice-shadowed: the value in effect is copied at each slice latch. Registers
marked M take effect at the frame start after a mesh swap request. The other
read-write registers act at once.

All reset values are zero except ID.

5.2 Global Registers
--------------------

The global registers are listed below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits and meaning
   * - 0x000
     - ID
     - RO
     - 0x4254_0100
   * - 0x004
     - CTRL
     - RW F
     - [0] ENABLE
   * - 0x008
     - STATUS
     - RO
     - [0] ACTIVE (enable in effect), [1] BUFFER_VALID (a buffer is in use),
       [4:2] pending submissions, [11:8] pose queue entries, [15:12] retired
       IDs waiting, [16] mesh swap pending eye 0, [17] eye 1, [18] mesh valid
       eye 0, [19] eye 1
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - Event bits of section 5.6
   * - 0x010
     - IRQ_ENABLE
     - RW
     - One enable per IRQ_STATUS bit
   * - 0x014
     - TIME_LO
     - RO
     - Time base bits 31:0; a read captures bits 63:32 for TIME_HI
   * - 0x018
     - TIME_HI
     - RO
     - Time base bits 63:32 as captured by the last TIME_LO read
   * - 0x01C
     - COUNTER_CLEAR
     - WO
     - Writing bit 0 as 1 clears every counter of section 5.7
   * - 0x020
     - ACTIVE_WIDTH
     - RW F
     - [12:0] pixels, a multiple of 16, at most MAX_WIDTH
   * - 0x024
     - ACTIVE_HEIGHT
     - RW F
     - [12:0] lines, a multiple of 4, at most 4,096
   * - 0x028
     - FIRST_ACTIVE
     - RW F
     - [15:0] line number of the first active line, counted from the vsync
       line as 0
   * - 0x02C
     - FRAME_LEAD
     - RW F
     - [31:0] least cycles from vsync to the first active line start
   * - 0x030
     - SLICE_LINES
     - RW F
     - [7:0] lines per slice, a multiple of 4 from 8 to 128
   * - 0x034
     - LATCH_LEAD
     - RW F
     - [31:0] cycles from a slice latch to the predicted start of the slice's
       first line, slices 1 and later
   * - 0x038
     - LATCH_LEAD0
     - RW F
     - [31:0] the same for slice 0
   * - 0x03C
     - LINE_PERIOD
     - RO
     - [31:0] cycles between the two most recent line-start pulses
   * - 0x040
     - PLANE_NX
     - RW S
     - Focal-plane normal x, Q2.30
   * - 0x044
     - PLANE_NY
     - RW S
     - Focal-plane normal y, Q2.30
   * - 0x048
     - PLANE_NZ
     - RW S
     - Focal-plane normal z, Q2.30
   * - 0x04C
     - PLANE_INV_DIST
     - RW S
     - Inverse focal-plane distance, Q8.24 per metre

Values outside the stated ranges give undefined output but never hang the
engine or corrupt the framing.

5.3 Pose Queue
--------------

A pose is staged in the registers below and pushed by a write to POSE_PUSH.
The queue holds eight entries in push order.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits and meaning
   * - 0x060
     - POSE_QW
     - RW
     - Quaternion w, Q2.30
   * - 0x064
     - POSE_QX
     - RW
     - Quaternion x, Q2.30
   * - 0x068
     - POSE_QY
     - RW
     - Quaternion y, Q2.30
   * - 0x06C
     - POSE_QZ
     - RW
     - Quaternion z, Q2.30
   * - 0x070
     - POSE_TX
     - RW
     - Head position x, Q8.24 metres
   * - 0x074
     - POSE_TY
     - RW
     - Head position y, Q8.24 metres
   * - 0x078
     - POSE_TZ
     - RW
     - Head position z, Q8.24 metres
   * - 0x07C
     - POSE_TIME_LO
     - RW
     - Timestamp bits 31:0 in time-base cycles
   * - 0x080
     - POSE_TIME_HI
     - RW
     - Timestamp bits 63:32
   * - 0x084
     - POSE_PUSH
     - WO
     - Any write pushes the staged pose

A push to a full queue drops the oldest entry and counts it in POSE_DROPS.
Section 8.4 gives the selection at a latch and the order of a push and a latch
in the same cycle.

5.4 Submission Queue
--------------------

A submission describes the eye buffers of one rendered frame. It is staged in
the registers below and pushed by a write to SUB_SUBMIT. The queue holds four
pending entries.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits and meaning
   * - 0x0A0
     - SUB_ID
     - RW
     - [15:0] software's identifier
   * - 0x0A4
     - SUB_FORMAT
     - RW
     - [1:0] 0 RGBA8 UNORM, 1 RGBA8 sRGB, 2 RGB10A2, 3 RGBA16F
   * - 0x0A8
     - SUB_WIDTH
     - RW
     - [15:0] buffer width in texels, 1 to 8,191
   * - 0x0AC
     - SUB_HEIGHT
     - RW
     - [15:0] buffer height in texels, 1 to 8,191
   * - 0x0B0
     - SUB_PITCH
     - RW
     - [23:0] bytes from one tile row to the next
   * - 0x0B4
     - SUB_BASE0_LO
     - RW
     - Left-eye buffer address bits 31:0
   * - 0x0B8
     - SUB_BASE0_HI
     - RW
     - [7:0] address bits 39:32
   * - 0x0BC
     - SUB_BASE1_LO
     - RW
     - Right-eye buffer address bits 31:0
   * - 0x0C0
     - SUB_BASE1_HI
     - RW
     - [7:0] address bits 39:32
   * - 0x0C4 to 0x0DC
     - SUB_QW, SUB_QX, SUB_QY, SUB_QZ, SUB_TX, SUB_TY, SUB_TZ
     - RW
     - Render pose, in the pose formats of section 5.3
   * - 0x0E0
     - SUB_SUBMIT
     - WO
     - Any write pushes the staged submission
   * - 0x0E4
     - RETIRE_ID
     - RO
     - [31] valid, [15:0] oldest retired ID; a read with valid set pops it
   * - 0x0E8
     - CURRENT_ID
     - RO
     - [31] valid, [15:0] ID of the buffer in use

Both base addresses must be aligned to the tile size and the pitch must be
a multiple of it, 64 bytes for the 32-bit formats and 128 bytes for RGBA16F.
A SUB_SUBMIT write that breaks this rule
completes with ``apb_pslverr`` high and leaves the queue unchanged.

A submission is retired when the engine will not read it again, and its ID is
then pushed into an eight-entry retire FIFO read through RETIRE_ID. This
happens in three cases:

* A submit to a full queue drops the oldest pending entry, counted in
  SUB_DROPS.
* At a frame start that takes a new buffer, every pending entry older than the
  one taken is discarded, oldest first.
* At a frame start that takes a new buffer, the buffer in use until then is
  retired after the discarded entries.

Each retirement sets IRQ_STATUS bit SUB_RETIRE. A RETIRE_ID read that pops
an entry frees its place before retirements of the same cycle are added.
RETIRE_ID and CURRENT_ID read an ID of zero when not valid. When the retire FIFO is full a
further ID is lost and counted in RETIRE_LOST.

5.5 Per-Eye Registers
---------------------

Each eye has the registers below at base 0x100 (eye 0) and 0x180 (eye 1).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits and meaning
   * - +0x00
     - SRC_FX
     - RW S
     - Source focal length x in texels, Q16.16
   * - +0x04
     - SRC_FY
     - RW S
     - Source focal length y in texels, Q16.16
   * - +0x08
     - SRC_CX
     - RW S
     - Source principal point x in texels, Q16.16
   * - +0x0C
     - SRC_CY
     - RW S
     - Source principal point y in texels, Q16.16
   * - +0x10, +0x14, +0x18
     - EYE_OFS_X, Y, Z
     - RW S
     - Eye position in the head frame, Q8.24 metres
   * - +0x1C to +0x3C
     - KMESH_00 to KMESH_22
     - RW S
     - Mesh-to-tangent matrix, row-major (00, 01, 02, 10, ... 22); columns
       0 and 1 have an LSB of 2^-40, column 2 is Q4.28
   * - +0x40
     - MESH_BASE_LO
     - RW M
     - Mesh address bits 31:0, 64-byte aligned
   * - +0x44
     - MESH_BASE_HI
     - RW M
     - [7:0] mesh address bits 39:32
   * - +0x48
     - MESH_STRIDE
     - RW M
     - [23:0] bytes from one mesh row to the next, a multiple of 64
   * - +0x4C
     - MESH_CELL
     - RW M
     - [1:0] cell size 0: 16, 1: 32, 2: 64 pixels (3 acts as 2)
   * - +0x50
     - MESH_SWAP
     - WO
     - Writing bit 0 as 1 requests a mesh swap at the next frame start
   * - +0x54
     - BORDER_COLOR
     - RW F
     - [29:20] red, [19:10] green, [9:0] blue
   * - +0x58
     - FADE_GAIN
     - RW F
     - [19:0] edge-fade gain, 0 disables the fade

5.6 Interrupts
--------------

IRQ_STATUS has one bit per event in the table below. A bit is set when its
event occurs and cleared by writing 1 to it. When an event occurs in the same
cycle as a write of 1 to its bit, the bit stays set. ``irq`` is high while
any bit of IRQ_STATUS and IRQ_ENABLE are both set. A read of IRQ_STATUS that
completes eight or more cycles after an event at the ports, as defined in
section 5.7, returns its bit set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - 0
     - UNDERFLOW0
     - Left-eye line sent black because its band was not ready
   * - 1
     - UNDERFLOW1
     - Right-eye line sent black
   * - 2
     - FILL_ERROR
     - Texel fill completed with SLVERR or DECERR
   * - 3
     - MESH_ERROR
     - Mesh beat completed with SLVERR or DECERR
   * - 4
     - TIMING_ERROR
     - Short frame lead, line start during a line, or early vsync
   * - 5
     - SUB_DROP
     - Submission dropped from a full queue
   * - 6
     - POSE_DROP
     - Pose dropped from a full queue
   * - 7
     - STALE_LATCH
     - No pose was due at a slice latch
   * - 8
     - FRAME_START
     - A frame started
   * - 9
     - BAND_ABANDON
     - A band was abandoned
   * - 10
     - SUB_RETIRE
     - A submission was retired, also when its ID is lost

5.7 Counters
------------

Counters are 32 bits, read-only, saturate at their maximum, and are cleared
by reset and by COUNTER_CLEAR, which also clears LATCH_LAST, LATCH_MAX and
FIRST_ERR_ADDR. COUNTER_CLEAR also empties the byte counts of the frame in
progress, so the next snapshot holds only the beats that reach their counter
after the cycle of the clear. Byte counts are 64 bits as a LO and HI pair,
read LO first.

An APB read that completes eight or more cycles after an event at the ports
sees it in the counters, LATCH_LAST, LATCH_MAX and FIRST_ERR_ADDR. The event
is the accepted read beat for FILL_ERRORS, MESH_ERRORS and FIRST_ERR_ADDR, the
last beat of the line taken for LINES_SENT, the first beat of the slice's
first line taken on the left-eye stream for LATCH_LAST and LATCH_MAX, the
first beat of the line offered for UNDERFLOW_LINES and ABANDONED_BANDS, and
the line-start pulse when a band is abandoned at an ignored line start
(section 8.6). The global counters are listed below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x200
     - FRAMES
     - Frame starts
   * - 0x204
     - POSE_DROPS
     - Poses dropped from a full queue
   * - 0x208
     - SUB_DROPS
     - Submissions dropped from a full queue
   * - 0x20C
     - STALE_LATCHES
     - Latches at which no pose was due
   * - 0x210
     - TIMING_ERRORS
     - Timing errors of sections 8.2, 8.6 and 8.7; events of one cycle count
       once
   * - 0x214
     - FRAME_RESTARTS
     - Early vsyncs
   * - 0x218
     - LATCH_LAST
     - Cycles from the latest completed slice latch to its first pixel
   * - 0x21C
     - LATCH_MAX
     - Largest LATCH_LAST value since clear
   * - 0x220, 0x224
     - MESH_BYTES_LO, HI
     - Mesh bytes read in the last complete frame, both eyes
   * - 0x228, 0x22C
     - FIRST_ERR_ADDR_LO, HI
     - Start address of the tile of the first failing texel fill since
       clear; HI [31] valid, [7:0] address bits 39:32
   * - 0x230
     - MESH_ERRORS
     - Mesh beats with an error response
   * - 0x234
     - LATCHES
     - Slice latches
   * - 0x238
     - RETIRE_LOST
     - Retired IDs lost to a full retire FIFO

Each eye has the counters below at base 0x300 (eye 0) and 0x340 (eye 1).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - +0x00
     - UNDERFLOW_LINES
     - Lines sent black while a buffer was in use
   * - +0x04
     - ABANDONED_BANDS
     - Bands abandoned (two per abandonment)
   * - +0x08
     - STEP_STALLS
     - Pixel pairs split into two requests
   * - +0x0C
     - TAG_STALLS
     - Cycles the tag unit held back a ready pixel pair
   * - +0x10
     - WALK_IDLE
     - Cycles the walker offered no pixel group while a band it claimed was
       open (from its claim until its last group was accepted or the walker
       stopped it), or while a band buffer was free and the frame had a band
       left to claim (Belfort-ATW Microarchitecture, section 3)
   * - +0x14, +0x18
     - FRAME_BYTES_LO, HI
     - Texel bytes read for this eye in the last complete frame
   * - +0x1C
     - FILL_ERRORS
     - Texel fills completed with an error
   * - +0x20
     - LINES_SENT
     - Active lines sent, black or not

A frame is complete at the next frame start, when FRAME_BYTES and MESH_BYTES
take the count of the frame just ended. Bytes are counted per accepted read
beat, 64 bytes each. A beat reaches its counter three cycles after it is
accepted, so a beat accepted in the frame-start cycle or up to three cycles
before it counts toward the new frame. The HI half of a byte counter reads the snapshot directly, with no
capture on the LO read, and the snapshot changes only at a frame start.

6. Memory Formats
=================

6.1 Eye Buffers
---------------

An eye buffer is stored in tiles of 4x4 texels. The tile at tile column tx
and tile row ty starts at byte address base + ty x pitch + tx x B, where B is
64 bytes for the 32-bit formats and 128 bytes for RGBA16F. Inside a tile the
texel at (x mod 4, y mod 4) starts at byte ((y mod 4) x 4 + (x mod 4)) x P,
where P is 4 or 8 bytes per texel. An RGBA16F tile is one two-beat burst whose
first beat holds texel rows 0 and 1. Memory is little-endian.

The texel formats and their conversion to 16-bit linear components are given
below. Alpha is read and ignored.

.. list-table::
   :header-rows: 1

   * - Format
     - Layout of one texel
     - Conversion of component v
   * - RGBA8 UNORM
     - byte 0 red, 1 green, 2 blue, 3 alpha
     - v x 257
   * - RGBA8 sRGB
     - as RGBA8 UNORM
     - SRGB[v] of section 9.13
   * - RGB10A2
     - 32-bit word, [9:0] red, [19:10] green, [29:20] blue, [31:30] alpha
     - v x 64 + (v >> 4)
   * - RGBA16F
     - half floats, bytes 0 and 1 red, 2 and 3 green, 4 and 5 blue
     - section 9.13

6.2 Distortion Mesh
-------------------

Each eye's mesh is a grid of vertices spaced by the cell size C (16, 32 or 64
pixels). Vertex (c, r) lies on output pixel (c x C, r x C). A mesh for an
active area of W by H pixels has ceil(W/C) + 1 columns and ceil(H/C) + 1
rows. Row r starts at MESH_BASE + r x MESH_STRIDE, and vertex c of the row
occupies 16 bytes at offset 16 x c. The vertex record is given below. Each
direction component is a signed 16-bit mesh unit that KMESH maps to the eye's
tangent space.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0, 1
     - Red direction x
   * - 2, 3
     - Red direction y
   * - 4, 5
     - Green direction x
   * - 6, 7
     - Green direction y
   * - 8, 9
     - Blue direction x
   * - 10, 11
     - Blue direction y
   * - 12 to 15
     - Ignored

The engine reads each mesh row once per frame, after that frame's start, in
bursts of at most 16 beats that never cross a 4 KB boundary. A beat that
returns an error response makes its four vertices invalid for that frame.

7. Video Output
===============

Each beat carries PIX_PER_CLK pixels. Pixel p of the beat is
``tdata[30p+29:30p]`` and lies left of pixel p+1. A pixel holds red in bits
29:20, green in 19:10 and blue in 9:0. Every line carries exactly
ACTIVE_WIDTH / PIX_PER_CLK beats, with ``tlast`` on the last beat. ``tuser``
is set on the first beat of the first active line of each frame and on no
other beat. ``tdata``, ``tuser`` and ``tlast`` hold while ``tvalid`` is high
and ``tready`` is low, and ``tvalid`` does not fall before the beat is taken. While
``tvalid`` is low, ``tuser`` and ``tlast`` are low.

Active line a of a frame is sent after the line-start pulse of display line
FIRST_ACTIVE + a, counting the vsync line as 0. The first beat is offered in
the cycle after the pulse at the earliest. Both streams send the same lines
and are independent in their handshakes.

While the engine is disabled the streams send nothing, except the lines of the
previous frame that are still sent after the frame start that clears the
enable (section 8.7). While it is enabled without a buffer in use every active
line is sent black with full framing.

8. Frame, Slice and Band Timing
===============================

8.1 Display Timing
------------------

A ``disp_vsync`` pulse starts a frame and is treated as the line-start pulse
of display line 0, whether or not ``disp_line_start`` is high in the same
cycle. Each further ``disp_line_start`` pulse starts the next display line.
LINE_PERIOD is measured between consecutive line starts of any kind and is
updated two cycles after the pulse. An APB read that completes three or more
cycles after the pulse sees the new value. The engine sees a line start three
cycles after its pulse at the port, and the first beat of a line is offered no
earlier than that.

8.2 Frame Start
---------------

A frame starts at every vsync. The frame start is registered, so it acts in
the cycle after ``disp_vsync`` is high at the port. In that cycle the engine
does the following, in order:

1. Copies the frame-shadowed registers (F).
2. If submissions are pending, takes the newest as the buffer in use, retires
   the older pending entries and the previous buffer in use (section 5.4), and
   clears every cache line of both eyes. Otherwise it keeps the buffer in use.
3. For each eye with a mesh swap pending, copies the mesh registers (M) and
   marks the mesh valid. A swap requested in the frame-start cycle applies at
   the next frame start.
4. Counts the frame in FRAMES, sets FRAME_START, and snapshots the byte
   counters. An APB read that completes five or more cycles after the vsync
   pulse at the port sees these updates.
5. Checks the display timing: if the first active line starts less than
   FRAME_LEAD cycles after the vsync, a timing error is counted when that line
   starts.

While the enable in effect is clear the engine fetches nothing, fires no latch
and sends no line of the frame. The lines of the previous frame that are still
sent after the frame start go out all the same (section 8.7). The short-lead
check of step 5 and the early-vsync test of section 8.7 are made, and counted
in TIMING_ERRORS and FRAME_RESTARTS, also while the enable in effect is clear.
An eye that is enabled without a buffer in use or without a valid mesh fetches
no mesh rows, renders nothing and sends every active line black with full
framing, and these lines do not count as underflows. FRAMES counts every vsync
after reset, whether or not the engine is enabled. Band rendering of a frame
starts after its frame start, and the mesh rows of a frame are fetched only
after its frame start.

8.3 Slices and Latch Points
---------------------------

The active lines are cut into slices of SLICE_LINES lines (S), so slice k
holds active lines k x S to min((k+1) x S, ACTIVE_HEIGHT) - 1. The latch of
slice k fires in the cycle

  t_vsync + max(9, (FIRST_ACTIVE + k x S) x P - L_k)

where t_vsync is the cycle in which ``disp_vsync`` is high at the port, L_0
is LATCH_LEAD0 and L_k for k > 0 is LATCH_LEAD, and P is the period between
the last two line starts before the vsync (zero until two line starts have
come after reset). The minimum of 9 cycles covers the frame-start copy and
the latch arithmetic. Latches fire in slice order, and only while the enable
in effect is set. When P is zero, slice 0 latches at t_vsync + 9 and the
later slices follow as soon as the homography is free.

A latch fires at the earliest one cycle after the previous homography ends.
The homography starts one cycle after the latch, so it reads the new pose and
slice configuration. It takes a fixed time: both eyes' matrices of the slice
are ready for rendering in cycle t_L + 104, where t_L is the latch cycle, and
the homography ends in that cycle, so the latches of one frame are at least
105 cycles apart. A latch that falls due while the homography of the previous
latch is still being computed fires in the cycle after that computation ends.
A latch that has not fired by the start of the slice's first line still
fires, late, and is counted normally. A frame start abandons a homography
computation in progress.

Each eye has a band walker, which takes the bands of the frame in order and
sends the block corners of each band (section 9.6) to the vertex transform
(section 9.7). The walker is on one slice at a time. When its next band
belongs to a later slice, it moves on to that slice once every corner of its
last band of the old slice has returned from the vertex transform, and no
later than the cycle in which the next band takes a buffer (section 8.5). The
matrix of slice k replaces that of slice k - 2. An eye whose walker is still
on slice k - 2 in cycle t_L + 103 gets its matrix in the cycle after the
walker moves on, and the homography then ends when both eyes have their
matrices.

An eye renders a frame when, at its frame start, the enable is set, a buffer
is in use, the eye's mesh is valid and ACTIVE_HEIGHT is at least 4 (section
8.2). The walker of such an eye takes up the frame once the corners of the
previous frame have drained. It is on the slice of its first band from a cycle
no later than the one in which that band takes a buffer, and until then the
eye counts as on slice 0. Slice 0 is therefore held for every eye that renders
the frame, whether or not its walker has begun, and slice 2 replaces it only
once that walker has moved on. An eye whose first band lies in a later slice,
because bands were abandoned before its walker began (section 8.5), leaves
slice 0 when its walker takes up that band's slice. An eye that does not
render the frame is on no slice and holds none, so the homography never waits
for it. The walker of an eye that renders the frame moves on as its bands are
rendered or abandoned, which the line starts drive, so every hold ends, at the
latest at the next frame start, and every later latch fires as given above. A
frame start, an early vsync included (section 8.7), ends the holds of the old
frame together with the computation, and the holds of the new frame start
again at slice 0. After reset no slice is held until the first frame start.

For example, with leads that make slices 0, 1 and 2 latch at t_vsync + 9,
t_vsync + 114 and t_vsync + 219, the matrices of slices 0 and 1 are ready at
t_vsync + 113 and t_vsync + 218. Slice 2's matrix is ready at t_vsync + 323
for an eye that does not render the frame or whose walker is on slice 1 by
t_vsync + 322, and otherwise in the cycle after that walker moves on. The
latch of slice 3 fires at its own time or in the cycle after both eyes have
slice 2's matrix, whichever is later. No line of slices 0 and 1 is sent black
because its matrix was replaced.

With 8-line slices and two band buffers, bands 0 and 1 take both buffers and
band 2 takes one only once line 3 has been read. The walker moves on to
slice 1 once the last corner of band 1 has returned, which does not wait for
a buffer, so slice 2's matrix is stored then and the latch of slice 3 does not
wait for line 3 to be read. With leads that latch slices 1 and 2 before
active line 0, slice 3 latches at its own time whenever that falls after
both walkers have moved on, and it takes the pose due then.

At most four latches wait for their first pixel at a time for the LATCH_LAST
measurement (section 8.4), a further latch is not measured, and a latch that
fires after its slice's first beat has been taken is not measured. A latch
whose slice's first line is never sent on the left-eye stream, because its
start was ignored (section 8.6) or cut off by an early vsync (section 8.7),
is not measured either. Its place is freed when the first beat of a later
line is taken, and at every frame start. A line of an earlier frame that is
still sent after a frame start (section 8.7) is not a later line. Its first
beat neither ends a measurement of the new frame nor frees a place.

8.4 Pose Selection
------------------

At a latch at time base value T the engine selects, among the pose-queue
entries, the most recently pushed one whose timestamp is at most T. The
selected entry and every entry pushed before it leave the queue, and the
selected pose becomes the latched pose. When no entry qualifies the previous
latched pose is kept, and the latch counts in STALE_LATCHES and sets
STALE_LATCH. After reset the latched pose is the identity (qw = 2^30, every
other field zero). The latch also copies the slice-shadowed registers (S) and
counts in LATCHES.

A pose pushed in the cycle of a latch is not seen by that latch. When the
queue is full in that cycle, the latch removes its entries first and the push
uses the space freed. A pose is dropped only if the queue is still full after
the latch.

LATCH_LAST is the cycle in which the first beat of the slice's first line is
taken on the left-eye stream, minus the latch cycle of section 8.3, plus one.

8.5 Bands and Underflow
-----------------------

Each eye renders its frame in bands of four active lines, numbered from 0 at
the top. Band buffers per eye hold rendered bands: two with PIX_PER_CLK 1 or
2, and three with PIX_PER_CLK 4, where a band's four lines take nearly all of
the four line periods of the band before it. The buffers are numbered from 0.
Bands are rendered in order, after their frame start, and band b is rendered
only once a buffer is free. It then takes the free buffer with the lowest
number. The bands of a slice are rendered only after that slice's latch.

Only active lines have line starts in the sense of this section and section
8.6. A line begins to be sent at its line start, or, when its start waits
(section 8.6), once the line before it has been sent, which is when the
display has taken its last beat. The tests below are made at that moment. When
active line a begins to be sent and band a >> 2 is complete, the line is read
from the band buffer. When the band is not complete, or has been abandoned,
the line is sent black, is counted in UNDERFLOW_LINES and sets UNDERFLOW0 or
UNDERFLOW1. A band that completes later serves its remaining lines normally.

When the last line of band b begins to be sent and band b is still
incomplete and not already abandoned, bands b and b+1 are abandoned. The
remaining lines of both are sent black and counted as underflows, the buffers
of both are freed at once, and ABANDONED_BANDS counts two. An ignored start
of the last line of band b (section 8.6) abandons bands b and b+1 in the same
way when band b is incomplete and not already abandoned at that start.
Rendering goes on at band b+2. A band b+2 that has already taken a buffer
keeps it and its rendering, and otherwise the rendering restarts at band b+2.
Band b+2 can hold a buffer only with three buffers and only when bands b and
b+1 hold the other two, and no band after b+2 holds one. No line reads the
buffer of band b or b+1 when they are abandoned, so a buffer that a waiting
line or the line being sent still reads belongs to an earlier band and is
not freed by the abandonment.

A buffer is freed in the following cases:

1. The last line of its band has been read.
2. Its band is abandoned.
3. Its band has ended and no line of the band waits or is being read. A band
   ends when the start of its last line is ignored (section 8.6), and every
   band of a frame ends at the next frame start.
4. An early vsync frees every buffer (section 8.7).

Texel reads have no latency bound (section 10). When work of the frame two
frame starts back, or of one an even number of frame starts back, is still in
flight at a frame start, because its reads return more than a frame period
late, rendering of the new frame starts only once that work has reached the
band buffers, where it is written or dropped. Lines whose band is not
complete when they begin to be sent are then sent black and counted as
underflows by the rules above.

8.6 Line Start During a Line
----------------------------

When a line-start pulse arrives while the previous line is still being sent
(its last beat not yet taken), that line is finished first, a timing error is
counted, and the new line is sent right after it. At most one such pending
line start is kept; a further pulse before the pending line starts is counted
as a timing error and ignored for sending.

An ignored line is missing from the stream. It is not counted in LINES_SENT
or UNDERFLOW_LINES. When it is the last line of its band, the band ends. If
the band is then complete, its buffer is freed once the band's waiting line
has been read (section 8.5), which is earlier than the ignored line would
have been read had it been sent after the waiting line, so the ignored start
costs only its own line. If the band is then incomplete, bands b and b+1 are
abandoned as at a last line that begins to be sent (section 8.5).

For example, line 4b+1 is still being sent when line 4b+2 starts, and the
start of line 4b+3 arrives while line 4b+2 waits. Band b is complete at that
start, and line 4b+2 has been sent before line 4b+4 starts. The buffer of
band b is freed once line 4b+2 has been read, and the band that takes it
(band b+2 with two buffers, b+3 with three) is rendered into it. That band
has the time from the read of line 4b+2 to its own first line start for its
4B clocks of rendering (section 8.8). When it is complete by then, and no
other band of the frame is late, the outcome is as follows:

* Every active line other than 4b+3 is read from its band, and none is sent
  black.
* UNDERFLOW_LINES and ABANDONED_BANDS do not change, and LINES_SENT counts
  one line fewer than ACTIVE_HEIGHT for that frame.
* TIMING_ERRORS counts two, for the pending and the ignored start. Of the
  status bits of section 5.6 the example sets TIMING_ERROR and neither
  UNDERFLOW nor BAND_ABANDON bit.

8.7 Early Vsync
---------------

A vsync that arrives before the last active line of the current frame has
started is an early vsync. For this test a line has started once its line
start has arrived, whether the line is sent at once, waits or is ignored
(section 8.6). The line being sent is finished. A pending line start (section
8.6) is dropped without sending, also when the vsync comes in the cycle in
which that line would begin to be sent. The frame start acts in the cycle
after the pulse (section 8.2), so the waiting line is dropped when the pulse
comes no later than the cycle in which the last beat of the line before it is
taken. The rendering of the old frame stops and its queued work drains without
output. Every band buffer is freed at once, or, when the line being sent reads
a buffer, once that line has been read. Band numbering restarts at 0,
FRAME_RESTARTS and a timing error are counted, and the new frame starts as in
section 8.2. A vsync that arrives later than usual needs no action, because
the previous frame has then sent all its lines.

At a vsync that is not early, a line of the old frame may still be waiting or
being sent. The vsync and the starts of blanking lines are not line starts of
section 8.6, so they count no timing error and never take the waiting slot.
The old lines are sent with the old frame's ACTIVE_WIDTH and buffer in use,
and the buffer of their band is freed once no line of that band waits or is
being read (section 8.5, case 3), whether or not the line is its band's last.
An old line whose band is incomplete is sent black and counted in
UNDERFLOW_LINES, and it abandons no band. Every other buffer is freed at the
frame start. The new frame's band 0 does not wait when a buffer is left free,
which is always so with three buffers, and with two buffers when only one old
band still has a line to send.

8.8 Where the Targets Apply
---------------------------

The throughput target (no underflow) and the overfetch target (DRAM bytes
per frame at most 1.25 times the unique 64-byte lines touched) are stated for
the 32-bit formats, whose 64-byte tiles the bandwidth budget assumes, at the
default CACHE_LINES of 8,192, for scale up to 1.2, rotation deltas up to 15
degrees and memory latency between 300 and 600 cycles. They hold at the
default display rate, about 88% of the stream's beats, with PIX_PER_CLK 2.
With PIX_PER_CLK 4 the throughput target is measured on a 4,096-pixel window
whose display takes a beat in 88% of the cycles at scale 1.0 and a 15-degree
roll, and four pixels per clock are sustained only while the cache hits. With
PIX_PER_CLK 1 a stream carries at most 450 Mpixel/s, so the display rate must
stay within 88% of that. The blanking of each line must also cover the memory
latency. A buffer is released when the last line of its band has been read,
which leaves the band that takes it next 5P - B cycles (two buffers) or 9P - B
cycles (three) before that band's first line, for 4B clocks of rendering,
where P is the line period and B the beats of a line. With two buffers the
blanking 5(P - B) must therefore exceed the memory latency and the pipeline,
about 700 cycles at a latency of 600. The default panel gives 1,300 (P of 1,700, B of
1,440). A display with shorter blanking, such as a 1,024-pixel line at 88% of
the beats with PIX_PER_CLK 1, is outside the throughput target.

RGBA16F moves 128 bytes per tile, and the swept caches of 256 to 4,096 lines
hold less than one tile row of a full-width band, so their figures are
measured and reported. The overfetch target holds for every active width up to MAX_WIDTH.

9. Arithmetic
=============

9.1 Notation
------------

All values are two's-complement integers, and every product and sum is exact
before the rounding step that is named. The following operations are used:

* rs(x, s) = floor((x + 2^(s-1)) / 2^s) for s > 0, rounding half up.
* fl(x, s) = floor(x / 2^s), an arithmetic shift right.
* sat(x, n) clamps x to [-2^(n-1), 2^(n-1) - 1].
* Q m.n is a signed value of m + n bits with n fraction bits.

9.2 Relative Rotation
---------------------

Let r = (rw, rx, ry, rz) be the render pose quaternion of the buffer in use
and d = (dw, dx, dy, dz) the latched pose quaternion, all Q2.30. The relative
rotation q = conj(r) x d is

.. code-block:: none

   qw = sat(rs(rw*dw + rx*dx + ry*dy + rz*dz, 30), 32)
   qx = sat(rs(rw*dx - rx*dw - ry*dz + rz*dy, 30), 32)
   qy = sat(rs(rw*dy + rx*dz - ry*dw - rz*dx, 30), 32)
   qz = sat(rs(rw*dz - rx*dy + ry*dx - rz*dw, 30), 32)

9.3 Rotation Matrices
---------------------

A quaternion (w, x, y, z) in Q2.30 gives the matrix A below, Q2.30, with
p_ab = a*b exact and ONE = 2^60.

.. code-block:: none

   A00 = sat(rs(ONE - 2*(p_yy + p_zz), 30), 32)
   A01 = sat(rs(2*(p_xy - p_wz), 30), 32)
   A02 = sat(rs(2*(p_xz + p_wy), 30), 32)
   A10 = sat(rs(2*(p_xy + p_wz), 30), 32)
   A11 = sat(rs(ONE - 2*(p_xx + p_zz), 30), 32)
   A12 = sat(rs(2*(p_yz - p_wx), 30), 32)
   A20 = sat(rs(2*(p_xz - p_wy), 30), 32)
   A21 = sat(rs(2*(p_yz + p_wx), 30), 32)
   A22 = sat(rs(ONE - 2*(p_xx + p_yy), 30), 32)

R is this matrix for the relative rotation q, and Rr is this matrix for the
render rotation r.

9.4 Translation
---------------

Let pr and pd be the render and latched head positions, Q8.24, and e the
eye's EYE_OFS vector. The translation t is the render eye centre minus the
display eye centre, in the render eye frame:

.. code-block:: none

   dp_i = sat(pr_i - pd_i, 32)
   u_i  = sat(rs(Rr0i*dp_0 + Rr1i*dp_1 + Rr2i*dp_2, 30), 32)
   re_i = sat(rs(Ri0*e_0 + Ri1*e_1 + Ri2*e_2, 30), 32)
   t_i  = sat(u_i + e_i - re_i, 32)

All of u, re and t are Q8.24. Note that u uses the transpose of Rr.

9.5 Plane Term and Homography
-----------------------------

With n the PLANE_N vector (Q2.30) and g the PLANE_INV_DIST value (Q8.24), and
K the eye's KMESH matrix:

.. code-block:: none

   m_j  = sat(rs(n_j * g, 30), 32)                          Q8.24
   M_ij = sat(R_ij - rs(t_i * m_j, 18), 32)                 Q2.30
   N_ij = sat(rs(M_i0*K_0j + M_i1*K_1j + M_i2*K_2j, 30), 32)
   H_0j = sat(rs(fx*N_0j + cx*N_2j, 28), 32)
   H_1j = sat(rs(fy*N_1j + cy*N_2j, 28), 32)
   H_2j = N_2j

for i, j in 0..2, where fx, fy, cx and cy are SRC_FX, SRC_FY, SRC_CX and
SRC_CY. Column j of N keeps the LSB of column j of K. In H, entries H_00,
H_01, H_10 and H_11 have an LSB of 2^-28 texel per mesh unit, H_02 and H_12
are Q16.16 texels, H_20 and H_21 have an LSB of 2^-40, and H_22 is Q4.28. The
matrix is M = R - t m^T, so H = K_src (R - t n^T / d) K_mesh^-1 with the
focal plane at distance d along n.

9.6 Corner Directions
---------------------

The block corners of a band lie at output pixels (16 i, 4 b) and (16 i, 4 b +
4) for i = 0 to ACTIVE_WIDTH / 16. For a corner at (x, y), cell size C = 2^k
and one direction component of one channel, with v(c, r) that component of
vertex (c, r):

.. code-block:: none

   cx = x >> k      fx = x & (C-1)
   cy = y >> k      fy = y & (C-1)
   S  = v(cx,cy)*(C-fx)*(C-fy) + v(cx+1,cy)*fx*(C-fy)
      + v(cx,cy+1)*(C-fx)*fy   + v(cx+1,cy+1)*fx*fy
   D  = rs(S, 2k - 4)

D is a signed 20-bit value with 4 fraction bits. A vertex whose weight is
zero is not read, and its validity does not matter. The corner direction is
valid for a channel when every vertex with a nonzero weight is valid.

9.7 Corner Projection
---------------------

For a corner channel with direction (Dx, Dy):

.. code-block:: none

   X = H00*Dx + H01*Dy + H02 * 2^16       LSB 2^-32 texel
   Y = H10*Dx + H11*Dy + H12 * 2^16       LSB 2^-32 texel
   W = H20*Dx + H21*Dy + H22 * 2^16       LSB 2^-44

The corner is valid when its direction is valid and 2^40 < W < 2^48, that
is, when w lies between 1/16 and 16. An invalid corner has u = v = 0. For a
valid corner let b be the index of the most significant one of W and s = 47 -
b, so that s is 0 to 7. Then

.. code-block:: none

   Wn = W << s                      in [2^47, 2^48)
   Wm = Wn >> 24                    24 bits, in [2^23, 2^24)
   y2 = RECIP(Wm)                   section 9.8
   Xr = sat(rs(X, 16), 32)
   Yr = sat(rs(Y, 16), 32)
   u  = sat(rs(Xr * y2, 37 - s), 28)
   v  = sat(rs(Yr * y2, 37 - s), 28)

u and v are the corner's source coordinates, Q16.12 texels.

9.8 Reciprocal
--------------

RECIP takes Wm, 24 bits in [2^23, 2^24), and returns about 2^53 / Wm:

.. code-block:: none

   idx = (Wm >> 15) & 255
   y0  = SEED[idx]                              16 bits
   e1  = (2^40 - Wm*y0) >> 20
   y1  = (y0 * e1) >> 11
   e2  = (2^48 - Wm*y1) >> 18
   y2  = (y1 * e2) >> 23

SEED[i] = floor((2^26 + 513 + 2i) / (1026 + 4i)) for i = 0 to 255, which is
2^25 / (513 + 2i) rounded half up. Every shift is a floor, and every
difference is positive.

9.9 Pixel Coordinates
---------------------

Block i of band b covers pixels 16 i to 16 i + 15 of lines 4 b to 4 b + 3.
With the corner coordinates c00 = (16 i, 4 b), c10 = (16 i + 16, 4 b), c01 =
(16 i, 4 b + 4) and c11 = (16 i + 16, 4 b + 4), pixel (16 i + a, 4 b + j)
has, per channel and per coordinate,

.. code-block:: none

   P = (16-a)*(4-j)*c00 + a*(4-j)*c10 + (16-a)*j*c01 + a*j*c11
   coordinate = sat(rs(P, 10), 24)

The result is a signed 24-bit Q16.8 texel coordinate. A pixel channel is
invalid when any of its four corners is invalid for that channel, and the
coordinates of an invalid channel are not used. An integer
coordinate value names the centre of a texel.

9.10 Edge Fade
--------------

With buffer width Wb and height Hb in texels, FADE_GAIN G and pixel channel
coordinates (u, v) in Q16.8:

.. code-block:: none

   dist = min(u, v, (Wb-1)*256 - u, (Hb-1)*256 - v)
   fade = 256                                  when G = 0
   fade = min(256, max(0, fl(dist * G, 16)))   otherwise

A gain of 2^16 / F fades over F texels from the buffer edge.

9.11 Footprint
--------------

For a pixel channel with coordinates (u, v), x0 = fl(u, 8), fx = u & 255,
y0 = fl(v, 8) and fy = v & 255. The footprint is the four texels below with
their weights.

.. list-table::
   :header-rows: 1

   * - Texel
     - Weight
   * - (x0, y0)
     - (256 - fx) (256 - fy)
   * - (x0 + 1, y0)
     - fx (256 - fy)
   * - (x0, y0 + 1)
     - (256 - fx) fy
   * - (x0 + 1, y0 + 1)
     - fx fy

A texel is outside when x < 0, x >= Wb, y < 0 or y >= Hb. A texel is read
from memory only when its weight is nonzero, it is inside, and the pixel
channel is valid. An outside texel takes the border color. A texel with zero
weight contributes nothing.

A pixel pair is pixels 2m and 2m + 1 of one line. With PIX_PER_CLK of 2 or
4 a pair is split into two requests, one per pixel, when in any valid channel
the texels with nonzero weight of both pixels together, inside or outside the
buffer, span more than 4 texels in x or in y. With PIX_PER_CLK of 4 the two
pairs of pixels 4m to 4m + 3 are decided separately, and the four pixels take
two clocks when either pair splits. Each split pair counts once in
STEP_STALLS, so a frame gives the same count with 2 and 4. With PIX_PER_CLK of 1 no pixel is split and STEP_STALLS stays
zero. A split gives the same pixels as no split.

9.12 Filter and Output
----------------------

Per pixel channel, with the 16-bit linear texels t00, t10, t01 and t11 of the
footprint and the border color component in 16 bits, bc = (c << 6) + (c >> 4)
for the 10-bit BORDER_COLOR field c:

.. code-block:: none

   top = t00*(256-fx) + t10*fx
   bot = t01*(256-fx) + t11*fx
   f   = rs(top*(256-fy) + bot*fy, 16)
   g   = rs(f * fade, 8)                     valid channel
   g   = bc                                  invalid channel
   o   = (g - (g >> 10) + 32) >> 6

o is the 10-bit output component. The rounding approximates g x 1023 / 65535
within 0.52 of an output step and returns every border color component
unchanged.

9.13 Texel Conversion
---------------------

SRGB[v] = round(65535 x L(v / 255)) for v = 0 to 255, where L(c) = c / 12.92
for c <= 0.04045 and ((c + 0.055) / 1.055)^2.4 otherwise, computed in double
precision and rounded half up.

An RGBA16F component with sign s, exponent e and mantissa m converts as
follows:

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - s = 1
     - 0
   * - e = 31, m = 0
     - 65535
   * - e = 31, m != 0
     - 0
   * - e = 0
     - rs(m, 8)
   * - 1 <= e <= 8
     - rs(1024 + m, 9 - e)
   * - 9 <= e <= 30
     - min(65535, (1024 + m) << (e - 9))

9.14 Geometric Accuracy
-----------------------

The exact position of a pixel channel is found by interpolating its mesh
direction bilinearly at the pixel itself, multiplying it by the homography of
section 9.5 computed in double precision from the same registers and pose
(quaternions normalized to unit length), and dividing by the third component.
The block-corner projection and interpolation of sections 9.6 to 9.9
approximate this position.

A sample reads the eye buffer when it belongs to a valid pixel channel and its
footprint (section 9.11) holds at least one inside texel of nonzero weight.
Every sample that reads the eye buffer lies within 0.25 texel of its exact
position, measured as the distance in the buffer plane. A sample whose
footprint lies wholly outside the buffer takes the border color faded as in
section 9.10, and no limit applies to its position. Its position still decides
the pair split of section 9.11.

10. Memory Port
===============

The engine issues two kinds of reads: texel tiles (one beat, or two beats for
RGBA16F, at the tile address of section 6.1) and mesh rows (section 6.2).
ARSIZE is always 64 bytes and ARBURST is INCR. No burst crosses a 4 KB
boundary. At most OUTSTANDING reads are in flight, and ARID is the tracker
entry number modulo 256, so with OUTSTANDING of 512 two reads can share an ID
and their data returns in issue order, as AXI requires. ``axi_rready`` is
high from the first cycle after reset release (section 4). Data of different
IDs may interleave beat by beat. A returning beat never delays the issue of a
read, so a read can be issued in every cycle while a tracker entry is free.

Mesh reads take priority over texel reads: no texel read is issued in a
cycle in which a mesh read waits. The two eyes alternate among texel reads. The order of reads is otherwise free. A tile is read again only
after it has left the cache. In a frame that starts with a cleared cache the
texel bytes are therefore at least 64 bytes (128 for RGBA16F) times the
unique tiles the frame touches.

A texel read with SLVERR or DECERR on any beat fills the whole cache line
with the eye's border color, counts in FILL_ERRORS, sets FILL_ERROR and
records FIRST_ERR_ADDR if none is recorded. Requests already waiting for that
line read the border color, and no later lookup hits it, so the tile is read
again when it is next needed. A mesh beat with an error response makes its
vertices invalid, counts in MESH_ERRORS and sets MESH_ERROR.

10.1 Cache Replacement
----------------------

Each eye caches CACHE_LINES tiles in four banks, bank (tile x + 2 tile y)
mod 4, of 8-way sets. With S sets per bank (S = CACHE_LINES / 32), a tile
goes to set (tile x / 4 mod S) XOR (tile y mod S with its log2(S) bits
reversed). A line that holds a reference (a queued request still reads it) or
waits for its fill is never replaced. A lookup that misses in a set with no
other line free waits until a line is released or filled.

The engine counts bands in a 5-bit sequence that advances at the end of
every band, including a band cut short by an abandonment or a vsync, and
runs on across frames. Every lookup that hits or allocates a line records
that value as the line's last use. A miss takes a free line in the order
below.

.. list-table::
   :header-rows: 1

   * - Order
     - Line taken
   * - 1
     - A free line that holds no valid tile
   * - 2
     - The free line whose last use is the most bands ago, counted modulo 32
       back from the sequence value of the lookup's own request
   * - 3
     - Among lines of equal rank, the first way at or after the one following
       the bank's last allocation

A frame start replaces no line, and when the frame takes a new buffer every
line of both eyes stops being valid and ranks first once its references and
fill have cleared. The lines of an abandoned band keep their last use. A line
whose fill completed with an error stops being valid at once.

A request releases the references it holds when the filter takes it. Each
bank queues the releases of up to four requests (eight with PIX_PER_CLK 4)
and applies them one set per cycle, merging the releases of a request that
fall in one set. A line whose last reference is released by a request taken
in cycle t can be replaced by a lookup that decides in cycle t + 4 or later.
Each set that the bank applies ahead of it in cycle t + 2 or later delays
that by one cycle, and until then the line counts as referenced. The tag
unit offers the filter no request that releases into a bank whose queue has
no room for it, counting the releases already on their way to that queue.

11. Errors and Mode Changes
===========================

The response to each error and mode change is given below.

.. list-table::
   :header-rows: 1

   * - Event
     - Observable result
   * - Texel fill error on any beat
     - Line filled with border color, FILL_ERRORS, FIRST_ERR_ADDR, FILL_ERROR
   * - Mesh fetch error
     - Vertices invalid for the frame, affected pixels border color,
       MESH_ERRORS, MESH_ERROR
   * - Band not complete at a line start
     - Black line with full framing, UNDERFLOW_LINES, UNDERFLOW bit
   * - Band still incomplete at its last line, sent or ignored
     - Bands b and b+1 abandoned, ABANDONED_BANDS += 2, BAND_ABANDON
   * - No pose due at a latch
     - Previous pose kept, STALE_LATCHES, STALE_LATCH
   * - Pose pushed to a full queue
     - Oldest entry dropped, POSE_DROPS, POSE_DROP
   * - Submission to a full queue
     - Oldest pending entry dropped and retired, SUB_DROPS, SUB_DROP
   * - Misaligned submission
     - PSLVERR, queue unchanged
   * - No buffer submitted yet
     - Black lines with full framing while enabled
   * - Enable or disable
     - At the next frame start; streams idle while disabled, once the lines
       of the previous frame are sent
   * - Mesh swap requested mid-frame
     - New mesh at the next frame start
   * - Register write mid-slice
     - Slice-shadowed values apply at the next latch
   * - First active line less than FRAME_LEAD after vsync
     - TIMING_ERRORS, TIMING_ERROR; top lines may underflow
   * - Line start while a line is still sent
     - Line finished first, TIMING_ERRORS, TIMING_ERROR
   * - Early vsync
     - Line finished, frame restarted, FRAME_RESTARTS, TIMING_ERRORS
   * - Unmapped APB address
     - PSLVERR, reads return zero

12. Ordering
============

Where requests meet on one register or resource the outcome is fixed as
follows:

* A status event and a W1C write of its bit in the same cycle leave the bit
  set.
* A counter event and a COUNTER_CLEAR write in the same cycle leave the
  counter at zero.
* A pose push and a latch in the same cycle: the latch acts first (section
  8.4).
* A submission and a frame start in the same cycle: the frame start acts
  first, so the new submission stays pending for the next frame start.
* A mesh swap request in the frame-start cycle applies at the next frame
  start.
* A write to a register marked S, F or M whose access phase falls in the
  cycle of the slice latch or frame start that copies it: the copy acts first, and
  the written value takes effect at the next copy.
* Two reads with the same ARID return in issue order. Reads of different IDs
  return in any order.
* The order in which the tag unit issues misses is free. The texel data
  filtered for a pixel is always the data of the tile at that pixel's
  coordinates in the buffer in use for that frame.
* A texel fill write and a filter read that meet on one sub-bank of the
  texel store in the same cycle: the read goes first and the write waits in
  the eye's write queue. When the queue is nearly full, or its oldest write
  has waited too long, the filter takes no request for one or more cycles and
  the queued writes go in (Microarchitecture, section 6.3). A read never
  returns part of a fill.
* A fill counts as done only once every texel write of every beat of it has
  reached the texel store, at the earliest two cycles after its last beat.
  Only then does the tag unit release the requests that read the line, and
  fills of one eye count as done in the order of their last beats. A cache
  line is never read between the first beat of its fill and the fill's
  completion.
