.. =============================================================================
.. verification.rst: Belfort-ATW top-level test plan
.. =============================================================================

==================================
Belfort-ATW Top-Level Test Plan
==================================

1. Testbench
============

The top-level testbench drives ``bat_top`` from C++ through Verilator. Every
register access goes through ``sw/bat_regs.h``. The bench holds the parts
below, and all of them advance together on each clock.

.. list-table::
   :header-rows: 1

   * - Part
     - Files
     - Function
   * - APB driver
     - ``dv/top/bat_apb_driver.h``
     - Blocking APB4 transfers with a wait-state limit
   * - AXI memory
     - ``dv/top/bat_axi_mem.*``
     - Sparse byte memory, fixed or random latency, reordering across IDs,
       in-order data within an ID, beat interleaving, random R gaps and
       ARREADY stalls, error responses by address, byte and line counts
   * - Display
     - ``dv/top/bat_display.*``
     - Vsync and line-start pulses from a programmed timing, tready at the
       panel pixel rate with random stalls, framing checks, frame capture,
       the cycle of the first beat of every line
   * - Stimulus
     - ``dv/top/bat_stimulus.*``
     - Tiled eye buffers in every format, distortion meshes, case files
   * - Bench and scoreboard
     - ``dv/top/bat_bench.*``
     - Clocking, reset, register programming, pose schedule, pixel and
       counter comparison with the reference model, cycle watchdog
   * - Reference model
     - ``dv/model/``
     - Fixed-point functions, frame renderer, double-precision geometry,
       a band model that gives the lines sent black and the underflow,
       abandonment and timing counters from the pulses and the last beats of
       lines seen at the ports, and a shadow model that gives the register
       values copied at each frame start and slice latch from the cycles of
       the APB writes

1.1 Checks Made on Every Run
----------------------------

The bench fails a run on any of the events below. Each prints an error line
and the run ends with a FAIL line and a non-zero exit code.

* A pixel of either stream differs from the reference model.
* A line does not carry exactly ACTIVE_WIDTH / PIX_PER_CLK beats with
  ``tlast`` on the last beat, ``tuser`` is missing from the first beat of a
  frame or appears elsewhere, or a line starts less than three cycles after
  its line-start pulse. A line of a frame that a vsync has cut short may
  start after that vsync.
* A stream beat changes or disappears before it is taken.
* ``tuser`` or ``tlast`` is high in a cycle with ``tvalid`` low, or the
  first beat of a line is offered before the cycle after its line-start
  pulse.
* A read burst is longer than 16 beats.
* A burst crosses 4 KB, is not INCR of 64-byte beats or is misaligned, the AR
  payload changes while it waits, or ARCACHE, ARPROT, ARLOCK or ARQOS differ
  from their fixed values.
* ``axi_arvalid``, ``axi_rready``, ``tvalid``, ``irq`` or ``apb_pready`` is
  high while ``rst_n`` is low or in the three cycles after it rises.
* An APB access returns PSLVERR or waits more than 256 cycles.
* A design assertion fires, or the cycle watchdog expires. Assertions are
  held off for the first clock edge after power-up only, because flops whose
  synchronized reset powers up low in simulation clear at that edge.
* A counter differs from its expected value (section 3).

1.2 Test Inputs
---------------

``dv/tests/gen/bat_gen_cases.py`` writes ``dv/tests/cases/poses.txt`` (the
render pose and 40 head poses within 15 degrees of it, with shifts up to
2 cm) and ``dv/tests/cases/meshes.txt`` (an identity mesh and barrel meshes
with and without chromatic aberration for cells of 16, 32 and 64 pixels).
The bench produces the eye buffers from the run seed. The tile-edge pattern
gives each 4x4 tile its own color with a small gradient inside, so every tile
boundary is an edge. RGBA16F buffers also carry negative values, values
above one, infinities, NaN and subnormals.

1.3 Walker Queue Checkers
-------------------------

The walker's pair and column queues are filled field by field and have bound
checkers of their own, ``bat_walk_pair_queue_chk`` and
``bat_walk_column_queue_chk``. They are built into the ``walk``, ``walk_p1``
and ``walk_p4`` unit binaries and into every top-level binary. Each keeps
shadow queues of the fields in write order and makes the checks below.

.. list-table::
   :header-rows: 1

   * - Check
     - Assertions
   * - A tag write finds a free entry, a later field is written only to an
       entry that holds the earlier ones, every corner field of a column is
       written once before its push, and nothing is written in a flush cycle
     - ``a_tag_room``, ``a_coord_has_tag``, ``a_push_has_coord``,
       ``a_flush_quiet``, ``a_corner_has_tag``, ``a_corner_channel``,
       ``a_corner_once``, ``a_push_has_tag``, ``a_push_filled``
   * - The count equals the entries pushed and not popped, ``reserved`` the
       entries tagged and not popped, ``pop_valid`` is set exactly when the
       count is not zero, and reset empties the queue
     - ``a_count_range``, ``a_reserved_range``, ``a_count_held``,
       ``a_reserved_held``, ``a_valid_not_empty``, ``a_reset_empty``
   * - Every pop carries the oldest pushed entry with each field as written,
       and a head that is not taken stays
     - ``a_pop_tag``, ``a_pop_coord``, ``a_pop_fade``, ``a_pop_corner``,
       ``a_pop_hold``

With both checkers bound, the 29 walker unit runs of ``dv/tests.list`` gave
28 passes and the listed known issue ``walk_p4_throughput_shared_s12``, which
fails its check of one group per clock and fires no assertion (``make test
TESTS="<walker runs>" COVERAGE=0``). All 143 runs of ``dv/tests.list`` on the
``top``, ``top_p1`` and ``top_p4`` binaries passed with them (``make test
TESTS="<those runs>" COVERAGE=0``). The ``perf`` binaries and the other swept
top-level binaries have not been run with them. Counts added to a copy of the checkers showed that 11 of the walker
runs fill the pair queue to its 16 entries and hold its head, 15 fill the
column queue, and the six abandonment and early vsync runs flush a column
queue that holds entries. The proofs of the same properties, and the planted faults that the
proofs and the checkers catch, are given in Formal Proofs, section 4.6.

1.4 Reference Model Check
-------------------------

The program in ``dv/model/check/`` recomputes values of the reference model
from the Interface Specification alone and compares them bit for bit. It was
written from the specification and the model's declarations, without reading
the bodies of the model's functions other than ``ShadowModel::apply``.
Products and sums are exact 128-bit integers, and each rounding is the one
the specification names. The rule ``build/model_check/Vtb`` of the
Makefile builds it with g++, and ``make test`` runs it from ``dv/tests.list``.
A run prints the number of values compared in each group and fails on any
mismatch or on a group that compared none.

The groups are listed below with the specification sections they follow.

.. list-table::
   :header-rows: 1

   * - Group
     - Sections
     - Inputs
   * - Texel formats and tile addresses
     - 6.1, 9.13
     - Every 8-bit, 10-bit and half-float code through the conversion
       functions and through each channel of the texel unpack, random texels
       and tiles of every format, random tile addresses
   * - Filter, fade, footprint and pair split
     - 9.1, 9.10 to 9.12
     - Random and extreme texels, fractions of 0, 128 and 255, fades of 0 to
       256, random border colors, buffers of 1 to 8,191 texels, positions
       around the buffer edges, rounding primitives and pixel packing
   * - Homography
     - 9.2 to 9.5
     - Every traced step for the identity, a 10-degree yaw, a 30-degree roll,
       a translation of (5, -2, 1) cm on a tilted focal plane at 1.25 m and a
       turned render pose, 20,000 random head motions up to 30 degrees, and
       20,000 register sets drawn from the full 32-bit range so that every
       step saturates
   * - Corner path
     - 9.6 to 9.8
     - Corner directions of every cell size with extreme vertices, every seed
       and every Wm from 2^23 to 2^24 - 1, and corner projections with
       random matrices and with W at and around 2^40, 2^41, 2^47 and 2^48
   * - Pixel coordinates
     - 9.9
     - Random corners, also near the 28-bit limit
   * - Frames
     - 6, 8.2, 9, 10, 9.14
     - 66 random frames of both eyes rendered by ``bat::FrameModel`` and
       recomputed from the memory image (pixels, pixels with failed fills,
       sample positions, pair splits and step stalls, tiles read, and the
       exact positions of ``bat_geom_ref``)
   * - Register copies
     - 5.1, 5.5, 8.2 to 8.4, 12
     - The shadow model with random writes of frame-shadowed, slice-shadowed
       and mesh registers between the copies of four frames, and mesh swaps
       also in a frame-start cycle
   * - Lines sent
     - 8.2, 8.5 to 8.7
     - The band model with regular frames, a band that completes during its
       second line, a band still incomplete at its last line, the line
       overrun example of section 8.6, an early vsync with and without a
       waiting line, a late vsync, and a first active line at FRAME_LEAD and
       one cycle inside it

The frames cover every format, buffers of 1 to 140 texels, cells of 16, 32
and 64 pixels, one, two and four pixels per clock, invalid vertices, failed
fills, slice-shadowed registers that change from slice to slice, an eye
without a mesh, a frame without a buffer, rotations up to 120 degrees and
source focal lengths of 20,000 to 32,000 texels. The model does not give the
``tuser`` and ``tlast`` beats, so the check covers the lines sent and not
their beats.

The check also tests statements of the specification that the model does not
carry. The output rounding returns every border component and stays within
0.52 of an output step, SEED[i] equals 2^25 / (513 + 2i) rounded half up, and
every difference of the Newton steps is positive. The specification gives no
tolerance for RECIP. The check holds it to less than 4 LSBs below 2^53 / Wm,
about 2^-27 of the value. It lies up to 3.014 LSBs below and never above.
The homographies of the hand-chosen poses lie within 16 LSBs of the
double-precision matrix of section 9.14, and the yaw and the roll within 4
LSBs of the textbook rotations, which checks the program's reading of the
specification rather than the model.

The table below gives the result of ``make test TESTS="model_check
model_check_exact_slices model_check_accuracy_s2" COVERAGE=0``.

.. list-table::
   :header-rows: 1

   * - Run
     - Values
     - Result
   * - ``model_check``
     - 28,355,549
     - Every group matches
   * - ``model_check_exact_slices``
     - 2,030,784 exact positions
     - Every position matches. Before the model took each slice's own
       geometry in ``bat::exact_position``, 143,232 differed
   * - ``model_check_accuracy_s2``
     - 377,363 samples that read the buffer
     - 342 lie more than 0.25 texel from their exact position, at most 0.384
       texel, in frames with output focal lengths of 40 and 55 pixels (known
       issue)

The last run holds frames far smaller and wider than any panel of the targets
to the limit of section 9.14. The specification states that limit without a
range of focal lengths, and its own block-corner arithmetic exceeds it there,
so no design that matches the arithmetic can meet it on such frames.

2. Runs
=======

Every run uses the test binary ``top`` (``dv/top/top/test.f``) and the seed
given in ``dv/tests.list``, except the runs of sections 2.1 and 2.2. Small
panels are 128 x 64 active pixels, 84 lines of 400 cycles, 8-line slices,
16-pixel cells unless stated.

.. list-table::
   :header-rows: 1

   * - Run
     - Seed
     - Stimulus
     - Checks
   * - top_smoke
     - 1
     - Identity mesh and pose, one RGBA8 buffer per eye, latency 100
     - Model equals the direct texel conversion, both streams bit-exact,
       framing, counters
   * - top_first_proof, top_first_proof_s2
     - 1, 2
     - Barrel mesh on eye 0, barrel with aberration on eye 1, buffer
       154 x 77 at scale 1.2 and 1.0, 24 slices over 3 frames latched from
       the pose set, latency 200
     - Every pixel of 3 frames bit-exact, counters
   * - top_edges
     - 1
     - Identity mesh on a 96 x 48 buffer shifted so that samples fall outside
       on all four sides, on half-texel columns (eye 0) and half-texel rows
       (eye 1) across tile edges, edge fade on eye 0, border colors
     - Bit-exact, both outside and tile-edge samples present
   * - top_multi_frame
     - 1
     - 4 frames with the same buffer and pose, so each frame ends on the
       same tiles, latency 150, 32-pixel cells with aberration on eye 1
     - Every frame bit-exact, last frame included, counters after 4 frames
   * - top_reset
     - 3
     - Random latency 300 to 600 with reordering. Two resets, each in the
       first frame with reads outstanding and both streams between a quarter
       and three quarters of a line, the memory reset with the engine. An
       APB read of ID is set up in the first cycle after ``rst_n`` rises at
       the first reset and two cycles later at the second
     - Ports quiet in reset, no read data during reset, ID with OKAY after
       exactly 3 and 1 wait cycles, CTRL, FRAMES, LATCHES and LINES_SENT
       cleared, no AXI read while disabled, then two frames bit-exact with
       frame 0's FRAME_BYTES from the cleared cache
   * - top_mem_random, top_mem_random_s5
     - 4, 5
     - Latency 300 to 600, reordering, interleaving, 10% R gaps, 20%
       ARREADY stalls, SLVERR on one tile of eye 0 and DECERR on one tile of
       eye 1 on their first fill
     - Frame 0 exact or border on the failed tile per channel, frame 1
       bit-exact, FILL_ERRORS, FIRST_ERR_ADDR, IRQ_STATUS, ``irq`` and W1C
   * - top_mesh_swap
     - 9
     - As top_first_proof, with a new mesh for eye 0 (32-pixel cells with
       aberration) requested in the middle of frame 0
     - Frame 0 on the old mesh and frames 1 and 2 on the new one, bit-exact
   * - top_early_vsync
     - 10
     - As top_first_proof with one pose, vsync forced in the middle of frame 1
     - Frame 0 and the two frames after the restart bit-exact,
       FRAME_RESTARTS and TIMING_ERRORS equal 1, no underflow
   * - top_pose_in_latch
     - 11
     - Eight due poses fill the queue before the first frame, and a ninth is
       pushed with its APB access phase in the cycle of slice 0's latch
     - Slice 0 uses the eighth pose and later slices the ninth, bit-exact,
       POSE_DROPS 0, STALE_LATCHES 6, LATCHES 8
   * - top_underflow
     - 12
     - As top_first_proof over 2 frames, with every read issued during
       twelve lines of frame 0 held until the window ends
     - Each line of frame 0 exact or black, black lines seen on both eyes and
       equal to UNDERFLOW_LINES, none in the last 8 lines, ABANDONED_BANDS
       even, UNDERFLOW0 and UNDERFLOW1 set, frame 1 bit-exact
   * - top_abandon
     - 27
     - As top_first_proof over 2 frames, with reordering across IDs. Every
       tile that band 5 of eye 0 is the first band to read is held in memory
       until 40 cycles after the pulse of line 23, the band's last line. The
       tiles come from the footprint rule of the Interface Specification
       (section 9.11) applied to the model's sample positions, and their
       union over the bands must equal the model's tile set
     - Lines 20 to 27 of frame 0 black on eye 0, every other line of both
       eyes and frames bit-exact. UNDERFLOW_LINES 8 and ABANDONED_BANDS 2 on
       eye 0 and none on eye 1. Read 50 cycles before the pulses of lines 20
       and 23 and 200 cycles after them, UNDERFLOW_LINES is 0, 1, 3 and 4,
       ABANDONED_BANDS 0, 0, 0 and 2, UNDERFLOW0 is set from line 20 and
       BAND_ABANDON from line 23, ``irq`` follows, and UNDERFLOW1 stays clear.
       FRAME_BYTES of frame 0 at least the tiles of the bands sent and at
       most 1.25 times all tiles, no other error counted, W1C of both bits.
       The band model, told of the hold, agrees at its three rendering times
       and gives the same black lines and counts
   * - top_early_vsync_pending
     - 28
     - As top_first_proof with one pose. Both streams stop taking beats at
       cycle 10 of active line 29 of frame 1, so the pulse of line 30 finds
       the line still being sent and pends. The vsync is forced 390 cycles
       after that pulse, and the streams resume 20 cycles later
     - Frame 0 and the two frames after the restart bit-exact. The old frame
       ends with line 29, because section 8.7 finishes only the line being
       sent, so LINES_SENT is 222 per eye. TIMING_ERRORS 2 (the start during
       line 29, and the vsync), FRAME_RESTARTS 1, LATCHES 29 with the 5 of
       frame 1 that fell before the vsync, STALE_LATCHES 0, no underflow,
       TIMING_ERROR set
   * - top_ignored_last_line
     - 30
     - As top_first_proof over 2 frames, with the band model. Both streams
       stop taking beats from cycle 30 of active line 21 of frame 0 until
       100 cycles after the pulse of line 23, so line 22 waits and the start
       of line 23, the last line of band 5, is ignored (section 8.6)
     - The lines of both frames in the order the band model sends them,
       black where it sends black and bit-exact elsewhere, so frame 0
       carries 63 lines without line 23. The model agrees at its three
       rendering times and gives no black line. UNDERFLOW_LINES,
       ABANDONED_BANDS, LINES_SENT, TIMING_ERRORS and FRAME_RESTARTS per the
       model (0, 0, 127, 2 and 0), the underflow, abandon and timing status
       bits per the model (TIMING_ERROR only), ``irq`` following them, W1C
       of all, LATCHES 16, STALE_LATCHES 0
   * - top_ignored_late_band
     - 32
     - As top_ignored_last_line, with reordering across IDs. Every tile that
       band 5 of eye 0 is the first band to read is held in memory until 200
       cycles after the pulse of line 23, and the band model is told of the
       hold, so band 5 of eye 0 is incomplete when the start of its last line
       is ignored (section 8.6)
     - As top_ignored_last_line. The model sends lines 20 to 22 and 24 to 27
       of frame 0 black on eye 0, abandons bands 5 and 6 there at the
       ignored start, and sends eye 1 without a black line. At least one
       burst was held
   * - top_waiting_late_band_vsync
     - 33
     - As top_waiting_line_vsync, with reordering across IDs. Every tile
       that band 15 of eye 0 is the first band to read is held in memory
       until 200 cycles after the vsync, and the band model is told of the
       hold. The streams stop from cycle 30 of line 62 until 50 cycles after
       the vsync, so line 63, the last line of band 15, waits at the frame
       start and begins to be sent in the new frame while band 15 of eye 0 is
       incomplete (section 8.7)
     - As top_waiting_line_vsync. Frame 0 carries all 64 lines, the last
       after the vsync. The model sends lines 60 to 63 of frame 0 black on
       eye 0, line 63 abandons no band, and the two frames after the vsync
       are exact. UNDERFLOW_LINES 4 on eye 0, ABANDONED_BANDS 0,
       TIMING_ERRORS 1, STALE_LATCHES 0
   * - top_waiting_line_vsync
     - 31
     - As top_first_proof with one pose and the band model. Both streams
       stop taking beats from cycle 30 of active line 61 of frame 0, so line
       62 waits and the start of line 63, the last line of band 15, is
       ignored. A vsync is forced 100 cycles after the pulse of line 63,
       which is not early because line 63 has started, and the streams
       resume 50 cycles after it. Line 62 is sent in the new frame, and the
       buffer of band 15 is freed once it has been read (section 8.7)
     - As top_ignored_last_line, over frame 0 and the two frames after the
       vsync. The model gives no black line, UNDERFLOW_LINES and
       ABANDONED_BANDS 0, LINES_SENT 191, TIMING_ERRORS 2 (the vsync during
       line 61 is not a line start), FRAME_RESTARTS 0, LATCHES 24
   * - top_width_old_line_32_64, top_width_old_line_64_32,
       top_width_old_line_range, top_width_old_line_buffer, and the same
       on top_p1 and top_p4
     - 121 to 132
     - Frame 0 at an ACTIVE_WIDTH of 32, 64 or 120 pixels, and a new width
       (64 or 32) written 1,000 cycles into it, in the last run with a new
       buffer submitted as well. Both streams stop after the first beat of
       line 62, so line 63 waits across a vsync that is not early, and resume
       50 cycles after it
     - Line 63 is sent after the frame start with the old width and tlast on
       its last beat, bit-exact from the old buffer (framing only at 120
       pixels), and frame 1 bit-exact at the new width (Interface
       Specification, section 8.7). TIMING_ERRORS 1, FRAME_RESTARTS 0,
       LINES_SENT 128 per eye
   * - top_wait_third_start, top_p1_wait_third_start,
       top_p4_wait_third_start
     - 121
     - 32-pixel lines of 152 cycles, one pose, latency 100, and the band
       model. In one frame both streams hold six lines (4, 12 to 44) with
       1, 2, 3, 4, half and all but one of their beats left while the starts
       of the next two lines arrive, and resume 40 cycles after the second.
       The next frame runs whole
     - The second start of each hold is ignored and the first waits and is
       sent once the held line's last beat is taken (Interface
       Specification, section 8.6). Line lists, LINES_SENT, TIMING_ERRORS
       two per hold, no underflow, every line bit-exact
   * - top_wait_vsync_behind_wait, top_p1_wait_vsync_behind_wait,
       top_p4_wait_vsync_behind_wait
     - 122
     - 64-pixel lines, line 20 held from 9 cycles after its pulse until the
       start of line 21 waits. The first frame measures the cycle L in which
       the last beat of line 20 is taken, and each later cut frame forces an
       early vsync in cycle L + d for d from -4 to +3, followed by a whole
       frame
     - Line 21 is dropped for d up to 0, because the frame start acts in the
       cycle after the pulse, and sent for d from 1 (section 8.7).
       FRAME_RESTARTS, TIMING_ERRORS, LINES_SENT, every line bit-exact
   * - top_format_srgb, top_format_10a2, top_format_16f
     - 6, 7, 8
     - As top_first_proof in RGBA8 sRGB, RGB10A2 and RGBA16F
     - As top_first_proof
   * - top_latch_back_to_back, top_latch_back_to_back_l600
     - 34, 35
     - As top_first_proof, with LATCH_LEAD0 of 8,000 and LATCH_LEAD of
       12,981, so slices 0 to 2 are due before cycle 9 and latch back to
       back at t_vsync + 9, 114 and 219. Each slice has its own pose. The
       poses of slices 0 to 2 are pushed before the vsync and fall due 8
       cycles before their latches, and each later pose is pushed once
       LATCHES shows the latch before it. Latency 200 and 600
     - Every pixel of 3 frames bit-exact. LATCH_LAST, read after each of
       slices 0 to 2 has started, equals the cycle of the slice's first
       left-eye beat minus its latch cycle plus one. LATCHES 24, no stale
       latch, no underflow, LATCH_MAX at least those LATCH_LAST values
   * - top_latch_cold_period
     - 37
     - As top_latch_back_to_back, with the display started one line before
       the first vsync, so LINE_PERIOD is still zero at that frame start and
       every slice of frame 0 is due in cycle 9
     - As top_latch_back_to_back, and the first vsync in the cycle the latch
       cycles assume
   * - top_mesh_cell_three
     - 38
     - As top_first_proof over 2 frames with 64-pixel barrel meshes with
       aberration on both eyes, programmed with MESH_CELL 3
     - Bit-exact against the model with 64-pixel cells, MESH_CELL reads 3,
       counters
   * - top_short_last_slice
     - 36
     - As top_first_proof over 2 frames with 12-line slices, so the last
       of the 6 slices holds band 15 alone
     - Bit-exact, counters, LATCHES 12, the short slice with a pose of its
       own
   * - top_shadow_registers
     - 39
     - As top_first_proof, with the principal points shifted so that both
       eyes show the border. Over 3 frames 21 register writes have their
       access phase one cycle before or after the latch or frame start that
       copies them, or in the middle of a slice or frame. They cover SRC_CX,
       SRC_CY, KMESH_00, EYE_OFS_X and PLANE_INV_DIST (slice-shadowed),
       BORDER_COLOR, FADE_GAIN and LATCH_LEAD (frame-shadowed), the mesh
       registers of eye 0 with no swap, those of eye 1 with a swap pending
       and changed again before the frame start, and a swap of eye 0
       requested in the frame-start cycle
     - Every pixel of 3 frames bit-exact against the frame model with the
       values that the shadow model copies for each slice. Each write must
       change the model's pixels when it is moved across its copy (LATCH_LEAD
       excepted). LATCH_LAST of slices 1 to 7 of frames 1 and 2 equals the
       first left-eye beat minus the latch cycle under the lead in effect,
       plus one. Counters
   * - top_late_latch
     - 40
     - As top_first_proof with FIRST_ACTIVE 0, FRAME_LEAD 0 and lines of
       1,600 cycles, so the latch of slice 0 fires in cycle 9 of each frame,
       after its first line has started. Three poses are stamped one cycle
       apart around that latch. Both streams hold tready low until 40 cycles
       after the vsync of frame 1
     - Slice 0 takes the pose stamped with the time base of its latch cycle,
       counted from zero in the first cycle after the reset release. Line 0
       black on both eyes, every other line bit-exact. LATCHES 20 cycles
       after each vsync counts the late latch. LATCH_LAST, read after the
       first line of every slice, equals the first left-eye beat minus the
       latch plus one when the beat follows the latch, and keeps its value
       when the beat comes first. LATCH_MAX is the largest such value,
       UNDERFLOW_LINES 3 per eye, UNDERFLOW0 and UNDERFLOW1 the only enabled
       status bits set, STALE_LATCHES, TIMING_ERRORS and ABANDONED_BANDS 0
   * - top_counter_clear
     - 41
     - As top_first_proof. Frame 0 starts its first line one cycle short of
       FRAME_LEAD, fails one fill of eye 0, has no pose due at slices 5 and
       6, and drops two poses and one of five submissions. COUNTER_CLEAR is
       written in the blanking after frame 0, in the frame-start cycle of
       frame 1, one cycle before the frame start of frame 2, and in the
       cycle of the latch of slice 3 of frame 2, which has no pose due
     - Every counter of the Interface Specification, section 5.7, before and
       after each clear, against counts from the stimulus, the frame model
       and the first beats seen. A clear in the cycle of the event leaves
       FRAMES, the byte snapshots, LATCHES and STALE_LATCHES at zero. A clear
       one cycle before the frame start leaves FRAMES at 1 and the byte
       snapshots at zero, because it also empties the counts of the frame in
       progress (Interface Specification, section 5.7). STATUS, IRQ_STATUS, ``irq``,
       LINE_PERIOD, CURRENT_ID, the time base and the retire FIFO keep their
       values
   * - top_latch_old_line, top_latch_old_line_r40, top_latch_old_line_r50
     - 141, 142, 143
     - A 32-pixel window of 8 active lines in one slice, on 14 display lines
       of 152 cycles with FIRST_ACTIVE 5, FRAME_LEAD 0 and LATCH_LEAD0 of
       1,064, so slice 0 latches in cycle 9 of every frame. One pose,
       latency 100, and a display that keeps tready high outside its hold.
       Both streams hold tready low from 9 cycles after the pulse of line 6
       of frame 1, so line 7 waits across the vsync of frame 2, which is not
       early. COUNTER_CLEAR is written one line period before that vsync,
       and tready rises 30, 40 or 50 cycles after it, so the old line 7 is
       sent after slice 0 of frame 2 has latched. Frame 3 starts disabled
     - LATCH_LAST, read from 8 cycles after the first left-eye beat of line
       0 of frames 0, 1 and 2, equals that beat's cycle minus the latch
       cycle plus one (Interface Specification, sections 8.3 and 8.4), and
       LATCH_MAX equals frame 2's value after the clear. Before the clear
       TIMING_ERRORS is 1, LINES_SENT 14, no underflow or abandoned band,
       and LATCH_MAX the larger of frames 0 and 1. The old line's first
       beat follows the latch on both eyes. Frames 0 to 2 bit-exact, and
       since the clear LATCHES 1, FRAMES 2, TIMING_ERRORS and
       FRAME_RESTARTS 0, LINES_SENT 10, no underflow or abandoned band, and
       none of the underflow, abandonment and timing bits of IRQ_STATUS
   * - top_latch_two_frames, top_two_frames_old_pixels,
       top_two_frames_black, top_two_frames_band_black
     - 144, 147, 145, 146
     - As top_latch_old_line, with tready held low through frame 2 and
       released 30 cycles after the vsync of frame 3, and COUNTER_CLEAR one
       line period before that vsync. Neither vsync is early, and every
       line start of frame 2 is ignored. top_latch_two_frames keeps one
       buffer, and the other runs submit a buffer of its own for frame 1
       and a third for frame 3. top_two_frames_black holds every read of
       frame 1's buffer until 500 cycles after the vsync of frame 2, so its
       bands 0 and 1 are abandoned. top_two_frames_band_black holds the
       tiles that band 1 of frame 1 is the first to read until 200 cycles
       after the vsync of frame 3, so band 1 is incomplete and not
       abandoned when line 7 begins. Reads return out of order in these two
       runs
     - The checks of top_latch_old_line on frame 3, with TIMING_ERRORS 9
       and the underflows and abandonments of the held reads before the
       clear. Line 7 of frame 1 carries that frame's pixels, which differ
       from frame 3's line 7, or is black, counted in UNDERFLOW_LINES and
       sets UNDERFLOW0 and UNDERFLOW1, and abandons no band (Interface
       Specification, section 8.7). UNDERFLOW_LINES is read again 64 cycles
       before the pulse of line 0 of frame 3, when it holds the old line 7
       alone. Frame 3 bit-exact from its own buffer, except in
       top_two_frames_band_black, whose held reads are still in flight at
       the start of frame 3, so its rendering may begin late. There every
       line of frame 3 is exact or black, a black line follows no line of
       its band read from the buffer, and a black last line of a band
       makes the next band black and counts two abandoned bands (Interface
       Specification, section 8.5). The underflows of frame 3 equal its
       black lines, the abandonments and the UNDERFLOW and BAND_ABANDON
       bits follow them, and no line of frame 3 equals frame 1's line of
       the model. With PIX_PER_CLK 1 line 0 of frame 3 is black on both
       eyes and counted, and with 2 and 4 frame 3 is bit-exact
   * - top_old_line0_early_vsync
     - 148
     - The panel of top_latch_old_line over 3 frames. Both streams hold
       tready low from the pulse of line 0 of frame 1, and a vsync is
       forced 76 cycles after that pulse, before line 1 starts, so it is
       early. tready rises 30 cycles after it
     - The old line 0 is sent whole after the frame start with ``tuser`` on
       its first beat, and frame 2 follows with its own ``tuser`` and exact
       lines. FRAMES 4, FRAME_RESTARTS 1, TIMING_ERRORS 1, LATCHES 3,
       LINES_SENT 17, no underflow or abandoned band
   * - top_late_band_reads_k2, top_late_band_reads_k3
     - 151, 152
     - The panel of top_latch_old_line, with reads returning after 10 to 40
       cycles, out of order, and a display that takes every beat. Every
       frame takes a buffer of its own texels. The tiles that band 1 of
       frame 1 is the first to read return 200 cycles after the vsync of
       frame 3 (the next frame of the same parity) or of frame 4. The run
       ends two frames after the frame of the return
     - Every line of every frame is its own frame's model line or black. A
       line that is neither is reported with the frame and line it matches.
       The black lines of each frame and eye equal UNDERFLOW_LINES, read and
       cleared in the blanking line after the last active line.
       ABANDONED_BANDS counts two for each band whose last line is black and
       that no earlier abandonment covers, and the band after such a band is
       black. LINES_SENT equals the active lines and TIMING_ERRORS is 0.
       Lines 0 to 3 of frame 1 are exact and lines 4 to 7 black, and every
       held read returns after the vsync of frame 3 or 4. A frame whose
       vsync follows every hold of it and of earlier frames by seven line
       periods is exact. The Interface Specification bounds no drain after
       a late read, so this bound is the run's own, several times the
       rendering left in the frames held
   * - top_late_read_stress_s161, s162, s163
     - 161, 162, 163
     - As top_late_band_reads_k2. Each of frames 1 to 12 holds one or two
       tiles of its own buffer with a chance of 1 in 3, at least three of
       them do, and the reads return at a random cycle 0 to 3 frame starts
       later, one, two and three frame starts for three of them. The run
       ends with two frames that every return precedes by seven line
       periods or more
     - The checks of top_late_band_reads_k2 on every frame, and held reads
       that cross one, two and three frame starts
   * - top_late_abandon_reads
     - 153
     - As top_late_band_reads_k2 on a panel of 32 active lines (eight bands),
       38 display lines and one slice. The held tiles return in the middle
       of line 4 of frame 3, a line period after line 3 of frame 3 began.
       Frame 3 shares the parity of frame 1, so its rendering cannot start
       before the return (Interface Specification, section 8.5), and its
       bands 0 and 1 are abandoned when line 3 begins. The run ends with
       frame 4
     - The checks of top_late_band_reads_k2 on every frame, with the held
       reads returning after the vsync of frame 3. Lines 0 to 7 of frame 3
       are black on both eyes. From band 2 on, a band of frame 3 whose first
       line starts eight line periods or more after the last held read
       returned is exact, which holds bands 4 to 7. Seven of those periods
       cover the drain, as in top_late_band_reads_k2, and the eighth is
       there because a band is abandoned with the band before it when that
       band's last line finds it incomplete. Bands 2 and 3 follow the band
       rules alone. No read after the vsync of frame 3 touches a tile that
       only bands 0 and 1 of frame 3 read, by the footprint of the model,
       because rendering goes on at band 2 and the abandoned bands are never
       rendered. Frame 4 exact
   * - top_step_split
     - 1
     - Identity mesh on a 512 x 256 buffer at scale 2.6 (eye 0) and 4
       (eye 1). Eye 0 splits 1,664 of its 4,096 pairs in a fixed pattern,
       and eye 1 splits every pair
     - Bit-exact, STEP_STALLS equal to the count of section 3, worked out in
       the test from the sample positions apart from the model, and the
       model's count equal to the same. Some pair must split by its span in
       x alone
   * - top_step_split_roll
     - 2
     - As top_step_split, with every slice latched at a 60-degree roll, so
       eye 0 splits 1,030 pairs and eye 1 all 4,096, each by its span in y
       alone
     - As top_step_split, with some pair split by its span in y alone
   * - top_accuracy_c16, c32, c64
     - none
     - Default panel 2,880 x 2,880 at scale 1.2, barrel meshes with
       aberration, every pose of the pose set on 128-line slices
     - Model samples that read the eye buffer within 0.25 texel of the
       double-precision reprojection, worst over all samples reported
   * - top_model_check
     - none
     - Model arithmetic alone
     - Reciprocal, half, 10-bit and sRGB conversion, flat filter, identity
       homography and corner projection against double precision
   * - top_gap_apb_rules
     - 41
     - Before the display starts: SUB_SUBMIT and POSE_PUSH with no strobes,
       a full submission queue with one drop, then reads and writes of every
       unlisted word address, of the three misaligned addresses next to
       every listed register, reads of every write-only register, writes to
       every read-only register, four strobe patterns on every read-write
       register, PPROT 1 to 7 and COUNTER_CLEAR with bit 0 clear and with no
       strobes. One frame follows
     - PSLVERR and zero read data on unlisted and misaligned addresses, no
       PSLVERR elsewhere, zero from write-only registers, no wait state,
       every readable register unchanged after each group (snapshot of all
       listed registers but RETIRE_ID and the time base), each byte lane
       following its strobe within the register's field, PPROT without
       effect, commands acting
       without strobes, RETIRE_ID still holding its ID, then a bit-exact
       frame of the newest submission
   * - top_gap_retire_pop_before, _same, _after
     - 43
     - Twelve submissions before frame 0, so nine drops fill the retire FIFO
       and lose one ID, and four entries are pending at the frame start. A
       RETIRE_ID read has its access phase in the cycle before, in, or after
       the frame-start cycle
     - SUB_DROPS 9, RETIRE_LOST 1 before the frame and 3, 3 or 4 after it,
       the first retired ID popped, the FIFO order (the oldest discarded
       entry enters only when the pop is not later than the frame start),
       CURRENT_ID, a bit-exact frame
   * - top_gap_frame_lead
     - 44
     - As top_first_proof over 3 frames, FRAME_LEAD equal to the 6,400
       cycles from the vsync to the first active line in frames 0 and 2, and
       6,401 in frame 1
     - TIMING_ERRORS 0 after frame 0's first line, still 0 shortly before
       frame 1's and 1 after it, TIMING_ERROR and irq, W1C, lines exact or
       (frame 1 only) black and counted in UNDERFLOW_LINES
   * - top_gap_byte_boundary_o4, _o6
     - 45, 46
     - As top_first_proof with one pose over 4 frames, with a second
       submission taken at frame 1, so its cache starts cold. Reads accepted
       during the 300 cycles after frame 1's first texel beat return back to
       back 500 cycles after it, and a vsync is forced 4 or 6 cycles after
       the first texel beat among them
     - FRAME_BYTES of both eyes and MESH_BYTES at every frame start equal to
       the bench's count of beats accepted from three cycles before the
       previous frame-start cycle to four cycles before the new one, with a
       texel beat in each of the two cycles at the boundary, bit-exact
       frames after the restart
   * - top_gap_idle_eye
     - 47
     - As top_first_proof over 2 frames with no mesh swap for eye 1
     - Eye 0 bit-exact, eye 1 black with full framing, counters (no
       underflow on eye 1), STATUS mesh valid bits, eye 1 FRAME_BYTES 0 and
       MESH_BYTES of eye 0's mesh rows alone
   * - top_gap_no_height
     - 48
     - As top_first_proof over 2 frames with ACTIVE_HEIGHT 0 in frame 0
     - No beat and no latch in frame 0, frame 1 bit-exact, LATCHES 8,
       LINES_SENT 64, no underflow or timing error
   * - top_gap_latch_slots
     - 49
     - No submission, LATCH_LEAD0 6,400 and LATCH_LEAD 22,400, so slices 0
       to 5 latch at cycles 9 to 534 and slices 6 and 7 at 3,200 and 6,400,
       all before slice 0's first beat
     - LATCH_LAST after each slice's first left-eye beat equal to that beat's
       cycle minus the latch cycle plus one for slices 0 to 3 and unchanged
       for slices 4 to 7, LATCH_MAX, LATCHES and STALE_LATCHES 8, black
       lines, no read issued
   * - top_gap_vsync_homography_o1, _o102, _o103
     - 50
     - Warped panel with LATCH_LEAD 2,600. A vsync is forced 1, 102 or 103
       cycles after the latch of slice 3, so the frame start falls in the
       second cycle of the homography, in its last cycle but one, or in the
       cycle its matrices are ready. The new frame latches slices 0 and 1 at
       cycles 9 and 114 on poses pushed before the cut, due too late for
       the old latch
     - New frame bit-exact with its own poses, FRAME_RESTARTS and
       TIMING_ERRORS 1, LATCHES 12, STALE_LATCHES 5, LINES_SENT 82, no
       underflow
   * - top_submit_before_frame_start, top_submit_at_frame_start
     - 47, 48
     - As top_first_proof. A second buffer of the same size and render pose
       with other texels is submitted with its SUB_SUBMIT access phase in the
       cycle of the vsync pulse of frame 1 (offset -1) or in the frame-start
       cycle after it (offset 0)
     - Frame 1 takes the second buffer with offset -1 and keeps the first
       with offset 0, which stays pending for frame 2 (Interface
       Specification, section 12). STATUS pending count and CURRENT_ID after
       frame 1 starts, every pixel of 3 frames from the buffer the rule gives
       and the two buffers apart on every eye, RETIRE_ID of the first buffer,
       SUB_RETIRE, counters
   * - top_mesh_swap_before_frame_start, top_mesh_swap_at_frame_start
     - 49, 50
     - As top_first_proof. A 32-pixel barrel mesh with aberration is staged
       for eye 0 and requested with the MESH_SWAP access phase in the cycle
       of the vsync pulse of frame 1 (offset -1) or in the frame-start cycle
       (offset 0)
     - Frame 1 takes the new mesh with offset -1, and with offset 0 it keeps
       the old one and the swap stays pending for frame 2. STATUS swap
       pending bit after frame 1 starts, every pixel of 3 frames from the
       mesh the rule gives, the two meshes apart on eye 0, counters
   * - top_early_vsync_in_homography
     - 53
     - The leads of top_latch_back_to_back, a pose of its own for every
       latch. In frame 1 a vsync is forced 50 cycles after slice 2's latch at
       t_vsync + 219, while its homography is computed. The new frame's first
       pose is due at its cycle 1 and its second at cycle 30
     - The frame start abandons the computation (Interface Specification,
       section 8.3), so slice 0 of the new frame latches at cycle 9 and takes
       the first pose. A latch that waited for the old computation would take
       the second, and the model shows that this changes slice 0. Frame 0,
       the new frame and the one after it bit-exact, LATCHES 27 (3 in the
       cut frame), TIMING_ERRORS and FRAME_RESTARTS 1, no stale latch or
       underflow, STEP_STALLS equal to the split rule
   * - top_vsync_alone
     - 55
     - As top_first_proof, with every vsync pulse driven without
       ``disp_line_start``
     - The vsync starts display line 0 (Interface Specification, section
       8.1), so LINE_PERIOD read after the pulse of line 1 is 400 and the
       first beat of active line 0 comes 3 to 99 cycles after the pulse of
       display line 16 in every frame. Every pixel of 3 frames bit-exact,
       counters
   * - top_w1c_before_frame_start, top_w1c_at_frame_start,
       top_w1c_after_frame_start
     - 56, 57, 58
     - As top_first_proof over 2 frames. A write of 1 to FRAME_START with its
       access phase one cycle before, in, or one cycle after the frame-start
       cycle of frame 1, with the bit set by frame 0
     - FRAME_START set before the write, and 20 cycles after the frame start
       set, set and clear (Interface Specification, sections 5.6 and 12).
       Both frames bit-exact, counters

2.1 One and Four Pixels per Clock
---------------------------------

The runs below use the builds ``top_p1`` and ``top_p4``, which set
PIX_PER_CLK to 1 and 4 and leave the other parameters at their defaults. The
bench takes the pixels of a beat from the same setting and does not compile
when it disagrees with the width of ``vid0_tdata``. Each run repeats the
stimulus and checks of the run of the same name in section 2, and the display
expects 128 beats a line with PIX_PER_CLK 1 and 32 with 4. The runs are
listed below.

.. list-table::
   :header-rows: 1

   * - Runs
     - Seed
     - Expectation that depends on PIX_PER_CLK
   * - top_p1_first_proof, top_p4_first_proof
     - 1
     - STEP_STALLS 0 with PIX_PER_CLK 1. With 4, 396 and 279 over the three
       frames, one per split pair as with 2
   * - top_p1_edges, top_p4_edges
     - 1
     - No pair splits in this scene, so STEP_STALLS is 0 at both settings
   * - top_p1_mem_random, top_p4_mem_random
     - 4
     - STEP_STALLS 0 with PIX_PER_CLK 1. With 4, 287 and 201 over the two
       frames, one per split pair
   * - top_p1_step_split, top_p4_step_split
     - 1
     - With PIX_PER_CLK 4, eye 0 has 768 groups with one split pair and 448
       with two, so STEP_STALLS is 1,664 and eye 1 gives 4,096, the same as
       with 2. The run fails unless both kinds of group occur. With
       PIX_PER_CLK 1 the rule would split 1,664 and 4,096 pairs and
       STEP_STALLS must be 0
   * - top_p1_step_split_roll, top_p4_step_split_roll
     - 2
     - With PIX_PER_CLK 4, eye 0 has 1,030 groups with one split pair and
       eye 1 2,048 with two, so STEP_STALLS is 1,030 and 4,096. With 1 it
       must be 0
   * - top_p1_early_vsync, top_p4_early_vsync
     - 10
     - Framing only, the run reads no STEP_STALLS
   * - top_p4_latch_back_to_back, top_p4_latch_back_to_back_l600,
       top_p4_latch_cold_period
     - 34, 35, 37
     - The checks of top_latch_back_to_back and top_latch_cold_period with
       three band buffers
   * - top_p1_reset, top_p4_reset
     - 3
     - The resets are taken with both streams between a quarter and three
       quarters of their 128 or 32 beats. STEP_STALLS as for the mem_random
       runs
   * - top_p4_abandon, top_p4_abandon_b10
     - 27, 29
     - The stimulus and checks of top_abandon, at band 5 and at band 10. With
       PIX_PER_CLK 4 an eye has three band buffers. At band 5 the slice of
       band 7 latches at display line 34 and the last line of band 4 (display
       line 35) frees the buffer that band 7 may take, four line periods
       before the last line of band 5 starts. At band 10 the slice of band 12
       latches one line period before that point. The specification allows
       band b+2 to keep its buffer or to restart, so both are accepted, and
       its lines must be exact either way, because a restart still leaves it
       five line periods
   * - top_p4_early_vsync_pending
     - 28
     - As top_early_vsync_pending, with 32 beats a line
   * - top_p4_ignored_last_line, top_p4_waiting_line_vsync,
       top_p4_ignored_late_band, top_p4_waiting_late_band_vsync
     - 30, 31, 32, 33
     - As the runs of ``top`` of the same names, with 32 beats a line and
       three band buffers in the band model
   * - top_p4_early_vsync_midband_s13, top_p4_early_vsync_midband_s16
     - 13, 16
     - The early vsync in the blanking of frame 1 of the runs of the same
       name on the build ``top``, with the fills of bands 0 and 1 in flight.
       No check depends on PIX_PER_CLK
   * - top_p1_shadow_registers, top_p4_shadow_registers
     - 39
     - As top_shadow_registers. No check depends on PIX_PER_CLK
   * - top_p1_late_latch, top_p4_late_latch
     - 40
     - As top_late_latch. STEP_STALLS from the model at each setting
   * - top_p1_counter_clear, top_p4_counter_clear
     - 41
     - As top_counter_clear. After the clear in the latch cycle,
       STEP_STALLS lies between the split pairs of bands 6 to 15 and those
       of bands 5 to 15 with PIX_PER_CLK 2 and 4, and is 0 with 1
   * - top_p1_latch_old_line, top_p1_latch_old_line_r40,
       top_p1_latch_old_line_r50, top_p4_latch_old_line,
       top_p4_latch_old_line_r40, top_p4_latch_old_line_r50
     - 141, 142, 143
     - As top_latch_old_line, with 32 and 8 beats a line. No check depends
       on PIX_PER_CLK
   * - top_p1_latch_two_frames, top_p1_two_frames_old_pixels,
       top_p1_two_frames_black, top_p1_two_frames_band_black,
       top_p1_old_line0_early_vsync and the same on top_p4
     - 144 to 148
     - As the runs of ``top`` of the same names, with 32 and 8 beats a
       line. No check depends on PIX_PER_CLK
   * - top_p1_late_band_reads_k2, top_p1_late_band_reads_k3,
       top_p1_late_read_stress_s161, s162, s163,
       top_p1_late_abandon_reads and the same on top_p4
     - 151, 152, 161 to 163, 153
     - As the runs of ``top`` of the same names, with 32 and 8 beats a
       line. No check depends on PIX_PER_CLK
   * - top_p4_gap_idle_eye
     - 47
     - The checks of top_gap_idle_eye, with three band buffers for the
       rendering eye
   * - top_p4_early_vsync_in_homography
     - 54
     - As top_early_vsync_in_homography. No check depends on PIX_PER_CLK

2.2 Tag Unit Victim Order
-------------------------

Two directed runs of the tag unit bench check the victim order of the
Interface Specification, section 10.1, on the 256-line build ``tag_small``.
Every tile read sits in tile class 3 and in set 4 or 5 of that build. A visit
reads one tile in each channel for two pairs and then one pair on a class 0
tile, so the request that the unit keeps between visits holds no line of the
tested bank. Each visit waits until every earlier request but that one has
left and every fill has returned, and then for 16 more cycles. The bench
computes the bank's misses from the rule of the specification (free invalid
ways first, then the largest age (sequence - last use) mod 32, then the first
way at or after the one following the bank's last allocation) and compares
every miss of the bank, tile, set and way, in order. A run also fails when
its script gives the same misses under a rule it is meant to tell apart.
The runs are listed below.

.. list-table::
   :header-rows: 1

   * - Run
     - Seed
     - Script
     - Told apart from
   * - tag_small_stamp_wrap
     - 23
     - Set 4 is filled in band 0. Line 0 is not read again and lines 1 to 7
       are last read in bands 25 to 31, so in band 32 line 0 ranks newest and
       line 1 is replaced. In set 5 line 0 is last read in band 40, line 1 in
       band 41 and the others in band 71, so in band 72 line 1 (31 bands) is
       replaced before line 0 (32 bands). 24 misses in the bank
     - Age as the plain band distance
   * - tag_small_stamp_tie
     - 24
     - Three to five lines of set 4 share their last band, and misses take
       them in rotation from the way after the last allocation, across way 7
       and after allocations in set 5. Two tiles miss in one request. In the
       last band every line ties, and a request that hits the way after the
       last allocation and misses in its other channels passes over that way.
       34 misses in the bank
     - Rotation kept per set, and ties taken from way 0

2.3 Slow Frame Start
--------------------

The runs below make the frame-start hold of slice 0 (Interface
Specification, section 8.3) decide the output. Each uses the panel of
top_first_proof over 3 frames with a pose of its own for every slice.
LATCH_LEAD0 of 8,000 and LATCH_LEAD of 15,700 make slices 0 to 2 latch at
t_vsync + 9, 114 and 219 and slice 3 due at t_vsync + 300. The memory
returns every read accepted from the vsync until a release cycle at that
cycle, so no eye can walk a pixel before it. The latency is 300 to 600
cycles, with reordering on odd seeds. Slice 2's matrix may replace slice 0's
only once both eyes have moved on, so slice 3 cannot latch before the
release.

.. list-table::
   :header-rows: 1

   * - Runs
     - Seed
     - Release
     - Checks
   * - top_slow_start_s40, top_slow_start_s41, top_p1_slow_start_s43,
       top_p4_slow_start_s45
     - 40, 41, 43, 45
     - t_vsync + 2,500, ahead of active line 0 at t_vsync + 6,400
     - LATCHES shows exactly three latches of the frame 80 cycles after
       t_vsync + 322 and 60 cycles before the release. No read accepted after
       the vsync returns before the release. Slice 2's pose in place of slice
       0's changes bands 0 and 1 in the model. Every pixel of 3 frames
       bit-exact, no underflow or abandonment, STEP_STALLS equal to the split
       rule, LATCHES 24, no stale latch or timing error, IRQ_STATUS,
       ``irq`` and W1C
   * - top_slow_start_abandon_s42, top_p1_slow_start_abandon_s44,
       top_p4_slow_start_abandon_s46
     - 42, 44, 46
     - 50 cycles after the pulse of active line 3
     - As above, except that band 0 is incomplete when its last line starts,
       so bands 0 and 1 are abandoned (section 8.5) and rendering goes on at
       band 2 of slice 1. Lines 0 to 7 of every frame black on both eyes and
       every other line bit-exact, UNDERFLOW_LINES 24 and ABANDONED_BANDS 6
       per eye, LINES_SENT 192, UNDERFLOW0, UNDERFLOW1 and BAND_ABANDON set,
       STEP_STALLS between the split rule's count of lines 8 to 63 and of
       every line
   * - top_slow_start_one_eye_s51, top_p4_slow_start_one_eye_s52
     - 51, 52
     - t_vsync + 2,500
     - As the first row, with no mesh swapped in for eye 1, so eye 1 does
       not render, holds no slice and sends every line black with full
       framing. Eye 0 alone holds slice 0 until the release, and the later
       latches must not wait for eye 1. Eye 1 counts no underflow and 192
       lines sent, and its STEP_STALLS is 0

2.4 Random Configurations
-------------------------

``top_random_config`` draws the window, display timing, leads, memory
behaviour, meshes, scales, chromatic spread, border and fade, plane, formats,
submissions, mesh swaps, poses and one early vsync from its seed, and takes
every expected value from the reference model and from models of the queues
in the bench. ``top_random_split`` draws the same way on a narrow or regular
window and gives both eyes a scale of 2.2 to 3.4 texels a pixel, capped so
that the reads of a band fit the read port in its four line periods. The
random_config runs draw such scales in about 40% of seeds, from a stream of
their own, and of the listed seeds s9 and s12 do. A split run fails when its scene
splits no pair, or, with two or four pixels per clock, when no nonzero
STEP_STALLS count was checked exactly. The model's count is checked against
the split rule (Interface Specification, section 9.11), written in the bench
apart from it.

Each run decides from its draw whether the throughput target applies
(Interface Specification, section 8.8), and prints the result with every
condition that failed. The target applies when every frame with a buffer
uses a 32-bit format, each eye's scale is at most 1.2 (1.0 with PIX_PER_CLK
4), the first latch finds a pose, the memory latency lies between 300 and 600
cycles and the display takes a beat in at most 88% of the cycles. The
blanking room, 5(P - B) with two band buffers and 9P - 5B with three, must
exceed the largest latency plus 100 cycles of pipeline, and the first line
of every slice must come at least 4B + 2,500 cycles after the latest cycle
predicted for its latch. The overfetch target applies under the format,
scale, pose and latency conditions alone.

The checks of the random runs are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Pixels
     - Every line received equals the model bit for bit, also the lines of a
       cut frame sent before the new frame's ``tuser``. A line sent black
       where the model has a picture is counted per frame and eye
   * - Black lines
     - None where the model has a picture in any frame within the throughput
       target, except the frame cut by an early vsync. Outside the target
       they are printed per frame, and no independent prediction bounds them
   * - Band rules
     - In every draw, a line that follows a line read from the same band is
       never black, and a black last line of a band that is not abandoned
       abandons it and the next, whose lines must then all be black
       (Interface Specification, section 8.5). These rules need no rendering
       time. A frame whose model has an all-black line is left out and
       printed, because there a read cannot be told from an underflow
   * - UNDERFLOW_LINES, ABANDONED_BANDS
     - UNDERFLOW_LINES equals the black lines sent while rendering, and
       ABANDONED_BANDS twice the abandonments found by the band rules. When a
       frame was left out of the band rules they are only bounded, by the
       black lines where the model has a picture and by all black lines seen
   * - Early vsync
     - The cut frame carries exactly the lines whose start came before the
       vsync, and no beat of it follows the new frame's first active line
       start
   * - Disabled frame
     - No beat after the disabling frame start. The display runs on past the
       first active line start, or stops short of it when FRAME_LEAD would
       count a timing error there
   * - STEP_STALLS
     - Exact per frame when neither that frame nor the one before was cut or
       abandoned a band by the band rules. A band that completes late is
       still rendered in full. Other frames are bounded by the model
   * - FRAME_BYTES, MESH_BYTES
     - Checked in frames not cut and without an abandoned band: at least the
       unique tile bytes after a new buffer, MESH_BYTES exact, overfetch at
       most 1.25 within the overfetch target and printed otherwise
   * - IRQ_STATUS
     - UNDERFLOW0, UNDERFLOW1 and BAND_ABANDON follow from the black lines
       and the abandonments found by the band rules. A bit that a frame left
       out of the band rules makes undecided is printed and left open. The
       other bits follow the queue models and the plan
   * - Queues and counters
     - LATCHES, STALE_LATCHES, POSE_DROPS, SUB_DROPS, RETIRE_LOST, the
       RETIRE_ID order, FRAMES, TIMING_ERRORS, FRAME_RESTARTS, LINES_SENT,
       STATUS and CURRENT_ID from the queue models and the plan, LATCH_MAX
       below the latest first beat of any slice

Each run ends with a line naming the rare draws it reached and those it did
not (early vsync, short FRAME_LEAD, stale latch, POSE_DROPS, SUB_DROPS,
RETIRE_LOST, nonzero STEP_STALLS, split scale, mesh swap, eye without mesh,
RGBA16F, new buffer after frame 0, zero-black check). An early vsync that was
drawn but found no place away from the latch windows is printed. The random
runs never write COUNTER_CLEAR.

The runs are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Runs
     - Build
     - Seeds
   * - top_random_config_s1 to s6
     - ``top``
     - 1 to 6
   * - top_p1_random_config_s7 to s9
     - ``top_p1``
     - 7 to 9
   * - top_p1_random_config_s107, s136
     - ``top_p1``
     - 107 and 136, drawn within the throughput target
   * - top_p4_random_config_s10 to s12
     - ``top_p4``
     - 10 to 12
   * - top_random_split_s21 to s23
     - ``top``
     - 21 to 23
   * - top_p4_random_split_s24 to s26
     - ``top_p4``
     - 24 to 26
   * - top_p1_random_split_s27
     - ``top_p1``
     - 27

2.5 Tag Unit Release Timing and Full Window
-------------------------------------------

The runs below drive the tag bank where a lookup meets a release of its own
line, and hold the miss window at its limit. The release runs read tiles of
class 3 in set 4 of the 256-line build ``tag_small``, one tile row of three
channel tiles per run of pairs, with a filter that never stalls and reads
that return in 5 to 20 cycles. The bank checker asserts the release timing
of the Interface Specification, section 10.1, and the wait rules of the
Microarchitecture, section 4.4, in every cycle. The window runs give
``+window_full`` to the frontier checker, which then fails a run whose miss
window held fewer than WINDOW - 8 misses for less than 1,000 cycles in all.
``a_window_bound`` fails any run in which more than WINDOW misses are in
flight. With COVERAGE=1, tag_small_release_hit hits
``c_release_hit_one_line`` 3,017 times and tag_small_release_alloc hits
``c_release_then_alloc_one_line`` 2,873 times, measured by ``make test
TESTS="tag_small_release_hit tag_small_release_alloc"``.

.. list-table::
   :header-rows: 1

   * - Run
     - Seed
     - Pattern
   * - tag_small_release_hit
     - 25
     - Two tile rows in runs of two pairs, so 6 tiles stay in 8 ways and a
       line is hit again while the release of its previous run is queued
   * - tag_small_release_alloc
     - 26
     - Nine tile rows, one pair each, so 27 tiles pass through 8 ways and
       every allocation waits for a release to empty a line
   * - tag_window, tag_p1_window, tag_p4_window
     - 9, 69 and 49
     - Scattered footprints with one read in 100 held for 3,000 to 8,000
       cycles, which holds the frontier back

2.6 Tag Pipeline at the Top Level
---------------------------------

The runs below drive the tag pipeline hard from the top's ports, using only
the set index of the Interface Specification, section 10.1, and compare
every pixel of both streams with the reference model over two or three
frames. Besides the checks of section 1.1, each run requires FRAME_BYTES to
equal the bytes that the memory model returned to that eye, no tile to be
read that no pixel needs, and every tile of frame 0 to be read. The runs are
in ``dv/top/bat_tag_stress_tests.cpp`` and were measured by ``make
COVERAGE=0 test TESTS=<run>``.

.. list-table::
   :header-rows: 1

   * - Runs
     - Builds
     - Pattern and added check
   * - tag_same_set
     - top, top_p1, top_p4, top_c256
     - Up to 84 neighbouring pixels look up one set in a row. With 8,192
       lines no set of the run holds more than 8 tiles, so no tile may be
       read twice and the overfetch of frame 0 must be exactly 1.000
   * - tag_band_reuse
     - top, top_p1, top_p4, top_c256
     - A shallow roll, so each band reads 0.49 to 0.74 of its tiles from the
       band before, and lines are hit while their release is still queued
   * - tag_churn
     - top_c256, top, top_p1, top_p4
     - Scale and roll that put up to 22 tiles on one 8-way set across two
       bands. On ``top_c256`` some tiles must be read again, which shows that
       lines were replaced
   * - tag_miss_window
     - top, top_p1, top_p4
     - Latency of 300 to 600 cycles, R gaps of 30% and ARREADY stalls of
       10%, with reads held so that exactly OUTSTANDING reads are in flight

The small cache is built only at two pixels per clock, so allocation right
after a release on a nearly full set runs at one and four pixels per clock
only in the tag unit runs of section 2.5. ``tag_miss_window`` is not run on
``top_c256`` and ``top_os64``, because their 8-way sets fill before 512 reads
are in flight (406 are reached on ``top_c256``), and on ``top_os64`` the run
scale of 3.0 lies outside the throughput conditions. The churn and miss
window runs use scales of 2.5 to 3.0, beyond those conditions, and pass
because the panel has long blanking, so a slower tag pipeline could send
black lines there without breaking the specification.

2.7 Specification Rules
-----------------------

The runs below check rules of the Interface Specification that no earlier
run compares at the ports. They are in ``dv/top/bat_spec_tests.cpp``, use the
panel of top_first_proof unless stated, and take every expected value from
the reference model or from the rule computed in the run. Each run was shown
to fail when one of its expected values was made wrong in a copy of the
source. Time bases in these runs count from zero in the first cycle after
the reset release (Interface Specification, section 4). The times were
measured by ``make test TESTS=<runs> COVERAGE=0 TEST_JOBS=1``.

.. list-table::
   :header-rows: 1

   * - Runs
     - Builds and seeds
     - Stimulus
     - Checks
     - Time
   * - top_spec_reset_state
     - top 101, top_p1 111, top_p4 112
     - Two frames with a fill error per eye, a mesh error on the last row of
       eye 1, a FRAME_LEAD of 7,000 and the reads of bands 0 and 1 held past
       line 3, so both eyes abandon bands. The buffer is submitted again in
       frame 0, so frame 1 reads from a cleared cache. In frame 1, 13
       submissions and 9 poses stamped 2^40 fill both queues and the retire
       FIFO, and a mesh swap is requested. After the third latch of frame 1 every read-write
       register but CTRL and IRQ_ENABLE is written with 0x5A5A5A5B within
       its field. The engine and the memory are then reset with reads in
       flight, and one frame follows without a pose. Of the 122 readable
       registers only TIME_HI, FRAME_RESTARTS and the three HI byte counts
       are zero before the reset, and on top_p1 also STEP_STALLS
     - Before the reset, a write of 1 to FILL_ERROR clears that bit alone
       and ``irq`` follows IRQ_ENABLE (section 5.6). After it, ID reads
       0x4254_0100, TIME_LO less than the cycles since the release,
       RETIRE_ID and every other listed register zero (sections 4 and 5.1),
       and ``irq`` is low. The frame after is exact with the identity as the
       latched pose of every slice (section 8.4), STALE_LATCHES 8, no drop,
       no retired ID, CURRENT_ID of the new submission and FRAME_BYTES at
       least the unique tile bytes
     - 16.2, 12.3 and 29.9 s
   * - top_spec_held_commands
     - top 102
     - POSE_PUSH, SUB_SUBMIT, MESH_SWAP of eye 1 and a write of IRQ_ENABLE,
       each as the first access after a reset, set up 0, 1 or 2 cycles after
       ``rst_n`` rises, twelve resets in all
     - OKAY after 3, 2 or 1 wait cycles (section 4). Then exactly one queued
       pose, one pending submission, the swap pending bit of eye 1 alone or
       IRQ_ENABLE read back, and nothing left of the access before the reset
     - 0.4 s
   * - top_spec_error_responses
     - top 103
     - EXOKAY on every beat but two. SLVERR on a tile that eye 1 first reads
       in band 0 and DECERR on one that eye 0 first reads in band 15, both
       found by the footprint rule (section 9.11) from the model's samples.
       COUNTER_CLEAR 20 cycles after the vsync of frame 1
     - After frame 0, FILL_ERRORS 1 per eye, FIRST_ERR_ADDR valid with the
       band 0 tile of eye 1, MESH_ERRORS 0 and MESH_ERROR clear (sections 3
       and 10). After the clear FIRST_ERR_ADDR reads zero and stays zero with
       FILL_ERRORS 0 (section 5.7). Frame 0 exact or border on the failed
       tiles with some border pixels on eye 1, frame 1 exact
     - 16.8 s
   * - top_spec_same_base
     - top 104, top_p1 113, top_p4 114
     - Three frames. Once frame 0 is sent and its reads are done, new texels
       are written at the buffer addresses, and three fillers and the same
       buffer are submitted, so four are pending. The buffer is submitted
       once more as RGBA8 sRGB, with the access phase in the frame-start
       cycle of frame 1
     - Frame 0 exact with the old texels, frame 1 with the new ones and
       frame 2 in sRGB, each frame's FRAME_BYTES at least its unique tile
       bytes (sections 8.2 and 10). The frame start acts before the
       submission of its cycle (section 12), so one entry is pending after
       it and SUB_DROPS stays 0. RETIRE_ID gives the fillers, the first
       buffer and then the second, CURRENT_ID the third
     - 24.3, 12.9 and 29.1 s
   * - top_spec_pose_newest
     - top 105
     - Poses A to D pushed before the first vsync, stamped with slice 0's
       latch time less 10, with 3, with slice 0's latch time plus 1 and with
       slice 1's latch time
     - Slice 0 takes B, the newest pushed due entry, although A has the
       later stamp, and leaves C and D. Slice 1 takes D and empties the queue
       (section 8.4). Frame exact, and A in slice 0 or C from slice 1 shown
       by the model to change it. STALE_LATCHES 6
     - 9.3 s
   * - top_spec_pose_full_latch
     - top 106
     - Eight poses at slice 0's latch, of which the third is the newest due,
       and a ninth stamped due that is pushed with its access phase in the
       latch cycle. Eight poses not due at slice 2, and a ninth stamped due
       pushed in that latch cycle
     - Slice 0 takes the third pose and leaves six entries without a drop.
       Slice 2 is stale and keeps the pose of slice 1, and its push drops the
       oldest entry (POSE_DROPS 1, POSE_DROP). Slice 3 takes the pushed pose
       (section 8.4). Frame exact, and latches that saw the pushes of their
       own cycle shown by the model to change it
     - 8.5 s
   * - top_spec_time_lo
     - top 107
     - TIME_LO read 40 cycles after the reset release, then two poses
       stamped from that read with slice 0's latch time and two cycles later.
       A second reset and read follow the frame
     - TIME_LO equal to the time base of the setup or the access cycle of
       the read (sections 4 and 5.2) and TIME_HI zero, after both resets.
       Slice 0 takes the first pose and slice 1 the second, frame exact
     - 9.0 s
   * - top_spec_stream_handshakes
     - top 108, top_p1 115, top_p4 116
     - Two frames with the display's random stalls of each stream, 2% of
       cycles for up to 8 cycles
     - Each stream takes beats in cycles in which the other takes none, and
       runs at least 4 beats ahead of it (section 7). Frames exact,
       counters. The largest leads seen were 13 to 25 beats
     - 15.3, 10.4 and 29.4 s

The bench's own time base (``Bench::time_base``) is taken from the TIME_LO
read in its programming step and lags the engine's by three cycles, because
it counts the TIME_HI read that follows and takes the value as that of the
access cycle. The uses of it read in the other top-level tests stamp poses at
least four cycles before the latch that must take them, so the lag only
makes those poses due earlier. The runs above count from the reset release
instead.

2.8 First-Beat Reports
----------------------

The sequencer measures LATCH_LAST from the left-eye reorder buffer's report
of the first beat of each line (Interface Specification, sections 8.3 and
8.4). Two checkers follow that report with models of their own.
``bat_top_chk`` follows the line number of the waiting and the sent line of
each eye at the ports of ``bat_top``, and whether the line's start was
accepted after the latest frame start. ``bat_rob_chk`` counts the frame
starts itself and tags each line with the count at its start and each band
buffer with the count at its claim, so its frame of a line or buffer never
aliases however many frame starts it is held across. Each
counts a start or a first beat in the frame-start cycle as the old frame's.
They are bound in every top-level binary, ``bat_rob_chk`` also in the rob
unit binaries, and make the assertions below.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``bat_top_chk.a_first_beat_report_current``
     - A report comes only in the cycle after the first beat of a line of
       the current frame is taken on the left-eye stream
   * - ``bat_top_chk.a_first_beat_reported``
     - Every such first beat is reported in the next cycle with its line
       number
   * - ``bat_top_chk.a_tuser_line0``
     - The first beat of a line carries ``tuser`` exactly when the line is
       active line 0 of the frame of its start
   * - ``bat_top_chk.a_one_tuser_per_frame``
     - No ``tuser`` is taken on a line of the frame whose line carried the
       previous ``tuser``, also when an old line 0 is taken after the next
       frame start
   * - ``bat_rob_chk.a_first_beat_report``
     - The report comes in the cycle after the first beat of a line of the
       current frame is taken, and in no other cycle
   * - ``bat_rob_chk.a_first_beat_report_line``
     - A report carries the line number of that line
   * - ``bat_rob_chk.a_stage_beat_of_line``,
       ``a_queue_beat_of_line``
     - Every beat in stage 1 and in the output queue belongs to the line
       taken last
   * - ``bat_rob_chk.a_line_old``
     - While a line is sent, its old flag is set exactly when the line has
       met a frame start since its start
   * - ``bat_rob_chk.a_old_line_no_abandon``
     - A line of an earlier frame, taken after a frame start, abandons no
       band
   * - ``bat_rob_chk.a_read_buffer_of_line_frame``
     - A line reads only a buffer claimed in the frame of its start
   * - ``bat_rob_chk.a_write_owner``
     - A write lands only in the buffer that its own band has claimed in
       the current frame

The reorder buffer's unit bench also checks every report against its own
queue of lines, in every rob run. The runs below place the take of an old
line's first beat around the frame-start cycle, which no top-level run
controls to the cycle, or hold a line across two frame starts. Each case
starts from a reset with a 64-pixel frame. In the first two rows it ends
with a whole 64-pixel frame, whose line 0 must be reported.

.. list-table::
   :header-rows: 1

   * - Runs
     - Builds and seeds
     - Stimulus
     - Checks
   * - rob_old_frame_first_beat_s22, rob_p1_old_frame_first_beat_s23,
       rob_p4_old_frame_first_beat_s24
     - rob 22, rob_p1 23, rob_p4 24
     - Eight cases of an 8-line frame in which line 6 is held with 1 or 8
       beats left while line 7 starts and waits, and a vsync that is not
       early follows. tready rises 3 cycles before, in, 3 cycles after or 30
       cycles after the frame-start cycle. In five more cases line 6 ends
       first and line 7's first beat is offered with tready low, which
       rises from 2 cycles before to 2 cycles after the frame-start cycle
     - Line 7's first beat is reported only when it is taken before the
       frame-start cycle, and an offered beat is taken at the rise. The run
       fails unless line 6 ends after the frame start in some case and old
       first beats are taken one cycle before, in and one cycle after the
       frame-start cycle
   * - rob_early_old_first_beat_s25, rob_p1_early_old_first_beat_s26,
       rob_p4_early_old_first_beat_s27
     - rob 25, rob_p1 26, rob_p4 27
     - Six cases of a 16-line frame. The first beat of line 4 is offered
       with tready low, and an early vsync follows, so line 4 is the line
       being sent. tready rises from 2 cycles before to 2 cycles after the
       frame-start cycle, or 30 cycles after it
     - Line 4's first beat is taken at the rise and reported only when it
       is taken before the frame-start cycle
   * - rob_two_frames_held_s28, rob_p1_two_frames_held_s29,
       rob_p4_two_frames_held_s30
     - rob 28, rob_p1 29, rob_p4 30
     - Eight cases of an 8-line frame in which line 6 is held with 1 or 8
       beats left and line 7 waits. tready stays low through the next frame,
       whose line starts are all ignored, and rises 30 or 150 cycles after
       the vsync of the frame after it. Band 1 is complete, or its last
       write is never sent. With PIX_PER_CLK 4 and the late rise the new
       frame's band 1 must be claimed while the old band 1 still holds its
       buffer
     - Line 7 is sent with its own frame's pixels, or black and counted as
       an underflow, abandons no band and is not reported. Both later
       frames exact, with no black line and no abandonment

2.9 Latch Measurement under Output Stalls
-----------------------------------------

The ``latch_stall`` runs hold the display's tready at random places over 10
frames and compare every LATCH_LAST and LATCH_MAX read with a model of the
measurement rules. The window is 32 pixels by 48 lines, with FIRST_ACTIVE 2
to 5, a line period of 4B + 60 to 4B + 120 cycles (B the beats of a line),
one to three blanking lines after the active lines and FRAME_LEAD 0. The
display takes a beat in 90% of the cycles with random stalls. No eye renders
(half the seeds have a buffer in use without a mesh, the others no buffer),
so no slice is held and every latch falls on its cycle of the Interface
Specification, section 8.3. The run draws the following for each frame:

* An early vsync away from every latch (one frame in five), or otherwise in
  one frame in four a line before the last of half to twice the period,
  which moves the next frame's latches against its lines.
* A hold of tready across the vsync (seven frames in ten), so that an old
  line can be sent after the frame start, a hold of half to three
  line periods within the frame, so that line starts wait and are ignored,
  and up to four short holds.
* COUNTER_CLEAR in three frames in five, in four of ten of those one line
  period before the vsync.
* New values of SLICE_LINES (8 to 128), LATCH_LEAD0 and LATCH_LEAD for the
  next frame, away from both frame starts.
* LATCH_LAST and LATCH_MAX reads 8 to 8 + B cycles after every first
  left-eye beat, and three reads at random points.

The model is written from the Interface Specification, sections 5.7, 8.3,
8.4, 8.6 and 8.7. It takes the pulses, the left-eye beats and the APB
accesses logged at the ports, and gives the latch cycles, the line starts
sent, waiting or ignored, the four measurement places, the latches after
their first beat and the first lines never sent. A line start from 3
cycles before to 2 cycles after the last beat of the line ahead is followed
both ways, and the line counts seen after each ``tuser`` rule out the
readings that the stream contradicts. The comparison is skipped and
counted where the model does not decide the outcome: a line start that no
reading decides, a latch within 2 cycles of its first beat or
of the next vsync, a slice whose first line is sent after the next frame
start, a clear within 8 cycles after a measurement, and a read within 8
cycles of an update. The checks are listed below.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Reads
     - Every LATCH_LAST and LATCH_MAX read for which the model gives one
       value equals it. At least one slice is measured and one read compared
   * - Line starts
     - Between one and 16 readings of the line starts are left that match
       the stream
   * - End counters
     - LATCHES and FRAME_RESTARTS since the last clear, unless a latch or an
       early vsync falls next to that clear or a latch next to a frame start
       or the final read. The model finds exactly the early vsyncs forced
   * - Memory and framing
     - No read burst, and no framing error at the display

The runs are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Runs
     - Build
     - Seeds
   * - top_latch_stall_s1 to s3
     - ``top``
     - 1 to 3
   * - top_p1_latch_stall_s4
     - ``top_p1``
     - 4
   * - top_p4_latch_stall_s5
     - ``top_p4``
     - 5

2.10 Frame of Band Buffer Writes
--------------------------------

Texel reads have no latency bound, so a band's work can reach the reorder
buffer frame starts after the band was begun. ``bat_eye_chk``, bound in every
top-level binary, follows the frame of that work with a model of its own. It
counts the frame starts, records each band end with the frame in which the
walker began that frame as the interpolator creates it, and gives every
filter write the frame of the oldest band end not yet written, since the
path from the interpolator to the filter keeps the order of groups. It makes
the assertions below, and the late-read runs of section 2 exercise them.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``bat_eye_chk.a_write_current_frame``
     - Every band buffer write carries a group of a band that the walker
       began in the current frame, by the checker's own count of frame
       starts and the order of band ends from the interpolator to the filter
   * - ``bat_eye_chk.a_complete_current_frame``
     - A band buffer completes only with the last group of a band begun in
       the current frame
   * - ``bat_eye_chk.a_complete_claim_frame``
     - A buffer turns complete only with a band of the frame of its claim
   * - ``bat_eye_chk.a_band_ends_bounded``
     - No more band ends are in flight than the groups that the path from
       the pair queue to the filter's write holds (REQ_DEPTH + 44)
   * - ``bat_eye_chk.a_band_end_recorded``
     - Every band end that the filter writes was created by the
       interpolator before
   * - ``bat_eye_chk.a_band_end_order``
     - Band ends reach the filter in the order of their creation, each with
       its own band number and parity

3. Counters
===========

After the last checked frame the bench clears CTRL.ENABLE, waits for the
next frame start and reads the counters. The expected values are listed
below.

.. list-table::
   :header-rows: 1

   * - Counter
     - Expected
   * - FRAMES
     - Vsync pulses since reset
   * - LATCHES
     - Active frames times slices per frame
   * - STALE_LATCHES, POSE_DROPS, SUB_DROPS, TIMING_ERRORS, FRAME_RESTARTS
     - 0
   * - LATCH_MAX
     - Between 1 and 10,200 cycles
   * - UNDERFLOW_LINES, ABANDONED_BANDS
     - 0 per eye
   * - STEP_STALLS
     - Summed over the active frames, the pairs that the split rule of the
       Interface Specification (section 9.11) splits, with PIX_PER_CLK 2 and
       4 alike, and 0 with PIX_PER_CLK 1
   * - LINES_SENT
     - Active frames times ACTIVE_HEIGHT
   * - FRAME_BYTES of frame 0
     - At least the unique tile bytes of the model, at most 1.25 times them

4. Geometric Accuracy
=====================

The double-precision path (``dv/model/bat_geom_ref.cpp``) computes the exact
position of every valid pixel channel as defined in the Interface
Specification, section 9.14, and compares it with the model's sample
position. A run checks the 0.25-texel limit over the samples that read the eye
buffer and reports the worst over all valid samples as well. The table below
gives the result of ``make test TESTS="top_accuracy_c16 top_accuracy_c32
top_accuracy_c64"`` over 99,532,800 valid channel samples per cell size.

.. list-table::
   :header-rows: 1

   * - Cell
     - Samples that read the buffer
     - Worst, samples that read the buffer
     - Worst, all samples
     - Mean, all samples
   * - 16
     - 79,037,921
     - 0.061 texel
     - 0.374 texel
     - 0.008 texel
   * - 32
     - 79,011,829
     - 0.053 texel
     - 0.248 texel
     - 0.007 texel
   * - 64
     - 79,010,331
     - 0.063 texel
     - 0.358 texel
     - 0.008 texel

The samples above 0.25 texel (24,523 with 16-pixel cells and 25,786 with
64-pixel cells) lie at the far panel corners, where w is smallest, and none of
them reads the buffer. Their pixels take the border color whatever their
position. The worst error among samples whose exact position lies inside the
buffer is 0.061, 0.053 and 0.063 texel.

5. Results
==========

The table below gives the outcome of ``make test`` on the top-level runs,
with every checker of ``dv/checkers/`` bound. Run times are wall-clock on a
shared, loaded machine. The rows of the runs of section 2.1 were measured by
``make test TESTS="<runs>"`` with the runs named in the row. The abandonment,
pending line start and ignored last line runs, ``top_p4_first_proof``,
``top_p4_reset`` and the early vsync runs of ``top_p4`` were measured on the
design with three band buffers at PIX_PER_CLK 4. The ignored-line and
waiting-line rows were measured on the design that claims the lowest free
buffer and frees the buffer of an ended band (Interface Specification,
section 8.5). On that design the abandonment runs and every early vsync run
of ``top``, ``top_p4`` and ``top_p1`` passed again, and the times in their
rows are those of the earlier design.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Time
   * - top_smoke
     - pass
     - 129 s
   * - top_first_proof, top_first_proof_s2
     - pass
     - 332 s, 309 s
   * - top_edges
     - pass
     - 110 s
   * - top_multi_frame
     - pass
     - 399 s
   * - top_reset
     - pass (60 and 32 reads outstanding at the two resets, 3 and 1 wait
       cycles on the first reads)
     - 49 s
   * - top_mem_random, top_mem_random_s5
     - pass (182 reads outstanding at most)
     - 159 s, 183 s
   * - top_step_split
     - pass
     - 85 s
   * - top_mesh_swap
     - pass
     - 285 s
   * - top_early_vsync
     - pass
     - 334 s
   * - top_pose_in_latch
     - pass
     - 111 s
   * - top_underflow
     - pass (8 and 10 black lines, 2 bands abandoned per eye)
     - 179 s
   * - top_format_srgb, top_format_10a2, top_format_16f
     - pass
     - 325 s, 288 s, 322 s
   * - top_abandon
     - pass (37 tiles of band 5 held, lines 20 to 27 black on eye 0)
     - 37 s
   * - top_early_vsync_pending
     - pass
     - 59 s
   * - top_ignored_last_line, top_waiting_line_vsync
     - pass (no black line, as the band model gives)
     - 17.1 s, 31.2 s
   * - top_ignored_late_band
     - pass (lines 20 to 22 and 24 to 27 of frame 0 black on eye 0 and bands
       5 and 6 abandoned, as the band model gives)
     - 21.0 s
   * - top_waiting_late_band_vsync
     - pass (lines 60 to 63 of frame 0 black on eye 0, no band abandoned, as
       the band model gives)
     - 20.9 s
   * - top_latch_back_to_back, top_latch_back_to_back_l600,
       top_latch_cold_period
     - pass (no black line, LATCH_LAST on slices 0 to 2 as the latch rule
       gives), measured with ``COVERAGE=0``
     - 120.1 s, 125.0 s, 125.6 s
   * - top_short_last_slice
     - pass, measured with ``COVERAGE=0``
     - 55.6 s
   * - top_mesh_cell_three
     - pass, measured with ``COVERAGE=0``
     - 59.9 s
   * - top_shadow_registers, top_late_latch
     - pass (every write of the shadow run seen where its copy places it,
       LATCH_LAST 31 for the held late latch and unchanged for the two whose
       first beat came 2 cycles before it)
     - 59.6 s, 200.0 s
   * - top_counter_clear, top_p1_counter_clear, top_p4_counter_clear
     - pass, measured with ``COVERAGE=0``
     - 35.7 s, 26.6 s, 32.6 s
   * - top_p1_shadow_registers, top_p1_late_latch
     - pass
     - 29.6 s, 106.0 s
   * - top_p4_shadow_registers, top_p4_late_latch
     - pass
     - 65.1 s, 258.5 s
   * - top_p4_latch_back_to_back, top_p4_latch_back_to_back_l600,
       top_p4_latch_cold_period
     - pass, as the runs of ``top`` of the same names, measured with
       ``COVERAGE=0``
     - 141.0 s, 141.1 s, 139.5 s
   * - top_model_check
     - pass
     - 0.3 s
   * - top_accuracy_c16, top_accuracy_c32, top_accuracy_c64
     - pass, section 4
     - 22 s, 38 s, 33 s
   * - top_p1_smoke, top_p1_first_proof, top_p1_edges,
       top_p1_mem_random, top_p1_step_split, top_p1_step_split_roll,
       top_p1_early_vsync, top_p1_reset
     - pass (STEP_STALLS 0 where the rule splits up to 4,096 pairs per eye)
     - 18 s, 51 s, 15 s, 36 s, 19 s, 19 s, 74 s, 66 s
   * - top_p4_smoke, top_p4_edges
     - pass
     - 24 s, 21 s
   * - top_p4_early_vsync
     - pass
     - 180 s
   * - top_p4_first_proof, top_p4_reset
     - pass
     - 154 s, 159 s
   * - top_p4_mem_random, top_p4_step_split, top_p4_step_split_roll
     - pass (STEP_STALLS 1,664 and 4,096 in top_p4_step_split, 1,030 and
       4,096 with the roll, one per split pair), measured with
       ``COVERAGE=0``
     - 43.9 s, 22.6 s, 22.2 s
   * - top_p4_abandon, top_p4_abandon_b10, top_p4_early_vsync_pending,
       top_p4_early_vsync_midband_s13, top_p4_early_vsync_midband_s16
     - pass
     - 107 s, 120 s, 200 s, 180 s, 170 s
   * - top_p4_ignored_last_line, top_p4_waiting_line_vsync,
       top_p4_ignored_late_band, top_p4_waiting_late_band_vsync
     - pass, as the runs of ``top`` of the same names
     - 27.7 s, 33.4 s, 25.3 s, 26.4 s
   * - top_slow_start_s40, top_slow_start_s41, top_p1_slow_start_s43,
       top_p4_slow_start_s45
     - pass (three latches per frame until the reads return, no black line),
       measured with ``COVERAGE=0``
     - 34.9 s, 31.6 s, 13.6 s, 67.6 s
   * - top_slow_start_abandon_s42, top_p1_slow_start_abandon_s44,
       top_p4_slow_start_abandon_s46
     - pass (lines 0 to 7 black on both eyes in every frame, STEP_STALLS
       equal to the split rule's count of lines 8 to 63), measured with
       ``COVERAGE=0``
     - 26.1 s, 13.5 s, 67.6 s
   * - top_slow_start_one_eye_s51, top_p4_slow_start_one_eye_s52
     - pass (eye 1 black and not counted, eye 0 bit-exact), measured with
       ``COVERAGE=0``
     - 31.8 s, 71.4 s
   * - top_early_vsync_in_homography, top_p4_early_vsync_in_homography
     - pass (3 latches in the cut frame, slice 0 of the new frame on its own
       pose), measured with ``COVERAGE=0``
     - 18.1 s, 35.6 s
   * - top_vsync_alone
     - pass (LINE_PERIOD 400 after line 1, first beat of line 0 7 cycles
       after its pulse in every frame), measured with ``COVERAGE=0``
     - 37.4 s
   * - top_w1c_before_frame_start, top_w1c_at_frame_start,
       top_w1c_after_frame_start
     - pass, measured with ``COVERAGE=0``
     - 28.2 s, 26.4 s, 16.4 s
   * - top_submit_before_frame_start, top_submit_at_frame_start,
       top_mesh_swap_before_frame_start, top_mesh_swap_at_frame_start
     - pass, measured with ``COVERAGE=0``
     - 43.5 s, 43.4 s, 33.8 s, 33.7 s
   * - top_random_split_s21 to s23
     - pass (STEP_STALLS 31, 200 and 469 over both eyes, each frame checked
       exactly), measured with ``COVERAGE=0``
     - 14.7 s, 18.7 s, 19.7 s
   * - top_p4_random_split_s24 to s26
     - pass (675, 1,024 and 973, each frame checked exactly, s24 and s25
       with black lines and no abandonment), measured with ``COVERAGE=0``
     - 33.3 s, 15.6 s, 23.1 s
   * - top_p1_random_split_s27
     - pass (STEP_STALLS 0 where the rule splits 3,650 pairs), measured with
       ``COVERAGE=0``
     - 8.1 s
   * - top_random_config_s1 to s6, top_p1_random_config_s7 to s9,
       top_p4_random_config_s10 to s12, top_p1_random_config_s107 and s136
     - pass (``make test``). The throughput target applies in s2, s5, s6,
       s107 and s136, which send no black line. s4, s8 and
       top_p4_random_split_s24 send 1 to 4 black lines per frame and eye
       outside the target, where the band rules and the counts hold. No
       listed seed meets the target with PIX_PER_CLK 4
     - 6.2 s to 33.9 s
   * - top_spec runs of section 2.7, 8 on top and 3 each on top_p1 and
       top_p4
     - pass, measured with ``COVERAGE=0``
     - Section 2.7

LATCH_MAX is 4,008 cycles on the small panels, with LATCH_LEAD0 at 4,000.
FRAME_BYTES of the first frame equals the unique tile bytes on every run
(overfetch 1.000), because the whole small buffer fits in the cache.
Without the checkers top_smoke takes about 1 s.

6. Features at the Top Level
============================

Every feature of the Interface Specification is listed below with the
top-level runs that exercise it and compare its effect, as read in the run
sources. A run that only passes through a feature is not listed for it. The
section numbers are those of the Interface Specification. Runs named
``feature`` are described in section 6.1, and the error, overflow and
parameter sweep runs appear only in this table. Unit runs are named only
where no top-level run compares the feature.

.. list-table::
   :header-rows: 1

   * - Feature
     - Section
     - Runs
     - Checked
   * - Reset of every register, queue and port
     - 4
     - top_reset on top, top_p1 and top_p4
     - Ports quiet in reset, ID after 3 and 1 wait cycles, CTRL, FRAMES,
       LATCHES and LINES_SENT cleared, frames exact after each reset
   * - Every listed register, queue and the latched pose after a reset in
       mid-traffic
     - 4, 5.1, 8.4
     - top_spec_reset_state on top, top_p1 and top_p4
     - Section 2.7
   * - ``axi_rready`` after reset
     - 4
     - Every run
     - Low for three cycles after ``rst_n`` rises (bench), high from the
       second cycle of the released reset (``bat_top_chk``)
   * - Commands and writes held by the wait states after reset
     - 4, 5.1
     - top_spec_held_commands
     - Each acts once (section 2.7)
   * - Display pulses during reset
     - 4
     - top_feature_reset_pulses
     - FRAMES counts only the vsyncs after reset, LINE_PERIOD zero until two
       line starts follow it, frames exact
   * - Time base from zero after reset
     - 4, 8.4
     - top_late_latch on top, top_p1 and top_p4
     - Slice 0 takes the pose stamped with the time base of its latch cycle
   * - Access rules, strobes, PPROT, unmapped and misaligned addresses
     - 5.1
     - top_gap_apb_rules
     - Section 2
   * - ID and CTRL reset values
     - 5.1, 5.2
     - Every run
     - Read before programming
   * - CTRL.ENABLE (frame-shadowed) and STATUS.ACTIVE
     - 5.2, 8.2, 11
     - top_feature_enable on top and top_p4, random_config
     - No beat, read or latch in a disabled frame, ACTIVE set only by the
       frame start after the write, a frame finished after a disable in it,
       FRAMES counting disabled frames
   * - STATUS queue fields and BUFFER_VALID
     - 5.2
     - top_feature_enable, top_sub_queue, top_pose_drop,
       top_feature_pose_order, random_config
     - Each field after the events that change it
   * - STATUS mesh swap pending and mesh valid
     - 5.2, 8.2
     - top_feature_enable, top_mesh_swap_before_frame_start,
       top_mesh_swap_at_frame_start, top_gap_idle_eye
     - Before and after the frame start that applies the swap, also in a
       disabled frame
   * - IRQ_STATUS, IRQ_ENABLE and ``irq``
     - 5.6, 12
     - top_mem_random, top_gap_frame_lead, top_w1c_before_frame_start,
       top_w1c_at_frame_start, top_w1c_after_frame_start, random_config
     - W1C, a bit kept when its event meets the write, ``irq`` following the
       enabled bits with random enables
   * - TIME_LO and TIME_HI
     - 5.2
     - Every run
     - TIME_HI zero and TIME_LO against the bench's cycle count at
       programming
   * - TIME_LO against the time base zero of section 4
     - 4, 5.2
     - top_spec_time_lo
     - Section 2.7
   * - COUNTER_CLEAR
     - 5.7, 12
     - top_counter_clear on top, top_p1 and top_p4
     - Section 2
   * - ACTIVE_WIDTH
     - 5.2, 7
     - Small panels (128), random_config (16 to 2,880),
       top_feature_mesh_bursts (2,880), perf_w4096_overfetch (4,096)
     - Beats per line, every line exact (exact or black in the perf run)
   * - ACTIVE_HEIGHT of 4 and of the panel
     - 5.2, 8.3
     - top_feature_min_height on top, top_p1 and top_p4, every run
     - One band and one latch per frame, exact
   * - ACTIVE_HEIGHT of 0 and 1 to 3
     - 5.2, 8.3
     - top_gap_no_height, top_feature_short_height_h1 to h3 on top, h2 on
       top_p1, h2 and h3 on top_p4
     - No beat or latch at 0, full framing of 1 to 3 lines and one latch,
       exact frames after
   * - SLICE_LINES and ACTIVE_WIDTH outside their ranges, FIRST_ACTIVE
       past the frame
     - 5.2, 8.7
     - top_feature_range runs on top and top_p4
     - No hang, full framing of the frame, exact frames after, an early
       vsync when no active line starts
   * - FIRST_ACTIVE
     - 5.2, 7
     - random_config, top_late_latch (0), every run (16)
     - No line before the pulse of its display line, exact frames
   * - FRAME_LEAD
     - 5.2, 8.2
     - top_gap_frame_lead, top_counter_clear
     - TIMING_ERRORS at one cycle short and not at an equal lead
   * - SLICE_LINES
     - 5.2, 8.3
     - Every run (8), top_short_last_slice (12), random_config (8 to 128)
     - LATCHES per frame, a pose per slice, exact
   * - LATCH_LEAD, LATCH_LEAD0 and latch cycles
     - 5.2, 8.3
     - top_latch_back_to_back, top_latch_back_to_back_l600,
       top_latch_cold_period on top and top_p4, top_gap_latch_slots,
       top_shadow_registers, top_feature_latch_period on top and top_p4
     - LATCH_LAST equal to the first left-eye beat minus the latch cycle of
       section 8.3 plus one, with the line period held at the frame start
   * - LINE_PERIOD
     - 5.2, 8.1
     - top_vsync_alone, top_late_vsync, top_feature_reset_pulses,
       top_feature_latch_period on top and top_p4
     - Value after a vsync alone, after a late vsync and after reset, the old
       value in the frame-start cycle and the new one five cycles after the
       vsync
   * - PLANE_NX to PLANE_INV_DIST
     - 5.2, 9.5
     - Every warped run, random_config (tilted planes),
       top_shadow_registers
     - Exact pixels, a write within a frame from the next latch
   * - Pose queue depth and drop of the oldest
     - 5.3
     - top_pose_drop
     - Eight entries, POSE_DROPS, the dropped pose never used
   * - Pose selection and 64-bit timestamps
     - 5.3, 8.4
     - top_feature_pose_order, top_pose_in_latch, top_late_latch
     - Newest due entry taken, older entries removed, later ones kept, a
       timestamp of 2^32 not due, a push in the latch cycle
   * - Pose selection by push order, and a full queue at a latch
     - 8.4
     - top_spec_pose_newest, top_spec_pose_full_latch
     - Section 2.7
   * - Stale latch and the identity pose after reset
     - 8.4
     - top_pose_drop, top_gap_latch_slots, top_feature_pose_order
     - STALE_LATCHES, STALE_LATCH, previous or identity pose kept
   * - Submission queue and SUB_DROPS
     - 5.4
     - top_sub_queue, top_gap_apb_rules, top_gap_retire_pop_before
     - Four pending, the oldest dropped and retired
   * - Submission alignment
     - 5.4
     - top_feature_submit_alignment, top_sub_queue
     - PSLVERR and an unchanged queue for each broken rule in each format,
       acceptance on 64-byte and 128-byte steps
   * - Retirement, RETIRE_ID, RETIRE_LOST and CURRENT_ID
     - 5.4, 8.2, 12
     - top_sub_queue, top_gap_retire_pop_before, _same and _after,
       top_submit_before_frame_start, top_submit_at_frame_start,
       top_feature_submit_alignment
     - Retire order, lost IDs, a pop beside the frame-start retirements,
       CURRENT_ID
   * - SUB_WIDTH, SUB_HEIGHT and SUB_PITCH at their largest
     - 5.4, 6.1
     - top_feature_large_buffer on top (RGBA8 and RGBA16F), top_p1, top_p4
       and top_c256
     - Exact pixels at the last tile row and column of an 8,191-texel
       buffer, samples outside on the right and bottom
   * - Render pose
     - 5.4, 9.2, 9.4
     - Every warped run
     - Exact pixels under the pose set
   * - SRC_FX to SRC_CY, EYE_OFS and KMESH
     - 5.5, 9.4, 9.5
     - Every warped run, random_config, top_shadow_registers,
       top_feature_w_range
     - Exact pixels, off-diagonal KMESH and offsets drawn at random, writes
       within a slice from the next latch
   * - Mesh registers and MESH_SWAP
     - 5.5, 8.2, 12
     - top_mesh_swap, top_mesh_swap_before_frame_start,
       top_mesh_swap_at_frame_start, top_shadow_registers,
       top_mesh_cell_three
     - Old mesh until the frame start after the request, a request in the
       frame-start cycle one frame later, MESH_CELL 3 acting as 2
   * - BORDER_COLOR
     - 5.5, 9.12
     - top_edges, top_feature_large_buffer, top_shadow_registers
     - Exact outside samples on all four sides
   * - FADE_GAIN
     - 5.5, 9.10
     - top_edges, top_feature_large_buffer, random_config,
       top_shadow_registers
     - Exact pixels near the near and the far buffer edges
   * - Interrupt events
     - 5.6, 11
     - top_underflow and top_abandon (UNDERFLOW0, UNDERFLOW1, BAND_ABANDON),
       top_mem_random (FILL_ERROR), top_mesh_error (MESH_ERROR),
       top_gap_frame_lead and top_line_overrun (TIMING_ERROR), top_sub_queue
       (SUB_DROP), top_pose_drop (POSE_DROP, STALE_LATCH), top_w1c runs
       (FRAME_START), top_submit_before_frame_start (SUB_RETIRE)
     - Each bit set by its event, ``irq`` following it
   * - Counters
     - 5.7
     - top_counter_clear and the run of each event
     - Every counter but WALK_IDLE, and TAG_STALLS only as zero after a
       clear
   * - Byte snapshots
     - 5.7, 8.2
     - top_gap_byte_boundary_o4 and _o6, top_feature_frame_start_reads,
       top_smoke
     - Beats from three cycles before the previous frame-start cycle to four
       before the new one, seen within 3 cycles (FRAME_BYTES) and 5 to 11
       cycles after the vsync
   * - Eye buffer tiling and texel formats
     - 6.1, 9.13
     - top_smoke, top_first_proof, top_format_srgb, top_format_10a2,
       top_format_16f, top_fill_error_16f, top_feature_large_buffer_16f
     - Exact pixels, the identity warp against the texels, RGBA16F special
       values and both beats of a tile
   * - Mesh layout and mesh reads
     - 6.2, 10
     - Every warped run, top_feature_mesh_reads,
       top_feature_mesh_bursts on top, top_p1 and top_p4
     - Every line of every row once per frame after its frame start, burst
       count of rows of 46 beats, nothing read after a disabling frame start
   * - Video framing and hold
     - 7
     - Every run
     - Section 1.1
   * - Independent stream handshakes
     - 7
     - top_spec_stream_handshakes on top, top_p1 and top_p4
     - Section 2.7
   * - Black lines without a buffer or a mesh
     - 7, 8.2
     - top_gap_latch_slots, top_gap_idle_eye, top_slow_start_one_eye_s51
     - Black lines with full framing, not counted as underflows, no read
   * - Vsync as a line start, line start seen three cycles later
     - 8.1
     - top_vsync_alone, every run
     - First beat of each line at least three cycles after its pulse
   * - Order of the frame-start steps
     - 8.2, 12
     - top_submit_before_frame_start, top_submit_at_frame_start,
       top_mesh_swap_before_frame_start, top_mesh_swap_at_frame_start,
       top_feature_enable, top_feature_frame_start_reads
     - Buffer and mesh taken or left pending by the cycle of the request
   * - A submission to a full queue in the frame-start cycle
     - 5.4, 12
     - top_spec_same_base on top, top_p1 and top_p4
     - No drop, pending for the next frame (section 2.7)
   * - Latch rules, homography time and slice hold
     - 8.3
     - top_latch_back_to_back, top_slow_start runs, top_late_latch,
       top_early_vsync_in_homography, top_gap_vsync_homography runs
     - Section 2
   * - Four LATCH_LAST measurement places
     - 8.3
     - top_gap_latch_slots
     - Slices 0 to 3 measured, 4 to 7 not
   * - LATCH_LAST across a line of the previous frame sent after a frame
       start
     - 8.3, 8.7
     - top_latch_old_line and top_latch_two_frames runs on top, top_p1 and
       top_p4, latch_stall runs, every run (``bat_top_chk``,
       ``bat_rob_chk``)
     - Slice 0 measured after the old line's first beat, every decided
       read against the measurement model, and only first beats of lines of
       the current frame reported (sections 2.8 and 2.9)
   * - Bands, underflow and abandonment
     - 8.5
     - top_underflow, top_abandon, top_p4_abandon, top_p4_abandon_b10,
       top_slow_start_abandon runs, random_config
     - Section 2
   * - Line start during a line
     - 8.6
     - top_line_overrun, top_ignored_last_line, top_ignored_late_band,
       top_early_vsync_pending on top and top_p4
     - Section 2
   * - Early and late vsync
     - 8.7
     - top_early_vsync on top, top_p1 and top_p4, top_early_vsync_midband
       runs, top_waiting_line_vsync, top_waiting_late_band_vsync,
       top_late_vsync
     - Section 2
   * - Throughput and overfetch targets
     - 8.8
     - perf runs
     - Measured Results
   * - Homography arithmetic
     - 9.2 to 9.5
     - Every warped run, random_config, top_model_check
     - Exact pixels, identity homography against double precision
   * - Corner directions and cell sizes
     - 9.6
     - top_first_proof (16), top_multi_frame and top_mesh_swap (32),
       top_mesh_cell_three and top_feature_mesh_reads (64)
     - Exact pixels
   * - Corner projection, validity and reciprocal
     - 9.7, 9.8
     - Every warped run, top_feature_w_range on top, top_p1, top_p4 and
       top_c256, top_model_check
     - Corners with w below 1/16 and above 16 invalid, every shift from 0
       to 7, reciprocal against double precision
   * - Pixel coordinates and filter
     - 9.9, 9.12
     - Every run
     - Exact pixels, the identity warp against the texels (top_smoke)
   * - Footprint, pair split and STEP_STALLS
     - 9.11
     - top_edges, top_step_split and top_step_split_roll on top, top_p1 and
       top_p4, random_split runs
     - Section 2 and section 3
   * - Geometric accuracy
     - 9.14
     - top_accuracy_c16, c32 and c64
     - Section 4, on the model alone
   * - Read address fields, alignment and 4 KB
     - 10
     - Every run
     - Bench and ``bat_top_chk``
   * - Reads in flight
     - 10
     - Every run, top_tag_miss_window on top, top_p1 and top_p4
     - Never more than OUTSTANDING (``a_in_flight_limit``), exactly 512
       reached
   * - Read order by ID, interleaving and reordering
     - 10, 12
     - top_mem_random, top_mem_random_s5, top_tag_miss_window
     - Exact pixels with data of different IDs interleaved and reordered
   * - No tile read twice while cached, texel bursts
     - 10
     - top_tag_same_set on top, top_p1, top_p4 and top_c256, every run
     - Overfetch exactly 1.000, FRAME_BYTES of frame 0 at least the unique
       tile bytes
   * - Cache cleared by a new buffer at the addresses in use
     - 8.2, 10
     - top_spec_same_base on top, top_p1 and top_p4
     - New texels and a new format read in full (section 2.7)
   * - Texel fill errors
     - 10, 11
     - top_mem_random, top_mem_random_s5, top_fill_error_16f
     - Border on the failed line, FILL_ERRORS, FIRST_ERR_ADDR, and frame 1
       exact, so the failed line is not hit again
   * - EXOKAY responses, and the first fill error kept until a clear
     - 3, 5.7, 10
     - top_spec_error_responses
     - Section 2.7
   * - Mesh errors
     - 10, 11
     - top_mesh_error
     - Four vertices invalid for the frame, MESH_ERRORS, MESH_ERROR
   * - Cache replacement order
     - 10.1
     - tag_small_stamp_wrap and tag_small_stamp_tie (unit),
       top_tag_churn, top_tag_band_reuse
     - Victim order at the unit, exact pixels and reads again on top_c256

6.1 Runs of Single Features
---------------------------

The runs below are in ``dv/top/bat_feature_tests.cpp``. They use the panel
of top_first_proof unless stated, and take every expected value from the
reference model or from the rule of the Interface Specification computed in
the run. Every test of the file was shown to fail on ``top`` when one of
its expected values was made wrong in a copy of the source. The times were
measured by ``make COVERAGE=0 test TESTS=<runs>`` on a loaded machine.

.. list-table::
   :header-rows: 1

   * - Runs
     - Builds and seeds
     - Stimulus
     - Checks
     - Time
   * - top_feature_min_height
     - top 61, top_p1 65, top_p4 66
     - ACTIVE_HEIGHT 4 over 3 frames, so each frame has one band and one
       slice shorter than SLICE_LINES
     - Every pixel exact, LATCHES 3, LINES_SENT 12, counters of section 3
     - 6.2, 4.0 and 11.7 s
   * - top_feature_short_height_h1, _h2, _h3
     - top 62, 61 and 62, h2 on top_p1 67 and top_p4 68, h3 on top_p4 74
     - ACTIVE_HEIGHT 1, 2 or 3 in frame 0, back to 64 in frames 1 and 2
     - Frame 0 carries exactly that many lines with full framing and one
       latch, LINES_SENT counts them, frames 1 and 2 exact with no further
       underflow, no timing error
     - 15.2 to 17.1 s, 12.8 s, 40.2 and 40.4 s
   * - top_feature_enable
     - top 61, top_p4 73
     - CTRL cleared before the first vsync and set in frame 0, cleared again
       in frame 2
     - STATUS before and after each frame start, no beat, read or latch in
       frames 0 and 3, frames 1 and 2 exact, FRAMES 5, CURRENT_ID
     - 31.3 and 40.8 s
   * - top_feature_pose_order
     - top 61
     - Poses A and C due, B and D with timestamp 2^32, pushed in the order A,
       B, C, D before the first vsync
     - Slice 0 takes C and leaves D queued, the later slices stale, frame
       exact with C, and poses A and D change the model's pixels
     - 7.1 s
   * - top_feature_mesh_reads
     - top 61
     - 16-pixel cells on eye 0 and 64-pixel cells on eye 1 over 2 frames
     - Every 64-byte line of every mesh row read once per frame after its
       frame start, no beat before the first frame start or after the
       disabling one
     - 12.0 s
   * - top_feature_reset_pulses
     - top 63
     - The display runs two frames with ``rst_n`` low, which rises in the
       middle of a line
     - FRAMES 0 and LINE_PERIOD 0 after reset, LINE_PERIOD 0 after one line
       start and 400 after two, 2 frames exact, FRAMES equal to the vsyncs
       after reset
     - 67.4 s
   * - top_feature_large_buffer, top_feature_large_buffer_16f
     - top 63 (RGBA8 UNORM and RGBA16F), top_p1 71, top_p4 72, top_c256 81
     - Identity mesh on an 8,191 x 8,191 buffer centred near its bottom-right
       corner, edge fade on eye 0, half-texel samples on eye 1, random texels
       in the corner tiles
     - 2 frames exact, the last tile read, samples inside and outside on the
       right and bottom
     - 12.0, 10.9, 6.8, 28.7 and 8.3 s
   * - top_feature_w_range
     - top 63, top_p1 69, top_p4 70, top_c256 82
     - Identity mesh with KMESH row 2 giving w = 6.02 + 10.98 tx + ty, so 35
       block corners lie at or below w = 1/16 and 17 at or above 16
     - 2 frames exact, every reciprocal shift from 0 to 7 among the valid
       corners, valid and invalid samples in the model
     - 19.3, 11.6, 18.7 and 8.0 s
   * - top_feature_submit_alignment
     - top 64
     - Eight submissions that break one alignment rule each in all four
       formats, two aligned on the smallest steps, and the first buffer
       again. In frame 0 one more aligned submission and the first buffer
       again
     - PSLVERR and an unchanged queue for each broken rule, the others
       accepted, 2 frames exact on the last submission of each, RETIRE_ID
       order with frame 1 retiring the older pending entry before the
       buffer in use
     - 8.4 s
   * - top_feature_range_slice0, _slice4, _slice13, _slice255, _width120,
       _first1000
     - top 91, and slice0, slice13, width120 and first1000 on top_p4 92
     - Frame 0 with SLICE_LINES 0, 4, 13 or 255, ACTIVE_WIDTH 120, or
       FIRST_ACTIVE 1,000 on an 84-line frame, the panel value written back
       in frame 0, one pose for every latch
     - Frame 0 sends every line with full framing at its width, or nothing
       with FIRST_ACTIVE 1,000, where the next vsync counts one timing error
       and one restart. Frames 1 and 2 exact, LATCHES of 8 per frame after
       frame 0, no later underflow. At ACTIVE_WIDTH 120 the reorder buffer's
       checker leaves the band's pixels unchecked, because the output at a
       width outside its range is undefined
     - 18.3 to 36.5 s
   * - top_feature_mesh_bursts
     - top 75, top_p1 76, top_p4 76
     - 2,880 x 8 panel whose samples all lie right of the buffer, so every
       read is a mesh read, 16-pixel cells on eye 0 and 32-pixel cells on
       eye 1
     - No texel beat, each row's beats once per frame, at least the bursts
       that rows of 46 and 23 beats need in bursts of at most 16 beats
       within 4 KB (22 over 2 frames, and 22 seen), MESH_BYTES
     - 22.2, 27.7 and 25.5 s
   * - top_feature_frame_start_reads
     - top 75
     - FRAME_START cleared 40 cycles before the vsyncs of frames 1 and 2
     - FRAMES, FRAME_START, MESH_BYTES and FRAME_BYTES of eye 1 read with
       their access phase 5, 7, 9 and 11 cycles after the vsync, the byte
       counts equal to the beats of the window of section 5.7
     - 15.4 s
   * - top_feature_latch_period
     - top 93, top_p4 94
     - No buffer, the line before the first vsync and every later line 450
       cycles long instead of 400, leads of 2,400
     - LINE_PERIOD 400 in the frame-start cycle and 450 five cycles after
       the vsync, LATCH_LAST of all 16 slices from the latch cycles of
       section 8.3 with 400 in frame 0 and 450 in frame 1, LATCHES 16, no
       read
     - 14.7 and 20.9 s

The runs of ACTIVE_HEIGHT 1 to 3 see every line of frame 0 black and
counted in UNDERFLOW_LINES on both eyes. The Interface Specification gives
undefined output there and does not say whether those lines count, so the
runs print the count and require only that no later frame adds to it.

6.2 Not Covered Yet
-------------------

The features below have no top-level run that compares them in full, for the
reasons given.

.. list-table::
   :header-rows: 1

   * - Feature
     - Section
     - Reason
   * - TIME_HI captured by a TIME_LO read with a nonzero high word
     - 5.2
     - Needs 2^32 cycles, 5 to 12 days at the 4,300 to 10,100 cycles per
       second of the port runs below, so every run reads TIME_HI as zero
   * - Counter saturation
     - 5.7
     - No counter advances by more than two in a cycle, so saturation needs
       at least 2^31 cycles, over two days
   * - HI half of FRAME_BYTES
     - 5.7
     - Needs 2^26 beats of one eye in one frame, at least 67,108,864 cycles.
       A frame that reads each tile once reads at most 512 MB for an eye
       (an 8,191 x 8,191 RGBA16F buffer), so only a frame that reads its
       tiles again many times can reach it
   * - HI half of MESH_BYTES
     - 5.7
     - The meshes of both eyes for a 4,096 x 4,096 window with 16-pixel
       cells hold about 2.1 MB, so the HI half is zero in every frame within
       the stated ranges
   * - Exact values of TAG_STALLS and WALK_IDLE
     - 5.7
     - Both count internal events. top_port_counter_bounds checks the bounds
       that follow from their definitions, and top_counter_clear checks
       TAG_STALLS after a clear
   * - Mesh reads ahead of texel reads
     - 10
     - The ports do not show whether a mesh read waits. The priority at
       the read arbiter is asserted by a_mesh_first of the read port's
       checker in every run, and a burst offered in the cycle after a taken
       one by a_req_back_to_back of the mesh checker and by the mesh unit
       runs. top_port_read_mesh_first fails, because its window begins with
       two texel reads held in the read address queue and eye 0 starts the
       mesh fetch of frame 1 only when its walker has flushed frame 0
       (Belfort-ATW, section 6)
   * - The eyes taking turns, and no delay of a read by a returning beat,
       outside the reads that wait at the end of a blocked read port
     - 10
     - The ports do not show which reads wait at other times
   * - OUTSTANDING reached on top_os64 and top_os256
     - 10
     - Their runs only show that the limit is never passed
   * - Victim order at the top level
     - 10.1
     - Checked by the tag unit runs of section 2.2 only
   * - More than four latches waiting for their first pixel while an eye
       renders
     - 8.3
     - The slice hold leaves at most three such latches, so only
       top_gap_latch_slots, without a buffer, has more than four
   * - LINE_PERIOD in the second to fourth cycle after its pulse
     - 8.1
     - Read only in the cycle after the pulse and five cycles after it
   * - A lookup within the CACHE_LINES / 32 cycles of the tag clear after
       reset
     - 4
     - No run starts a frame that early. The frame registers take over 100
       cycles of APB writes, and the first lookup of a frame also waits for
       its latch, the 104 cycles of the homography and a mesh read
   * - One stream held for longer than a line while the other runs
     - 7
     - The display model holds both streams together, so
       top_spec_stream_handshakes sees leads of 13 to 25 beats only

In every run the display model fails ``tuser`` or ``tlast`` high while
``tvalid`` is low, and a first beat of a line offered before the cycle after
its line-start pulse. The memory model records every accepted read with its
cycle, address, ID and length, and fails a burst of more than 16 beats.

The port runs below look at the reads that wait at the end of a blocked
read port, on the panel of top_first_proof with a 200-cycle latency. For one
latency after the block no read can depend on the data of a read issued
after it, so the reads of that window are the ones that waited, and any that
the returning beats of earlier reads release. A released read can make a
check below fail wrongly, but never pass wrongly. top_port_read_turns holds
ARREADY low for 5 line periods from the 32nd texel read of frame 0, while
the walkers offer bands 0 and 1, and returns the 32 reads in flight from the
last cycle of the block on. Later in that window the misses
can reach the port at the rate the tag units find them, which the ports do
not show, so only the reads up to the cycle after the last returning beat
are compared. top_port_read_mesh_first holds ARREADY low from active line 48
of frame 0 until 4 line periods after the vsync of frame 1, so both eyes
hold misses of the last bands of frame 0. Eye 1's mesh reads of frame 1 wait
through the block, and eye 0 offers its own only when its walker has
flushed frame 0, after the block.

top_port_read_mesh_order keeps that stimulus and compares only what the
ports show of the priority. The ports do not show when a mesh read starts to
wait, so two facts stand in for it. The mesh streamer offers each burst
whose row its ring can take in the cycle after the previous burst is taken
(Belfort-ATW Microarchitecture, section 8.4), and a row beyond the ring's
four needs a beat that has returned. The mesh reads of an eye issued after a
frame start and before the first of them returns a beat therefore form a
group in which a mesh read waits from the first read's issue to the last
one's. WALK_IDLE of an eye grows in a frame only once its walker has started
the frame, in the cycle after the eye's mesh fetch starts, and the counting
of the previous frame ends in the cycle after the frame start (Interface
Specification, section 5.7, and Belfort-ATW Microarchitecture, section 3).
An eye whose count grows between 64 cycles and 2 line periods after the
vsync of frame 1 therefore started its mesh fetch at least 2 line periods
before the block ended, and its first mesh read waited at the end of the
block unless the streamer took longer than that to offer it. Its first mesh
read after the block may follow only the two texel reads that the read
address queue held from before the mesh read was offered, the first of them
on the AR channel, which AXI does not allow to be withdrawn. The count is
also read throughout the window for an eye that started later, and the texel
reads after its growth are reported but not compared, because no document
bounds the cycles from a fetch start to the first offered read.

The table below gives the runs, with their times from ``make test
COVERAGE=0``, two at a time for the first seven runs and one at a time for
top_port_read_mesh_order.

.. list-table::
   :header-rows: 1

   * - Run
     - Builds
     - Checks
     - Time
   * - top_port_read_turns
     - top, top_p1, top_p4 (seed 95)
     - A read in every cycle from the end of the block to the cycle after
       the last returning beat, while later reads of the window show that
       reads wait. At least four reads with an R beat taken in the same
       cycle. Two texel reads of one eye never follow each other while the
       other eye has a later one. Both frames exact
     - 10.4, 7.5 and 17.1 s
   * - top_port_read_mesh_first
     - top (seed 95)
     - No mesh read of the window follows a texel read, apart from the read
       that waited through the block. A known issue (Belfort-ATW, section 6)
     - 14.7 s
   * - top_port_read_mesh_order
     - top, top_p1, top_p4 (seed 95)
     - No texel read between the first and the last read of an eye's mesh
       group in frames 1 and 2, and at least two reads in each group of
       frame 1. At least one eye whose WALK_IDLE grows between 64 cycles and
       2 line periods after the vsync of frame 1, and no more than two texel
       reads after the block ahead of the first mesh read of each such eye.
       Frames 1 and 2 exact. top_p1 is a known issue, because neither
       walker starts frame 1 in the block at PIX_PER_CLK 1
     - 22.3, 18.8 and 43.0 s
   * - top_port_counter_bounds
     - top, top_p1, top_p4 (seed 96)
     - 2,880 x 8 window with eye 0's texel reads held for 10 line periods
       after the vsync of frame 0, and eye 1's mesh reads for 5 after that
       of frame 1, COUNTER_CLEAR 200 cycles before the first vsync. Both
       counters of each eye at most the cycles since the clear. WALK_IDLE of
       eye 1 at least the cycles from the vsync to its first mesh beat, less
       16. TAG_STALLS of eye 0 at least the hold, less one line period to the
       slice 0 latch, the latency and the 4 line periods in which a band's
       pairs must be offered. Neither counter changes over a disabled frame,
       and both frames are exact
     - 24.2, 27.0 and 28.4 s

The holds of top_port_counter_bounds are kept in different frames, because
eye 0's walker also idles while eye 1 waits for its mesh.

7. Cover Points
===============

The events below are the places where two requests meet on one resource,
or where a stimulus sits exactly on a boundary. Each is a named
``cover property`` in a cover module of ``dv/checkers/`` that is bound like
the checkers and built into every test holding its unit. ``make coverage``
reads the hit counts from the merged coverage data, sums them over instances
and runs, and fails on a point that was never hit unless
``dv/coverage_known.list`` gives it with a reason.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``bat_tag_bank_cov.c_fill_lookup_one_set``
     - A fill arrives while a lookup of the same set is in stage 1
   * - ``bat_tag_bank_cov.c_fill_alloc_one_set``
     - A fill arrives in the cycle a miss allocates a line of the same set
   * - ``bat_tag_bank_cov.c_fill_hit_one_line``
     - A lookup takes a reference on a pending line in the cycle of its fill
   * - ``bat_tag_bank_cov.c_release_hit_one_line``
     - A lookup hits a line in the cycle a release of it reaches the bank
   * - ``bat_tag_bank_cov.c_release_then_alloc_one_line``
     - A miss allocates a line three cycles after a release of it reached the
       bank, the earliest allocation of a released line
   * - ``bat_tag_bank_cov.c_lag_wait``, ``c_lag_wait_then_done``
     - Stage 1 waits only because a release has not reached its view of the
       counts, and completes in the next cycle
   * - ``bat_tag_bank_cov.c_use_forward_take``
     - A lookup takes references with the use word forwarded from the lookup
       before it in the same set
   * - ``bat_tag_bank_cov.c_release_forward``
     - Two release pipeline writes to one set in consecutive cycles
   * - ``bat_tag_bank_cov.c_view_forward_issue``,
       ``c_view_forward_reread``
     - Stage 1 takes the release word that R1 wrote in the issue cycle or in
       a cycle that read its set again
   * - ``bat_tag_bank_cov.c_view_write_first_cycle``,
       ``c_view_write_waiting``
     - R1 writes the set of stage 1 in the cycle after its issue or in a
       cycle that reads its set again
   * - ``bat_tag_bank_cov.c_alloc_after_view_write``
     - A waiting miss allocates in the cycle after R1 wrote its set
   * - ``bat_tag_bank_cov.c_reread_take``,
       ``c_reread_take_same_set_head``
     - A waiting lookup completes on a re-read of its set, and does so with
       the next lookup of its set at the job queue head
   * - ``bat_tag_bank_cov.c_release_in_wait_clock``
     - R1 writes the set of a lookup in the cycle it first waits, and the
       lookup completes two cycles later
   * - ``bat_tag_bank_cov.c_reread_forward_alloc``
     - A release word forwarded to a re-read frees the way that a waiting
       miss allocates
   * - ``bat_tag_bank_cov.c_wait_beside_row_write``
     - A lookup waits while the row of its set is written to the tag RAM
   * - ``bat_tag_bank_cov.c_reread_no_job``
     - A waiting lookup's set is read again with the job queue empty
   * - ``bat_tag_bank_cov.c_result_credit_hold``
     - A lookup that stage 1 could take is held for a result place
   * - ``bat_tag_bank_cov.c_release_head_two_sets``
     - A request's releases to one bank span two or more sets
   * - ``bat_tag_bank_cov.c_release_queue_full``
     - A bank's release queue has no room and holds the request queue
   * - ``bat_tag_bank_cov.c_error_fill_refs_waiting``
     - An error fill reaches a line that holds references of waiting requests
   * - ``bat_tag_bank_cov.c_error_fill_hit_one_line``
     - A lookup hits a pending line in the cycle its error fill arrives
   * - ``bat_tag_map_cov.c_step_over_two_texels``
     - The two pixels of a pair are more than two texels apart in u or v
   * - ``bat_tag_map_cov.c_pair_split``
     - A pair is split into two requests
   * - ``bat_tag_map_cov.c_u_on_tile_edge``, ``c_v_on_tile_edge``
     - A sample lies exactly on a tile edge (texel index a multiple of 4,
       zero fraction)
   * - ``bat_tag_map_cov.c_u_across_tiles``, ``c_v_across_tiles``
     - A bilinear footprint spans two tiles
   * - ``bat_tag_map_cov.c_left_edge``, ``c_right_edge``, ``c_top_edge``,
       ``c_bottom_edge``
     - A footprint straddles the first or last texel row or column, half
       inside the buffer
   * - ``bat_tag_map_cov.c_outside_buffer``
     - A footprint lies wholly outside the buffer
   * - ``bat_pose_queue_cov.c_push_in_latch``
     - A pose is written in the cycle of a slice latch
   * - ``bat_pose_queue_cov.c_push_in_latch_full``
     - As above, with eight poses in the queue
   * - ``bat_pose_queue_cov.c_push_in_latch_drop``
     - As above, and the latch frees no entry, so the oldest pose is dropped
   * - ``bat_regs_cov.c_mesh_swap_mid_frame``
     - A mesh swap is requested while a mesh is in use in an enabled frame
   * - ``bat_regs_cov.c_mesh_swap_at_frame_start``
     - A mesh swap is requested in the frame-start cycle
   * - ``bat_walk_cov.c_early_vsync_walking``
     - An early vsync arrives while the walker sends pairs of a band
   * - ``bat_walk_cov.c_abandon_walking``
     - A band abandonment arrives while the walker sends pairs
   * - ``bat_walk_cov.c_frame_waits_for_writes``
     - A pending frame has flushed and waits for band ends of its parity
       still in flight
   * - ``bat_walk_chk.c_abandon_while_waiting``
     - A band abandonment arrives while a pending frame waits to begin
   * - ``bat_walk_chk.c_abandon_as_frame_begins``
     - A band abandonment arrives in the cycle in which a rendered frame
       begins
   * - ``bat_rob_cov.c_early_vsync_mid_band``
     - An early vsync arrives after a line that is not the last of its band
   * - ``bat_rob_cov.c_early_vsync_mid_line``
     - An early vsync arrives while a line of a band is being sent
   * - ``bat_rob_cov.c_early_vsync_line_pending``
     - An early vsync arrives with a line start queued
   * - ``bat_rob_cov.c_early_vsync_at_take``
     - An early vsync arrives in the cycle in which the queued line start is
       due, the first cycle with no beat of the line before it left
   * - ``bat_rob_cov.c_early_vsync_beats_left``
     - An early vsync arrives while a line start is queued and beats of the
       line before it are still in the output stage
   * - ``bat_rob_cov.c_start_ignored_beats_left``
     - A line start is ignored while beats of the line before it are still
       in the output stage
   * - ``bat_rob_cov.c_ignored_last_abandon``
     - An ignored start of a band's last line abandons the band, which is
       still incomplete
   * - ``bat_rob_cov.c_ended_buffer_freed``
     - The buffer of an ended band is freed once no line reads it
   * - ``bat_rob_cov.c_old_first_beat_after_vsync``
     - The first beat of a line of the old frame is taken after the
       frame-start cycle of a vsync that is not early
   * - ``bat_rob_cov.c_old_first_beat_after_early_vsync``
     - As above, after an early vsync
   * - ``bat_rob_cov.c_first_beat_at_frame_start``
     - A first beat is taken in the frame-start cycle
   * - ``bat_rob_cov.c_waiting_line_two_starts``,
       ``c_sent_line_two_starts``
     - A frame start meets a waiting line or a line being sent that an
       earlier frame start has already made old
   * - ``bat_rob_cov.c_buffer_kept_two_starts``
     - A frame start leaves held a buffer that is already old
   * - ``bat_rob_cov.c_claim_band_of_kept_buffer``
     - A band is claimed whose number and frame parity a kept old buffer
       still holds
   * - ``bat_unpack_cov.c_half_negative``, ``c_half_infinite``,
       ``c_half_not_a_number``
     - An RGBA16F fill beat holds a negative value, an infinity or a NaN
   * - ``bat_unpack_cov.c_half_shifted_down``, ``c_half_scaled_up``,
       ``c_half_saturated``
     - An RGBA16F fill beat holds a value with exponent 8 or less, 9 to 14,
       or 15 to 30
   * - ``bat_vxform_chk.c_take_hbuf_invalid``
     - A corner request is taken while its homography buffer is invalid
   * - ``bat_top_chk.c_old_line_first_beat``
     - The left-eye first beat of a line of the old frame is taken in or
       after the cycle of a frame start that is not early
   * - ``bat_top_chk.c_waiting_old_line_first_beat``
     - As above, for a line that was still waiting at that frame start
   * - ``bat_top_chk.c_old_line_first_beat_early_vsync``
     - The left-eye first beat of a line of the old frame is taken in or
       after the frame-start cycle of an early vsync

The run ``top_early_vsync_pending`` hits ``c_early_vsync_line_pending`` once
on each eye (``make test TESTS=top_early_vsync_pending``, data file read
alone).

The vertex transform runs ``vxform_s1`` to ``vxform_s3`` hit
``c_take_hbuf_invalid`` 41 times each. Their bench clears the valid flag of
every homography buffer, as a frame start does, while both eyes keep
sending requests for 40 cycles, and checks that each of these requests
returns at the fixed latency and in order with the corner of the matrix
still held. The walkers do the same after a frame start, because their
queued requests still go out and the results are dropped on return. The
count was reported by ``make coverage`` on the data of the three runs alone.
