.. =============================================================================
.. design_review.rst: faults found in the plan and their coverage
.. =============================================================================

===========================
Belfort-ATW Design Review
===========================

1. Findings
===========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan (rows R), and a second time later from the same
material (rows S1 to S4). Row S5 was found while the units were integrated,
and rows P1 and P2 are counterexamples of the tag pipeline model described in
the protocol model document. Rows T1 to T6 come from a review of the tag
bank's replacement order and one-port tag RAM before they were built. Each
row is a failing case worked through the plan, with its fix and the test or
run that covers it. The runs are named as
in ``dv/tests.list``. A run that fails is listed in the README's known
issues.

Rows Q1 to Q3 and C3 to C5 come from a review of the memory organisation
of the one-port FIFOs, band store, mesh ring and read tracker, and rows X1 to
X5 from the same review of the texel store's sub-banks and write queue, made
from the specification, the microarchitecture and a short proposal before
that RTL was written.

Rows F1 to F7 come from a review of the pixel-rate change (two pair lanes
with four pixels per clock, one pixel with one), made from the specification
and the microarchitecture before its RTL was written.

Rows B1 to B5 come from a review of the third band buffer at four pixels per
clock, made from the specification before its RTL was written, and rows B6
to B9 from the same reviewer's reading of that RTL. Rows B10 to B15 come from
a review of the band-buffer free and claim rule, made from the specification
and the microarchitecture before its RTL was final, and row B16 was found by
the reorder buffer's unit test of that rule. Rows B17 to B19 come from a
review of that RTL with a directed scratch bench.

Rows L1 to L8 come from a review of the tag bank's line state in RAM, made
from the specification and the microarchitecture before its RTL was
finished, and rows K1 to K6 from a review of that RTL. Row H1 was a known
issue of the homography's buffer rule at the frame start, and row B25 one
of the frame parity that tags a band's work. Rows B26 and B27 come from a
review of the fix of row B25.

Rows G1 to G12 come from a review of the tag pipeline's timing change, made
from the plan and the microarchitecture before its RTL was written. The plan
split stage 1 into a compare and a decide stage, registered the allocation
ahead of the miss numbering, made the window test one cycle ahead and chose
the tag RAM port from registers. The split was not built, because the other
changes alone gave the tag bank 499.6 ps of slack (Synthesis Timing, section
7.3), so rows G1, G2, G4, G8, G9 and G10 concern the split only and have no
test.

Rows W1 to W17 come from a review of the removal of the tag bank's stage 1
copies of its RAM words, made from a short plan and the bank's RTL before
the change was written, with a timing emulation of the plan on a copy of the
bank. The plan reads a waiting lookup's set again in every cycle, writes the
row buffer in the cycle after every allocation and keeps a result place at
issue (Belfort-ATW Microarchitecture, sections 4.2 and 4.4). Rows with
severity none are cases worked through without a fault. The cover counts
in these rows were measured by ``make test COVERAGE=1`` of every tag unit
run of ``dv/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A lane run was closed only by the next lookup in that lane. At the end
       of a frame that lookup never comes, so the last references leak until
       a set hangs or the last band goes black.
     - critical
     - The mapper looks one pair ahead and puts the release in the run's last
       request, and every run closes on the last pair of a band.
     - tag_band_reuse, tag_small_band_reuse, top_multi_frame; idle reference check a_idle_counts_zero in bat_tag_chk
   * - R2
     - Misses numbered at AR issue. A miss that loses arbitration gets a
       number after a request that depends on it, so the frontier passes the
       request before its line is filled.
     - critical
     - Misses are numbered when their way is allocated and the number travels
       through the tracker.
     - tag_miss_stall, tag_small_miss_stall, axi_rd_os512_s1; filled-line check a_request_lines_filled in bat_tag_chk
   * - R3
     - Tag, count and valid state kept in RAM survives reset, so stuck
       references hang a set and old data can hit.
     - critical
     - Line state is held in reset flops. The counts and stamps later moved
       to RAM, which the bank clears after reset (row L6), and the valid and
       pending flags stay in reset flops.
     - tag_reset, tag_small_reset, walk_reset, mesh_reset, top_reset
   * - R4
     - A pair step of 3 texels or more puts two tiles into one lane of one
       request, so one pixel reads the other's slot.
     - critical
     - A pair spanning more than 4 texels in any channel is split into two
       single-pixel requests and counted as a step stall.
     - tag_steps, tag_small_steps, top_step_split
   * - R5
     - Transforming at cell corners and interpolating divided coordinates
       across 64-pixel cells gives 0.4 to 1.0 texel of error at 15 degrees.
     - critical
     - Mesh directions are interpolated to each 16x4 block corner and
       projected there.
     - top_accuracy_c16, top_accuracy_c32, top_accuracy_c64
   * - R6
     - Corner transforms fetched on demand leave the walker idle for most of
       each block, about 59% of peak against 84.7% needed.
     - critical
     - The corner path runs at least two blocks ahead through a FIFO and
       reuses the shared block edge.
     - walk_throughput_c16, walk_throughput_c64, walk_throughput_shared; WALK_IDLE in perf_throughput
   * - R7
     - Chromatic aberration widens the carried tile rows, and a 2,048-line
       cache gives about 1.86x overfetch at a 2-texel spread.
     - critical
     - The default cache is larger (see S3).
     - perf_overfetch_s0, perf_overfetch_s2
   * - R8
     - At 4,096 pixels a tile row is 1,229 lines, and parity banking puts a
       tile row into only two banks.
     - major
     - Banks by tile class (tile x + 2 tile y) mod 4 and a larger default
       cache.
     - perf_w4096_overfetch (a 4,096-pixel window on a MAX_WIDTH 4,096
       build)
   * - R9
     - A 15-degree pitch concentrates up to 1.6 times the average source area
       into the top or bottom bands, above what 256 reads carry at 450 to 600
       cycles.
     - major
     - OUTSTANDING defaults to 512, and the target is stated for the 32-bit
       formats.
     - perf_throughput, perf_throughput_pitch
   * - R10
     - A cold first band needs about 4,100 reads for both eyes, about 9,600
       cycles at 256 in flight, against 9,200 cycles of lead.
     - major
     - Slice 0 has its own longer lead, and 512 reads in flight.
     - perf_latch, with a new buffer every frame
   * - R11
     - A band abandoned at its last line leaves the next band one line from
       its deadline, so the rest of the frame goes black.
     - major
     - The late band and the next one are abandoned together, and the walker
       restarts two bands on with the freed buffer.
     - rob_s1, walk_abandon, tag_abandon, top_underflow
   * - R12
     - An early vsync leaves both band buffers unsent and never freed, so every
       later frame is black.
     - critical
     - An early vsync finishes the current line, drains, frees both buffers
       and restarts band numbering.
     - rob_s2, walk_early_vsync, top_early_vsync,
       top_early_vsync_midband_s13, top_early_vsync_midband_s16
   * - R13
     - With a short back porch slice 0 latches before vsync, and the mesh ring
       prefetches old rows across a swap.
     - major
     - FRAME_LEAD is checked and counted, and mesh rows are fetched only after
       their frame start.
     - seq_directed (short back porch), top_mesh_swap
   * - R14
     - An RGBA16F line with OKAY on one beat and SLVERR on the other was half
       data and half border.
     - minor
     - An error on any beat makes the whole line border.
     - axi_rd_os512_s1 and axi_rd_os512_s2, errors on each beat of a two-beat line
   * - R15
     - An RGBA16F tile at a 64-byte aligned base crosses 4 KB.
     - minor
     - RGBA16F base and pitch are aligned to 128 bytes, and a misaligned
       submission is refused with PSLVERR.
     - regs_directed
   * - R16
     - A pose push to a full queue in the latch cycle had no defined order.
     - minor
     - The latch acts first and the push uses the freed space.
     - regs_directed, top_pose_in_latch
   * - S1
     - A stop in the middle of a band (early vsync or abandonment) never
       produces the band's last pair, so up to twelve references stay set and
       repeated stops pin every way of a set.
     - critical
     - Every mid-band stop sends one empty pair marked last of band, which
       closes every open run.
     - tag_abandon, tag_small_abandon, walk_abandon, walk_early_vsync
   * - S2
     - Buffers A and B submitted in one frame: B is taken, A stays pending and
       is taken at the next vsync, so the display steps back a frame.
     - major
     - A frame start that takes a buffer retires every older pending entry and
       reports each ID in the retire FIFO.
     - regs_directed
   * - S3
     - A red-to-blue spread of 8 texels needs about 5,200 shared lines against
       4,096 slots, so shared rows are read twice and the top bands at 15
       degrees need more than the port's peak.
     - major
     - CACHE_LINES defaults to 8,192, which holds the shared rows up to a
       spread of about 12 texels.
     - perf_overfetch_s8
   * - S4
     - A short generation number in the tag wraps, and lines of a buffer
       submitted 256 buffers earlier hit again.
     - major
     - Tags hold no generation. Every line valid flag is cleared when a frame
       takes a new buffer, and pending fills of the old buffer never become
       valid.
     - tag_walk_s1, tag_small_walk_s1, both with buffer changes between frames
   * - S5
     - An early vsync while the old frame's band 0 or 1 still has queued
       requests. Band numbers restart at 0, so the old band's writes and its
       closing marker are taken for the new frame's band 0.
     - critical
     - Every pixel pair carries the parity of its frame, and the reorder
       buffer drops writes of another parity.
     - top_early_vsync_midband_s13, top_early_vsync_midband_s16
   * - P1
     - A lookup that hits a line in the same cycle as a release of that line
       writes back its own increment, and the release is lost.
     - critical
     - Each count is written once per cycle with the increment and the
       decrements merged.
     - tag_small_walk_s1, tag_small_walk_s2; merged-update check in
       bat_tag_bank_chk
   * - P2
     - Two lookups into an empty set on consecutive cycles. The second uses
       the set as read before the first allocation, allocates the same way
       again and issues a second miss.
     - critical
     - The tag written by an allocation is forwarded to the lookup that read
       its set in the same cycle. The one-port tag RAM replaced this forward
       with the row buffer of row T3.
     - tag_small_same_set
   * - Q1
     - A banked FIFO of odd depth puts its last entry and entry 0 in one bank,
       so at the wrap a read and a parked push meet on that bank and the read
       returns the word of the previous lap.
     - major
     - The bank ring has an even number of entries, one more than DEPTH when
       DEPTH is odd, and the full condition stays count equal to DEPTH.
     - wrappers_s1, wrappers_s2 (37-entry FIFO, wrapped many times);
       a_read_data in bat_fifo_banks_chk
   * - Q2
     - The tag RAM (256 x 176) also needs more than four register-file
       macros, so the default build stops at the tag unit as well as at the
       texel store until both move to one-port RAMs.
     - minor
     - Both moved to one-port RAM macros. The wrapper's message still names
       the instance of any array that needs more register-file macros.
     - None now. Since the tag and texel-store RAMs moved to one-port
       macros, make lint and make elab of the default build pass, and no
       build reaches the wrapper's message
   * - Q3
     - A tracker split into two banks by entry number stops issuing while the
       memory returns one bank's reads first, with up to 255 entries free.
     - minor
     - The entry store is two full copies with one bit per entry naming the
       copy that holds the record, and an issue writes the copy the beat of
       that cycle does not read, so nothing waits.
     - axi_rd_os512_s1 to axi_rd_os64_s5 (issues beside a beat read
       required); bat_axi_tracker prove and bmc, a_ready_while_free unchanged
   * - C3
     - If the record were written at the AR handshake rather than at
       allocation, a write could meet a beat read chosen a cycle earlier.
     - major
     - The record is written in the allocation cycle, when the read enters
       the AR queue, and a_write_other_copy checks the copy in that cycle.
     - axi_rd_os512_s1 to axi_rd_os64_s5; a_beat_entry_record in
       bat_axi_tracker_chk
   * - C4
     - An early vsync that freed both band buffers at once would let the new
       band 0 write the buffer of a line still being sent with tready low.
     - major
     - A buffer being read is freed only when its line has been read, and the
       checker asserts that a write and a read never meet on one buffer.
     - rob_s1, rob_s2 (frame 10: early vsync with tready mostly low);
       a_band_store_no_meet in bat_rob_chk
   * - C5
     - A formatter that sent pixels straight from the band store output would
       need the output held while tready is low.
     - minor
     - The formatter takes the word, which is one beat, in the cycle after
       the read, and tdata comes from the output queue, so the band store
       runs without READ_HOLD.
     - rob_s1, rob_s2, rob_p1_s3, rob_p4_s4 (pixel data compared)
   * - T1
     - A stamp of band and place in the line (eighths) was proposed. A line
       whose next reader is a little to the right in the next band, across
       an eighth boundary, ranks older than a dead line and is read again.
     - minor
     - The stamp holds the band sequence only, so lines last used in one
       band tie and the rotation decides. The band-and-place stamp measured
       1.070 on perf_overfetch_s8 against 1.054 for the band-only stamp.
     - perf_overfetch_s8, tag_small_chroma, tag_small_stamp_tie
   * - T2
     - A 3-bit band sequence makes a dead line last used 8 bands ago rank as
       the youngest, which matters at small widths and across frames of one
       buffer.
     - minor
     - The sequence is 5 bits, so the rank wraps after 32 bands. A line can
       still look new after 32 bands, which costs at most one refetch and is
       stated in the microarchitecture.
     - tag_small_stamp_wrap (lines unused for 31 and 32 bands, every miss
       checked against the stated order)
   * - T3
     - A lookup read from the RAM while another waits in stage 1 can hold a
       stale row after the row buffer moves to another set, and its
       allocation then writes an old tag back, so a later lookup hits the
       wrong tile.
     - critical
     - A lookup is issued only when stage 1 moves on, which is asserted, and
       stage 1 keeps its own copy of the RAM output while it waits.
     - a_no_issue_in_stall and a_stage_tags in bat_tag_bank_chk in every tag
       run; a_watch_tag in the tag bank proof
   * - T4
     - The port choice of a cycle depends on that cycle's miss and victim, a
       path from the RAM output through the tag compare to the RAM controls.
     - minor
     - The choice is combinational, the same path that already gated the
       lookup issue. With the age compare in stage 1 and the counts in flops
       the bank missed 450 MHz by 768.4 ps at SLOTS 256 before placement
       (set_s1 to the alloc output), so the order was then compared at issue
       and registered, with 328.6 ps of slack at SLOTS 256. With the counts
       and stamps in RAM (rows L1 to L8) the order is compared in stage 1
       again, and the bank has 153.3 ps of slack at the default 2,048 slots
       and 193.5 ps with two pair lanes, on the path to the alloc output.
       SLOTS 256 was not run on that form.
     - make synth-unit UNIT=bat_tag_bank, with and without
       BAT_PARAMS="PAIR_LANES 2", and syn/sta_unit.tcl
   * - T5
     - The row buffer is written in a cycle in which the lookup in stage 1
       allocates into the same set and merges. If the written flag were set,
       the merged tag would never reach the RAM.
     - critical
     - An allocation leaves the buffer marked unwritten even in a cycle that
       writes it, and the checker counts such cycles.
     - a_stage_tags and the written-and-merged count of bat_tag_bank_chk in
       tag_small_same_set and tag_small_miss_stall; a_watch_tag in the proof
   * - T6
     - If the pending flag of an allocation moved to a later stage, the next
       lookup of the set could take the same way again.
     - major
     - The pending flag of an allocation is written in the allocation's own
       cycle. Its increment reaches the count flops one cycle later, and the
       next lookup decides from a copy of its set that is read with both
       already applied.
     - a_use_row_exact and a_alloc_free_line in bat_tag_bank_chk;
       a_view_acquire, a_watch_pending and a_alloc_free_line in the tag bank
       proof
   * - X1
     - An RGBA16F line whose first beat fails and whose second beat succeeds.
       If the second beat were queued with its own texels, they would land
       after the border in rows 2 and 3, and requests waiting for the line
       would read real texels instead of the border.
     - major
     - The AXI master keeps the error for the rest of the burst, so an error
       fill ends with a whole-line border beat, and the texel store lands the
       writes of one lane and sub-bank in arrival order.
     - texstore_s1, texstore_s2 (error on either beat, meeting reads),
       top_fill_error_16f; a_error_fills_whole_line in bat_axi_rd_chk,
       a_error_done_full_mask in bat_texstore_chk
   * - X2
     - A lane that is not read returns an old or never written word. In
       four-state simulation, and with RAM models that return X after an idle
       cycle, a texel of zero weight multiplies X by zero and the pixel
       becomes X.
     - major
     - The filter registers each texel's needed flag and forces a texel that
       was not read to zero before the multiply.
     - filter_s1, filter_s2, filter_s3 (noise on every lane not read);
       a_lane_enable_needed in bat_filter_chk
   * - X3
     - If the texel store read came one or more cycles after the pop, stalled
       cycles would still carry reads, the write queue would pass its peak of
       7 entries and a beat could be lost.
     - major
     - The filter reads in its pop cycle, and the stall drops its request
       ready.
     - texstore_s1, texstore_s2 (queue driven to its stall level), filter_s1
       to filter_s3 (random stalls); a_read_with_pop and
       a_no_pop_while_stalled in bat_filter_chk, a_no_read_while_stalled and
       a_queue_peak in bat_texstore_chk
   * - X4
     - A fill-done sent two or more cycles after its last beat would find its
       queue entry retired and wait for the next retirement of that entry.
       After the last miss of a frame none comes, so the frontier and the
       next frame stop.
     - critical
     - The fill-done must come with the last beat of its fill, as the AXI
       master sends it, and its record is tagged in that cycle.
     - texstore_s1, texstore_s2, top_first_proof; a_done_with_last_write in
       bat_axi_rd_chk, a_done_with_beat in bat_texstore_chk
   * - X5
     - At CACHE_LINES of 1,024 and below a sub-bank holds 4,096 bits or
       fewer, which the RAM wrapper keeps in flops, so the swept small caches
       build their texel store in flops (786,432 bits per eye at 1,024).
     - minor
     - Not changed. The swept sizes are built and simulated, and
       ``make synth`` takes the default size.
     - lint of CACHE_LINES 256, 512 and 1,024, top_c256_first_proof
   * - F1
     - With four pixels per clock a group in which only one pair lane splits
       went out as slot 0 of every lane and then slot 1 of the split lane
       alone, so pixel 3 of a group whose lane 0 splits was never filtered.
     - major
     - The first request carries both pixels of every lane that does not
       split and pixel 0 of the split lanes, and the second pixel 1 of the
       split lanes.
     - tag_p4_steps (fails unless one-lane splits occur), top_p4_step_split,
       top_p4_step_split_roll; a_pixel_written_once in bat_rob_chk
   * - F2
     - With four pixels per clock and a write queue per bank group, a beat
       held by reads in group 1 only would let group 0 send its fill-done
       first. A request of the other pair lane could then read the old tile
       from group 1, and a second fill-done would follow.
     - critical
     - Both groups share one write queue whose entries hold a pending bit for
       every lane of both groups, and one record queue. An entry retires and
       its fill-done leaves only after both groups have written it, and the
       one stall stops the reads of both.
     - texstore_p4_s1, texstore_p4_s2 (reads of one group only, on the
       beat's sub-bank every clock); a_done_after_writes and
       a_read_finds_nothing_queued in bat_texstore_chk over both groups
   * - F3
     - With four pixels per clock the two pair lanes start runs on different
       tiles of one bank, and with a vertical chromatic spread of 10 to 12
       texels at scale 1.2 the busiest of the four banks needs 1.00 to 1.03
       lookups per clock (20 to 22 in a 16-clock block), so on hits the
       rate falls to about 3.9 pixels per clock on average.
     - major
     - Not changed. Eight tag banks would change the slot map, the set index
       and the texel-store sub-banks. The limit is listed in the README's
       known issues.
     - perf_p4_both_spread12_s12 (12-texel spread at scale 1.2, 206 and 215
       underflow lines, 26 and 28 bands abandoned, overfetch 1.453 and
       1.449), a known issue. At 12 texels the tag unit holds back a group in
       about a third of the frame's rendering clocks, far more than the
       lookup model's 3.9 pixels per clock implies. A replay of the
       model's tiles through the rule of Interface Specification section
       10.1 gives 1.601 without any abandonment, so the set index loads the
       rolled band's sets unevenly as well (Measured Results, section 2.5).
       The black lines of
       perf_p4_both_spread8 come from the read port at the frame start, not
       from this limit (Measured Results, section 2.3)
   * - F4
     - Counting a split group once gave half the STEP_STALLS of two pixels
       per clock for a frame whose pairs all split.
     - minor
     - Every split pair lane counts once, so a frame counts the same with 2
       and 4.
     - tag_p4_steps, top_p4_step_split, top_p4_step_split_roll
   * - F5
     - With one pixel per clock the lane table numbered group m as pixel
       2m or 2m + 1, which runs past the line end at group MAX_WIDTH / 2.
       A band store that placed a write by that numbering would leave half
       of each line unwritten.
     - minor
     - Group m is pixel m, with xpair m / 2 and its position in pix_valid.
       The band store word holds one pixel and the write goes to word
       2 xpair + pix_valid[1]. The checker asserts that every pixel of a
       band is written exactly once before the band completes, which also
       catches a pixel left out of a split group.
     - rob_p1_s3, top_p1_first_proof, top_p1_step_split;
       a_pixel_written_once and a_band_complete_full in bat_rob_chk
   * - F6
     - With six references a lookup must wait from a count of 58, and a
       test of a full count alone would let the 6-bit count wrap.
     - minor
     - A lookup waits while its count plus its references would exceed 63.
     - tag_p4_count_max; a_take_no_overflow and a_hit_progress in the
       tag-bank proofs
   * - F7
     - The throughput target named no pixel rate, and one pixel per clock
       cannot feed the default display.
     - minor
     - Interface section 8.8 gives the display rate for each PIX_PER_CLK.
     - perf_p4_throughput (passes with three band buffers), top_p1 runs at
       their own display timing
   * - B1
     - A band's last line start that is ignored during a busy line leaves its
       buffer held for the rest of the frame, and in the next frame the same
       band number is sent from that buffer.
     - major
     - An abandonment frees every buffer except one held by band b+2, a frame
       start frees every buffer that no waiting line start needs, and a line
       finds its band's buffer only within its own frame epoch.
     - rob_drop_last_s7, rob_p1_drop_last_s8, rob_p4_drop_last_s9
   * - B2
     - A walker that restarts at band b+2 while b+2 already owns a buffer
       sends an empty group that completes b+2 with pixels unwritten.
     - major
     - The walker runs on when it already runs b+2, and ``bat_rob_chk``
       asserts that no owned empty group arrives.
     - walk_p4_abandon, rob_p4_s4, top_p4_abandon
   * - B3
     - The shortfall of two band buffers comes from the line's blanking, not
       from the pixel rate. A 1,024-pixel line at 88% of the beats with
       PIX_PER_CLK 1 leaves a band the same 4,790 cycles as the failing
       four-pixel window.
     - major
     - Interface section 8.8 states the blanking that the throughput target
       needs with two buffers, and gives three buffers at PIX_PER_CLK 4.
     - perf_p4_throughput (the four-pixel window, three buffers). No run at
       PIX_PER_CLK 1 with short blanking, which is outside the target
   * - B4
     - The abandonment rule fires again at the last line of the already
       abandoned band b+1 and frees the buffer that band b+2 keeps.
     - minor
     - Interface section 8.5 abandons only a band not already abandoned, as
       the reorder buffer does.
     - rob_s1, rob_p4_s4 (the bench fails on a second abandonment of one
       band), top_p4_abandon (ABANDONED_BANDS of two)
   * - B5
     - WALK_IDLE is defined differently in the register table and in the
       walker description.
     - minor
     - The register table states the walker's rule.
     - Every walk run (the bench counts idle cycles on its own)
   * - B6
     - A frame start keeps the buffer of a waiting line start even when that
       line is not its band's last, and the buffer stays held into the next
       frame.
     - minor
     - Every band of a frame ends at the next frame start, and the buffer of
       an ended band is freed once no line of it waits or is read
       (Interface Specification, section 8.5). ``bat_rob_chk`` asserts that
       such a buffer is free within three cycles.
     - rob_s1 to rob_p4_drop_last_s9 (each run ends a frame with one line
       sent and one waiting, and the next frame must send no black line);
       a_ended_buffer_freed in bat_rob_chk; top_waiting_line_vsync and
       top_p4_waiting_line_vsync with the expectation of the reference model
   * - B7
     - An ignored last line start leaves its band's buffer held until the
       next abandonment or frame start, and claims in turn then cost two
       bands.
     - minor
     - The ignored start ends its band, the band's buffer is freed once its
       waiting line has been read, and a claim takes the lowest free buffer.
     - rob_drop_last_s7, rob_p1_drop_last_s8, rob_p4_drop_last_s9 and a
       directed frame of every rob run (no black line), a_claim_lowest_free
       in bat_rob_chk; top_ignored_last_line and top_p4_ignored_last_line
       with the expectation of the reference model
   * - B8
     - The keep test of band b+2 lengthened the walker's path from the
       abandon input to its outputs to -102.3 ps at PIX_PER_CLK 4.
     - major
     - The reorder buffer sends a keep flag with the abandon pulse, and the
       walker takes that flag instead of testing band b+2 itself.
     - ``make synth-unit UNIT=bat_walk BAT_PARAMS="PIX_PER_CLK 4"`` (50.1 ps,
       and 14.1 ps after WALK_IDLE came to follow a band to its last group).
       The walker now tests the abandon pulse one clock later from
       registers, which gives 380.2 ps at PIX_PER_CLK 4 and 499.4 ps at the
       default (Synthesis Timing, section 7.5)
   * - B9
     - Nothing checked that the walker runs on exactly when the reorder
       buffer keeps band b+2, and two of the new assertions could not fail.
     - minor
     - ``bat_walk_chk`` asserts that the keep flag matches the walker's band
       and covers a kept band while the walker runs. The two assertions
       that could not fail were removed.
     - walk_p4_abandon, top_p4_abandon, top_p4_abandon_b10
   * - B10
     - The specification did not say when a waiting line starts, so the
       completeness test of a waiting last line had two outcomes, and an
       abandonment freed every buffer, including one that an earlier band's
       line was still reading.
     - major
     - A line's tests are made when it begins to be sent, the early vsync
       counts a start at its pulse, and an abandonment frees only the buffers
       of bands b and b+1 (Interface Specification, sections 8.5 and 8.7).
     - rob runs (a line of an abandoned band sent with data or read from a
       freed buffer fails the bench), a_abandon_frees and
       a_abandon_keeps_third in bat_rob_chk
   * - B11
     - An ignored last line start of an incomplete band caused no
       abandonment, so the walker finished the late band, the next band came
       late as well, and three bands were lost instead of two.
     - minor
     - Such a start abandons bands b and b+1 as a start that is taken does.
     - rob runs (a directed frame with a late band and an ignored last line
       start, and the bench checks every ignored last start for the
       abandonment that band's state calls for); top_ignored_late_band and
       top_p4_ignored_late_band with the expectation of the reference model
   * - B12
     - The outcome of the ignored-line example left out FRAME_START and the
       line timing that gives two timing errors.
     - minor
     - The example states its line timing and names the status bits it sets.
     - top_ignored_last_line, top_p4_ignored_last_line
   * - B13
     - The WALK_IDLE register description counted a stopped band until the
       frame start, while the walker closes it at the stop.
     - minor
     - The register table states the walker's open-band rule and cites its
       description.
     - Every walk run (the bench counts WALK_IDLE on its own and compares it
       on every cycle)
   * - B14
     - At a vsync that is not early the specification left open whether the
       vsync counted a timing error or took the waiting slot, and claimed
       that band 0 never waits for an old line.
     - minor
     - Only active lines have line starts, and band 0 does not wait only when
       a buffer is left free.
     - rob runs (a frame ending with one line sent and one waiting);
       top_waiting_line_vsync (TIMING_ERRORS 2 with the vsync during a line)
   * - B15
     - Rows B6 and B7 and the expected results of the ignored-line runs still
       gave the outcome of claims in turn.
     - minor
     - Rows B6 and B7 give the fix, and the runs take their expectation from
       the reference model.
     - top_ignored_last_line, top_p4_ignored_last_line
   * - B16
     - A line of the old frame still waiting at a frame start was sent with
       the new frame's active width and buffer valid flag.
     - minor
     - A line keeps the width and buffer flag of its own line start.
     - rob runs (the frame after a frame that ends with a waiting line has
       another width)
   * - B17
     - The last line of an incomplete band of the old frame, still waiting at
       a vsync that is not early, was tested against the new frame's
       abandonment registers and abandoned the same band numbers of the new
       frame, whose lines up to that band were then sent black.
     - major
     - A line's abandonment and abandoned-band tests use its own frame epoch,
       and an old line abandons no band (Interface Specification, section
       8.7).
     - rob_end_waiting_late_s10, rob_p1_end_waiting_late_s12,
       rob_p4_end_waiting_late_s13 (a late frame ends with its last line
       waiting, and the next frame must send no black line);
       a_abandon_current_frame in bat_rob_chk; top_waiting_late_band_vsync
       and top_p4_waiting_late_band_vsync with the expectation of the
       reference model
   * - B18
     - An early vsync in the cycle in which the waiting line was taken sent
       that line and freed the buffer it read, so the new frame's first band
       could be sent with stale pixels.
     - major
     - The early vsync blocks the take in its own cycle.
     - rob_early_vsync_take_s11, rob_p1_early_vsync_take_s14,
       rob_p4_early_vsync_take_s15 (the checker fails a run in which no early
       vsync meets that cycle); a_no_take_at_early_vsync in bat_rob_chk
   * - B19
     - No check saw an abandonment from an old frame's line, the unit bench
       never gave an early vsync while a line waited, and the keep-flag check
       matched band b+2 in any frame epoch.
     - minor
     - ``bat_rob_chk`` asserts both cases above and compares the epoch in
       the keep-flag check, and the rob bench has both modes.
     - The six runs of rows B17 and B18
   * - B20
     - The formatter took a waiting line once its generator had issued the
       last beat of the line before it, while up to three beats of that line
       were still in the output stage. A further line start in that window
       became the new waiting line and was sent, and an early vsync in that
       window no longer dropped the waiting line.
     - major
     - A waiting line is taken only once no beat of the line before it is
       left in the formatter. The band model begins it in the cycle after
       that last beat is taken.
     - top_wait_third_start, top_p1_wait_third_start,
       top_p4_wait_third_start, top_wait_vsync_behind_wait,
       top_p1_wait_vsync_behind_wait, top_p4_wait_vsync_behind_wait;
       rob_line_overrun_s16, rob_p1_line_overrun_s17,
       rob_p4_line_overrun_s18, rob_vsync_last_beat_s19,
       rob_p1_vsync_last_beat_s20, rob_p4_vsync_last_beat_s21;
       a_take_after_last_beat in bat_rob_chk. Each fails on the formatter
       before the fix
   * - B21
     - The top checker took the length of every line from the ACTIVE_WIDTH
       in effect at its first beat, so an old line sent after a frame start
       with the old frame's width stopped the run, although the design
       followed the rule.
     - minor
     - The checker keeps its own waiting slot and gives each line the
       width in effect when its line start was accepted.
     - The twelve top_width_old_line runs at PIX_PER_CLK 1, 2 and 4 (32 to
       64, 64 to 32, 120 to 32, and with a new buffer), which fail with the
       checker before the fix
   * - B22
     - Every output of a unit had a minimum delay of plus 5 percent of the
       period, so a driving unit was asked for an output arrival of minus
       that, while a receiving unit assumed its inputs change no earlier
       than 5 percent after the clock. Units that met hold alone could miss
       it joined.
     - major
     - The output minimum is minus the input minimum in the SDC, and the
       layout check reads both back.
     - ``make budget`` (fails on the old SDC); ``make pnr UNIT=bat_rob``,
       ``bat_seq`` and ``bat_recip`` under the present SDC
   * - B23
     - The reorder buffer reported to the sequencer the first beat of every
       line, also of a line of the previous frame sent after a frame start
       (Interface Specification, section 8.7). When that beat came after
       slice 0's latch, the sequencer discarded slice 0's measurement as
       stale, because the old line's number is above slice 0's first line.
       LATCH_LAST and LATCH_MAX then missed slice 0.
     - minor
     - The reorder buffer reports a first beat only for a line of the
       current frame, which it tells by the old flag of row B24. A beat
       taken in the frame-start cycle belongs to the old frame. The
       sequencer is unchanged (Interface Specification, section 8.3).
     - top_latch_old_line, top_latch_old_line_r40 and
       top_latch_old_line_r50 on top, top_p1 and top_p4 (LATCH_LAST and
       LATCH_MAX of slice 0 after the counters are cleared, which read 0
       before the fix); top_latch_stall_s1 to s3, top_p1_latch_stall_s4
       and top_p4_latch_stall_s5, which fail before the fix at a slice 0
       that waited while an old line was taken; rob_old_frame_first_beat_s22,
       rob_p1_old_frame_first_beat_s23, rob_p4_old_frame_first_beat_s24,
       rob_early_old_first_beat_s25, rob_p1_early_old_first_beat_s26 and
       rob_p4_early_old_first_beat_s27, which fail on the old report;
       a_first_beat_report and a_first_beat_report_line in bat_rob_chk, of
       which a_first_beat_report fires on the old report in the six rob
       runs above; a_first_beat_report_current and
       a_first_beat_reported in bat_top_chk, which fire before the fix in
       top_width_old_line_32_64 on top, top_p1 and top_p4,
       top_waiting_line_vsync and top_wait_vsync_behind_wait
   * - B24
     - The reorder buffer told a held line or band buffer of an earlier
       frame from the current frame by a one-bit frame parity, which
       matches again after two frame starts. A line held across two frame
       starts that are not early, with tready low for over a frame period,
       was then taken for a line of the new frame. Its first beat was
       reported to the sequencer, and with its band incomplete it abandoned
       the new frame's bands of the same numbers, whose lines went black. A
       buffer kept across two frame starts aliased the same way in the
       ignored-start, keep, abandonment and ended tests, and with three
       buffers an incomplete one could take the writes of the new frame's
       band of the same number.
     - major
     - The waiting line, the line being sent and every band buffer carry an
       old flag, set by every frame start they meet and cleared for a
       buffer when it is freed or claimed. The tests for a line or buffer
       of the current frame use the flag, a line matches a buffer by band,
       parity and flag, and no write goes to an old buffer.
     - rob_two_frames_held_s28, rob_p1_two_frames_held_s29 and
       rob_p4_two_frames_held_s30, which fail on the parity design;
       a_line_old, a_old_line_no_abandon, a_read_buffer_of_line_frame and
       a_write_owner in bat_rob_chk, which tags lines and buffers with its
       own frame count, and of which a_write_owner and
       a_read_buffer_of_line_frame fire at PIX_PER_CLK 4 when the old-flag
       terms are left out of the write and line matches;
       top_latch_two_frames, top_two_frames_old_pixels and
       top_two_frames_black on top, top_p1 and top_p4, which fail on the
       parity design. top_two_frames_band_black was left failing by this
       fix and is covered by row B25
   * - B25
     - Every group of pixels carried a one-bit frame parity from the walker
       to the reorder buffer, which wrote it into the claimed buffer of the
       current frame with the same band and parity. Texel reads have no
       latency bound, so a group of frame N still in flight at the frame
       start of N + 2 was written into frame N + 2's buffer of the same
       band, whose lines were then sent with frame N's pixels.
     - major
     - The walker counts the band ends of each parity from the
       interpolator to the filter's write to the reorder buffer, and
       begins a frame only when the count of its parity is zero, so at
       most one frame per parity has work in flight. A frame that waits
       starts rendering late, and lines of its incomplete bands are sent
       black as underflows (Interface Specification, section 8.5). The
       reorder buffer is unchanged.
     - top_two_frames_band_black, top_p1_two_frames_band_black and
       top_p4_two_frames_band_black (frame 3 checked line by line), which
       fail before the fix; top_late_band_reads_k2 and _k3,
       top_late_read_stress_s161 to _s163 and top_late_abandon_reads on
       top, top_p1 and top_p4; walk_late_writes and walk_late_writes_room,
       and walk_p1_late_writes and walk_p4_late_writes;
       a_write_current_frame in bat_eye_chk; the bat_walk_band_ends proof
   * - B26
     - With the wait of row B25, the reorder buffer can abandon bands of a
       frame before its walker begins. The walker took abandonments only
       while walking a band, so it began at band 0, rendered abandoned
       bands for nothing and reached band b + 2 late (Interface
       Specification, sections 8.3 and 8.5).
     - major
     - An abandonment during the wait or in the cycle the frame begins
       sets the skip target, and the frame begins at the band after the
       abandoned ones. A pulse in the cycle after a frame start is of the
       old frame and is ignored. The mesh ring's base row returns to row 0
       when a frame begins, so the fetch cannot overwrite the rows of the
       band that the frame skips to.
     - walk_late_abandon, walk_p1_late_abandon and walk_p4_late_abandon,
       which fail without the fix; a_no_claim_of_abandoned and
       a_mesh_base_behind_front in bat_walk_chk; top_late_abandon_reads
       and top_p4_late_abandon_reads, whose fetch check fails without it
   * - B27
     - A frame that the walker began in the cycle of the next frame start
       or an early vsync was stopped at once, but its mesh row fetch had
       started, so the rows were fetched twice. The later frame starts of
       row B25 made this reachable in the walker unit runs.
     - minor
     - The mesh fetch is not started in such a cycle.
     - walk_early_vsync and walk_p1_early_vsync, whose bench returns band
       ends 20 to 200 cycles after their groups, and which failed without
       the fix
   * - L1
     - The release view RAM was read at the set that R1 wrote in the same
       clock, and stage 1 took that word without a forward. A RAM that
       returned the new or an undefined word would let a referenced way look
       free and be replaced.
     - major
     - The RAM wrappers section states the old-word rule of
       ``bat_ram_1r1w``. The bank no longer relies on it: the use and view
       RAMs are read at issue only, R1's word for the issued set is
       forwarded, and stage 1 keeps its words and takes in R1's writes to
       its set.
     - Every tag run: ``a_view_row_exact``, ``a_use_row_exact`` and
       ``a_release_apply_row`` in ``bat_tag_bank_chk`` compare the words
       against the checker's own counts
   * - L2
     - The filter was held while any bank's release queue had no room, even
       for requests that release nothing into that bank, and one request
       with releases in six sets cost the requests behind it four clocks.
     - minor
     - The request queue holds its head only for a bank that the head
       releases into, and the queue is eight deep with PIX_PER_CLK 4.
     - tag_window, tag_p1_window, tag_p4_window and tag_p4_steps fill the
       queues; the queue-full cycles of the perf runs are counted by the
       bank checker
   * - L3
     - The replacement delay of the specification counted sets applied in
       the two cycles before the releases reach R0, so a line was free
       earlier than the stated bound.
     - minor
     - The specification counts only the sets applied from cycle t + 2 on.
     - Every tag run: ``a_release_reuse_gap``; the shortest gap seen is the
       stated one
   * - L4
     - The specification refused the filter only while a queue was full,
       and the microarchitecture also refused when a push was on its way.
     - minor
     - Both documents give the same rule, counting the push on its way.
     - Every tag run: ``a_release_push_room``, and ``a_request_hold`` of
       ``bat_tag_chk`` for the held offer
   * - L5
     - The age of a way was the band sequence minus its stamp in one section
       and the request stamp minus its stamp in another, which choose
       different victims at a band end.
     - minor
     - Both sections and the specification use the stamp of the lookup's
       own request, as the bank always did.
     - tag_small_chroma, ``a_victim_order``
   * - L6
     - The documents said that the bank clears the tag RAM after reset and
       that no count has two writers, while the clearing writes the counts
       and leaves the tag RAM alone. The tag RAM's macros were not named.
     - minor
     - The clearing is listed as a writer, the tag RAM is stated as not
       cleared, and its macros are named.
     - tag_reset, tag_p1_reset, tag_p4_reset; ``a_init_quiet``
   * - L7
     - None of the new invariants had a named check.
     - minor
     - The microarchitecture lists the checker's assertions for each rule.
     - Every tag run and every top-level run with tag banks
   * - L8
     - Stage 1 ran from the RAM outputs through the age compare and the
       completion to the read addresses of the use and view RAMs in one
       clock.
     - major
     - Those RAMs are read at the head's set whether or not it issues, so
       their address no longer depends on stage 1.
     - ``make synth-unit UNIT=bat_tag_bank``
   * - K1
     - No check covered the third replacement order, so a bank whose
       rotation stuck at way 0 passed every tag run.
     - major
     - ``a_victim_order`` also checks ties, from the checker's own record of
       the way after the last allocation.
     - Every tag run; a copy with the rotation stuck at way 0 fails
       tag_small_walk_s1 on ``a_victim_order``
   * - K2
     - The age compare was back in stage 1's decision, on the path that
       row T4 had measured short at SLOTS 256.
     - major
     - Measured at the default size and with two pair lanes, both with
       positive slack, and row T4 corrected. The RTL was not changed.
     - make synth-unit UNIT=bat_tag_bank, with and without
       BAT_PARAMS="PAIR_LANES 2"
   * - K3
     - The lookup pipeline table said that the tag RAM's read address does
       not depend on the issue.
     - minor
     - The sentence names the use and view RAMs only and refers to the tag
       RAM section.
     - None (document)
   * - K4
     - ``a_release_head_progress`` allowed six cycles at every pixel rate.
     - minor
     - The checker takes PAIR_LANES and allows 3 x PAIR_LANES cycles.
     - Every tag run
   * - K5
     - Nothing checked that the issue waits only for a row buffer flush.
     - minor
     - ``a_issue_waits_for_reason`` states that rule. Since the change of
       rows W1 to W17 it also allows a re-read and a missing result place.
     - Every tag run
   * - K6
     - The release forwards that fixed row L1 had no cover points.
     - minor
     - Cover points for R1's word forwarded at issue, taken in stage 1's
       first cycle and taken while stage 1 waits, and for an allocation in
       the cycle after such a write.
     - Every tag run (``bat_tag_bank_cov``)
   * - H1
     - A walker reports no slice from the frame start until it takes up its
       first band, so the homography protected no buffer in that time. When
       slices 0 to 2 latched within 323 cycles of the vsync, slice 2's matrix
       replaced slice 0's before the walker reported, and the eye sent black
       lines until it reached a slice that was still held.
     - major
     - From the frame start until its first report, every eye that renders
       the frame holds slice 0 (Interface Specification, section 8.3). An
       eye that renders nothing (enable clear, no buffer in use, no valid
       mesh or ACTIVE_HEIGHT below 4) holds nothing, so the hold always
       ends. The homography reads these frame levels. Its checker states
       the hold in ``a_no_rewrite_in_use`` and ``a_busy_not_late``, checks
       the levels against the walkers' reports, and checks in
       ``a_reported_slice_present`` that a stored matrix which a walker
       reports is still held.
     - homography_hold_s1 to s3 (back-to-back latches, early vsync in the
       hold, first band below slice 0, one eye disabled, no buffer in use,
       reset in the hold, random frames), homography_s1 to s3. The runs
       top_first_proof, top_early_vsync, top_step_split and
       top_p4_first_proof carry the checks at the top level, but none of
       them delays a walker's first report past t_vsync + 322.
   * - G1
     - With stage 1 split, a hit in the decide stage writes a new stamp into
       its way, but the next lookup of the set took its age order from the
       compare stage, with the old stamp. Waiting in the decide stage until
       that line is released, it could take the line ahead of the oldest.
     - major
     - The age row and column of the way taken are corrected at every take,
       hit or allocation. The split was not built.
     - None, as the split is not built. tag_small_stamp_tie and
       ``a_victim_order`` cover the single decision stage that is built,
       which reads its stamps from the use word of the same cycle.
   * - G2
     - One vector of age compares against the lookup ahead was to fill both
       the row and the column of the way taken. With equal ages this ranks
       the way older than its equals, or two ways older than each other, so
       that the rotation is broken or no free way ranks oldest and a miss
       waits with a victim free.
     - major
     - Two vectors, older and younger than the lookup ahead, and no way older
       than itself. The split was not built.
     - None, as the split is not built
   * - G3
     - The row buffer write was to be forced only for a lookup entering the
       decide stage. A waiting hit in another set than the unwritten buffer,
       turned into a miss by a fill error, then waits for a write that never
       comes, while nothing issues.
     - critical
     - As built, a stage 1 miss that the unwritten buffer holds back loads the
       force register in every cycle, fills included, and the write follows
       in the next cycle. The wait stays at one cycle rather than none,
       because stage 1 learns of the miss only in its decision cycle, whose
       port use is already chosen from registers. Since the change of rows
       W1 to W17 the buffer is written in the cycle after every allocation,
       so no miss waits for it (row W7).
     - Before that change ``a_force_one_cycle`` in ``bat_tag_bank_chk`` and
       in the tag bank proof, where fill errors are free. Now
       ``a_buffer_written_next`` and ``a_miss_progress``; tag_error,
       tag_small_error, tag_p1_error, tag_p4_error, tag_small_count_max
   * - G4
     - The corrections of the decide stage were to apply whenever the lookup
       ahead completes, which includes an empty lookup with no set, way or
       word.
     - minor
     - Correct only on a take. The split was not built.
     - None, as the split is not built
   * - G5
     - The plan gave 1,020 misses as the window left to the test made one
       cycle ahead. Its limit is WINDOW - 8, which is 1,016.
     - minor
     - Limit WINDOW - 2 x 4 (Microarchitecture, section 4)
     - tag_window, tag_p1_window and tag_p4_window with ``+window_full`` (at
       least WINDOW - 8 misses in flight for 1,000 cycles), ``a_window_bound``,
       bat_tag_frontier_prove and its planted limit for one cycle of banks
   * - G6
     - The bank's ``alloc`` output becomes a register one cycle after the
       decision, while checker, cover and proof properties pair it with
       stage 1 signals of the same cycle. Bound by name, they would check the
       wrong cycle, and the reuse of a released line 3 cycles after its
       release would no longer be reached.
     - major
     - The decision is ``alloc_s1``, and ``bat_tag_bank_chk``,
       ``bat_tag_bank_cov`` and the tag bank proof are bound to it. Only
       ``a_miss_staged`` and the frontier checker read the registered port.
     - Every tag run. tag_small_release_alloc reports a shortest reuse of 3
       cycles after the release reached the bank, and with COVERAGE=1 hits
       ``c_release_then_alloc_one_line`` 2,873 times.
   * - G7
     - The reset values of the new registers were not stated.
     - minor
     - ``window_open_q`` resets open, ``row_force_q`` and ``miss_staged_q``
       reset to 0. ``row_force_q`` was removed with the change of rows W1 to
       W17, whose ``wait_q`` and ``fresh_q`` reset to 0.
     - tag_reset, tag_small_reset, tag_p1_reset, tag_p4_reset
   * - G8
     - The microarchitecture text of the split gave a wrong reason for the
       compare stage holding the tag row of its first cycle.
     - minor
     - The text was withdrawn with the split.
     - None needed
   * - G9
     - With one more stage, the proof depths reach fewer lookup sequences,
       and no cover showed that each correction is reached.
     - minor
     - Concerns the split, which was not built. The built change adds no
       stage. No cover was added for the forced write.
     - None for the split. bat_tag_bank_prove, bat_tag_bank_tag and
       bat_tag_bank_lanes at depths 3, 12 and 10
   * - G10
     - The pipeline model was to gain faults for rows G1 and G2, which need
       two requests to put two lookups of one set into both stages.
     - minor
     - Concerns the split, which was not built. The model's lookup pipeline
       is unchanged by the built change.
     - None for the split. ``make model`` as before
   * - G11
     - A miss still waiting for its number at a frame start would be
       addressed in the new buffer, and the drain check is built from the same
       idle flags, so it cannot see a missing term.
     - major
     - The bank's idle flag waits for the registered allocation.
       ``a_frame_no_miss_left`` in ``bat_tag_chk`` checks at every frame start
       that no bank holds a registered allocation or a queued miss.
     - Every tag run with buffer changes. On a copy whose bank idle flag
       leaves out the registered allocation, a deliberate test fault,
       tag_walk_s1 and tag_walk_s2 fail on ``a_frame_no_miss_left`` and
       tag_small_walk_s1 passes.
   * - G12
     - The window register was loaded from the newest number, which puts a
       count and a 16-bit add ahead of the subtract and compare.
     - minor
     - The count selects one of the compares of the base's distance to the
       frontier, as in the earlier window test.
     - bat_tag_frontier_equiv_prove and bat_tag_frontier_equiv_wide
   * - W1
     - Two lookups of one set in consecutive cycles without a wait. The
       second reads the set while the first writes its use word or
       allocates.
     - none
     - The use forward compares the read set, and the row buffer gives the
       new tag row.
     - tag_small_same_set; ``a_use_row_exact``, ``a_stage_tags``,
       ``c_use_forward_take``
   * - W2
     - Two lookups of one set with a wait between. The cycle in which the
       first completes is a re-read, so the second issues two cycles later
       than with the copies, three when the wait ends in an allocation.
     - none
     - The cost is stated with the wait conditions of the microarchitecture.
     - tag_small_same_set, which hits ``c_reread_take_same_set_head`` 2,131
       times
   * - W3
     - A hit whose count is full waits for a release still queued. A release
       applied in the cycle the hit first waits is seen one cycle later than
       with the copy, after the stale cycle.
     - none
     - Every re-read takes R1's word of that cycle through the release
       forward, so a later count is never smaller and never early.
     - tag_small_release_hit, tag_small_count_max, tag_p4_count_max;
       ``a_view_row_exact``, ``a_view_not_early``. tag_small_count_max hits
       ``c_lag_wait_then_done`` 2,663 times and ``c_release_in_wait_clock``
       103 times
   * - W4
     - A miss allocates in the cycle after a release empties a count. The
       release written in cycle p + 2 reaches a read of p + 2, by issue or
       re-read, so the line is free at p + 3 as before, or at p + 4 after a
       first wait at p + 2.
     - none
     - None needed. The earliest reuse stays three cycles after the release
       reaches the bank.
     - tag_small_release_alloc, with ``a_release_reuse_gap`` and a
       shortest reuse of 3 cycles. It hits ``c_release_then_alloc_one_line``
       2,503 times and ``c_reread_forward_alloc`` 2,410 times
   * - W5
     - A miss waits for a full miss window. The hits behind it issue two
       cycles later when the window opens. Allocations in consecutive cycles
       may now fall in different sets.
     - none
     - The window limit counts allocations per cycle and bank, so it holds.
     - tag_window, tag_p1_window, tag_p4_window;
       bat_tag_frontier_prove
   * - W6
     - R1 writes the set of a waiting lookup. A write in a re-read cycle is
       lost if the forward compares the head's set.
     - none
     - The use and release forwards compare the read set.
     - tag_miss_stall, tag_small_count_max; on a copy with the forwards on
       the head's set, a deliberate test fault, both fail on
       ``a_view_row_exact`` and bat_tag_bank_lanes fails
   * - W7
     - A fill or an error fill reaches the set of a waiting lookup, which
       turns a waiting hit into a miss.
     - none
     - The line flags are flops read in every cycle. Without the buffer wait
       the hazard of row G3 cannot arise.
     - tag_error, tag_small_error, tag_p1_error, tag_p4_error;
       ``c_error_fill_hit_one_line``
   * - W8
     - A lookup waits while the allocation of its set by the lookup ahead is
       written to the tag RAM.
     - none
     - The row buffer gives that row, and the re-read comes after the write.
     - ``a_no_write_in_reread``, ``a_stage_tags``;
       ``c_wait_beside_row_write``, hit 484 times in tag_small_same_set
   * - W9
     - The plan left the tag RAM enable as before, so a waiting lookup with
       no job at the head would decide on a lost macro output, with a wrong
       hit, a wrong victim or a lost tile.
     - major
     - The tag RAM is enabled for a re-read as well.
     - ``a_reread_addressed`` and ``a_fresh_read`` in every tag run.
       ``c_reread_no_job`` is hit on macro models in tag_band_reuse (3,008
       times) and tag_miss_stall (2,756)
   * - W10
     - The tag RAM wrapper without its read hold register.
     - none
     - None needed, given row W9. Stage 1 reads a RAM only in the cycle
       after the read.
     - ``a_fresh_read``; tag and tag_p4 runs, whose macro models return X
       after a cycle without a read
   * - W11
     - In the stale cycle the stage 1 words belong to another set or are
       lost, so every check that reads them with ``valid_s1`` alone fires
       falsely. ``a_one_hit`` could see two hits in another set's row.
     - major
     - Each such check, cover and proof property is gated by ``fresh_q``.
       ``a_stale_no_done`` checks that stage 1 decides only after a read of
       its set.
     - Every tag run and the tag bank proof tasks. On a copy that decides
       without ``fresh_q``, a deliberate test fault, tag_miss_stall,
       tag_small_count_max and tag_small_release_alloc fail on
       ``a_stale_no_done`` and bat_tag_bank_lanes fails on
       ``a_alloc_free_line``
   * - W12
     - The pipeline model has one set, so the re-read address cannot be
       wrong in it.
     - minor
     - The model's stage 1 words are undefined in the stale cycle, and fault
       6 lets stage 1 decide in it. The address is left to the proof and to
       simulation.
     - ``make model`` (tag_pipe_v6). On a copy that re-reads the head's set,
       a deliberate test fault, tag_miss_stall and tag_small_count_max fail
       on ``a_reread_addressed`` and bat_tag_bank_lanes fails on
       ``a_miss_progress``
   * - W13
     - The row write after every allocation costs an issue cycle for each
       allocation with a job waiting, about 1,800 per bank in
       tag_p4_throughput against about 400 buffer waits before. The plan
       understated this.
     - minor
     - None in the RTL. The cost is stated in the microarchitecture and
       measured.
     - tag_p4_throughput, 63,880 cycles against 63,857 before.
       perf_p4_throughput and perf_p4_throughput_s12 give TAG_STALLS 388,
       410, 1,639 and 1,641 against 387, 410, 1,639 and 1,641 on the RTL
       before the change
   * - W14
     - The result place kept at issue must cover a last lookup in stage 1.
     - none
     - The credit counts the queue and a last lookup in stage 1, and the
       queue refuses a push when full even with a pop.
     - ``a_result_room`` in every tag run; tag_miss_stall and
       tag_p4_miss_stall. tag_miss_stall hits ``c_result_credit_hold``
       8,247 times
   * - W15
     - Releases must keep up with references.
     - none
     - None needed. R0 and R1 are unchanged, and only the view RAM's read
       is re-addressed.
     - ``a_release_head_progress`` in every tag run
   * - W16
     - The plan gave a wait of n cycles a cost of n + 2, which is n + 3 when
       it ends in an allocation with a job waiting.
     - minor
     - The microarchitecture gives both.
     - None, text only
   * - W17
     - The tag RAM address becomes a three-way select and the use and view
       read addresses a two-way one, on the macro pins.
     - minor
     - All selects are registers. Checked by synthesis.
     - ``make synth-unit UNIT=bat_tag_bank`` at PAIR_LANES 1 and 2, 541.1 ps
       and 437.7 ps, each worst path from a use RAM word to the use word
       written back (Synthesis Timing, section 3.2)
