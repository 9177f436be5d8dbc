.. =============================================================================
.. architecture.rst: Belfort-ATW microarchitecture
.. =============================================================================

===============================
Belfort-ATW Microarchitecture
===============================

1. Structure
============

Each eye has its own pixel pipeline: mesh streamer, band walker, tag unit,
texel store, filter and reorder buffer, grouped in ``bat_eye``. The register
bank, sequencer, homography unit, vertex transform and AXI read master are
shared, and ``bat_top`` holds them with two ``bat_eye`` instances and the
reset synchronizer.

.. code-block:: none

               APB4                  disp_vsync, disp_line_start
                |                          |
           +----v-----+  frame, latch +----v----+
           | bat_regs |<------------->| bat_seq |--- frame start, line events
           +----+-----+               +----+----+
                | pose, buffer, cfg        | latch start
                |                   +------v---------+
                |                   | bat_homography |  shared multipliers
                |                   +------+---------+
                |                          | H per eye, two buffers
                |                   +------v-----+
                |                   | bat_vxform |  one corner channel per clock
                |                   +--^------+--+
     per eye    |            corners  |      | u, v
     +----------|---------------------|------v----------------------------+
     |  +--------+   +----------+   +-+--------+   +------------+  +-----+ |
     |  |bat_mesh|-->| bat_walk |-->| bat_tag  |-->| bat_filter |->| rob |-+--> vid
     |  +---+----+   +----------+   +--+----^--+   +-----^------+  +-----+ |
     |      |                  misses  |    | fills      | texels          |
     |      |                          |    |     +------+-------+         |
     |      |                          |    |     | bat_texstore |         |
     +------|--------------------------|----|-----+------^-------+---------+
            | mesh rows                |    |            | tile writes
         +--v--------------------------v----+------------+--+
         |                  bat_axi_rd                      |
         +------------------------+-------------------------+
                                  | AXI4 512-bit read

2. Unit Interfaces
==================

Every interface below uses a packed structure of ``bat_pkg``. A valid and
ready pair transfers in a cycle where both are high. Interfaces marked push
have no ready, and the receiver accepts one transfer per cycle.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
     - Protocol
   * - seq
     - regs
     - frame start, latch, latch cycles, timing and restart events
     - Pulses
   * - regs
     - all
     - frame configuration, slice configuration, mesh configuration and
       buffer in use per eye (``bat_frame_cfg_t``, ``bat_slice_cfg_t``,
       ``bat_mesh_cfg_t``, ``bat_eye_buf_t``), latched pose and render pose
     - Levels, updated in the cycle after the frame start or latch pulse
   * - seq
     - homography
     - start with slice number
     - Pulse, only while the homography is idle
   * - homography
     - vxform, walk
     - two ``bat_hbuf_t`` per eye
     - Levels; a buffer is rewritten only when no walker uses its slice
   * - walk
     - homography
     - slice in use and its valid flag, per eye
     - Levels
   * - walk
     - vxform
     - ``bat_corner_req_t`` per eye
     - Valid and ready
   * - vxform
     - walk
     - ``bat_corner_t`` per eye
     - Push, in request order per eye; the walker keeps credits for every
       result in flight
   * - mesh
     - walk
     - four-row vertex ring reads
     - Internal to the eye
   * - walk
     - tag
     - ``bat_pair_t``
     - Valid and ready
   * - tag
     - axi_rd
     - ``bat_miss_t`` per eye
     - Valid and ready
   * - mesh
     - axi_rd
     - ``bat_mesh_req_t`` per eye
     - Valid and ready
   * - axi_rd
     - mesh
     - ``bat_mesh_beat_t`` per eye
     - Push
   * - axi_rd
     - texstore
     - ``bat_fill_t`` per eye
     - Push
   * - axi_rd
     - tag
     - ``bat_fill_done_t`` per eye
     - Push, in the cycle of the line's last texel write or later
   * - tag
     - filter
     - ``bat_request_t``
     - Valid and ready; valid only when the fill frontier has passed the
       request's miss number
   * - filter
     - texstore
     - read enable and one slot per channel and bank
     - Data one cycle later
   * - filter
     - rob
     - ``bat_rob_write_t``
     - Push
   * - rob
     - walk
     - band buffer free flags, abandon with band number
     - Levels and pulse
   * - walk
     - rob
     - band start with band number
     - Pulse
   * - seq
     - rob, walk, mesh
     - frame start, active line start with line number, early vsync
     - Pulses

3. Band Walker
==============

The walker starts a frame in the cycle after the frame start. For band b it
waits until buffer b mod 2 is free and the homography of the band's slice is
valid, then claims the buffer. The corner path computes the two corner rows of
the band, six corner channels per block, and runs at least two blocks ahead
of the interpolator through a FIFO. The interpolator produces one pixel pair
per clock in the order chosen for tag efficiency and marks the band's last
pair. The first pair of a frame carries the frame-start flag, which makes the
tag unit take the new buffer descriptor and, when the buffer changed, clear
every line.

When the walker stops in the middle of a band, because of an abandonment or an
early vsync, it sends one empty pair marked as the last of its band. That pair
closes every open lane run in the tag unit and so returns every reference.

4. Tag Unit
===========

The tag store is split into four banks by the tile class (tile x + 2 tile y)
mod 4. Each bank owns CACHE_LINES / 4 slots in 8-way sets and checks one tag
per clock. Line valid, fill pending, reference counts and the next-band mark
are flops, so a reset clears them at once. The mapper works one pair ahead and
writes a release into the request of a lane's last pair. Misses are numbered
per eye when their way is allocated, and every request records the newest
miss number at its creation. The fill path marks completed misses in a
bitmap, and a frontier advances over them in order. The filter pops a request
only once the frontier has passed its number.

A fill that completes with an error is written as border color, and its line
is marked invalid as it completes, so later lookups miss while the requests
already queued still read it.

When the first pair of a frame with a new buffer reaches the tag unit, every
line valid flag is cleared. Lines with references or fills pending keep them,
so they are not reallocated until released and filled. Tags hold tile
coordinates only, so no generation number can wrap.

5. Reorder Buffer
=================

The band store holds two bands of four lines by MAX_WIDTH pixels in one
1R1W RAM. Writes carry their band number and are dropped unless that band
owns the buffer, so a write of an abandoned band cannot land in the band that
reuses its buffer. The abandoned band's queued requests still pass the tag
unit and filter and return their references, but their writes are dropped.

6. Cache Sizing
===============

A 4-line band at scale 1.2 covers 4.8 source rows, and its bilinear footprint
touches about 2.2 tile rows. The tile row shared with the next band is reused
only if it stays cached across the whole width. At 2,880 pixels and up to 15
degrees that row is 860 to 1,300 lines, plus 300 to 400 lines in flight or
referenced. Chromatic aberration widens the shared region: with a vertical
spread of s texels between the red and blue footprints it grows to about
864 (2 + s/2) lines.

CACHE_LINES therefore defaults to 8,192 lines per eye, which holds the shared
rows for a vertical spread of about 12 texels at 2,880 pixels. A 4,096-line
cache holds them only up to a spread of about 2 texels, and a lens with a
spread of 8 texels would read the shared rows twice, about 1.5 times the
unique lines and above the port's peak in the top bands at 15 degrees of
pitch. The smaller caches of the parameter sweep are built and tested, and
their overfetch is reported rather than held to the target.
