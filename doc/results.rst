.. =============================================================================
.. results.rst: measured throughput, late-latch and overfetch figures
.. =============================================================================

=============================
Belfort-ATW Measured Results
=============================

1. Measurement Setup
====================

The figures below were measured on ``bat_top`` built with the default values
of its parameters (PIX_PER_CLK 2, MAX_WIDTH 2,880, OUTSTANDING 512,
CACHE_LINES 8,192 and REQ_DEPTH 1,024) by the top-level test ``perf``
(``dv/top/bat_perf_tests.cpp``). The panel keeps the horizontal timing of the
default 3,000 by 2,940 panel, 3,000 pixels at 794 Mpixel/s on the 450 MHz
clock, and is cut down in height to a window of 256 full-width active lines.
The conditions common to every run are listed below.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Active area
     - 2,880 pixels by 256 lines, display lines 8 to 263 of 268 per frame
   * - Line period
     - 1,700 cycles, the display takes one beat in every cycle of a line
   * - Cache
     - CACHE_LINES 8,192 per eye
   * - Checkers
     - Every checker of the top-level test is bound
   * - Slices
     - SLICE_LINES 32, so 8 slices per frame
   * - Latch leads
     - LATCH_LEAD 9,200 cycles, LATCH_LEAD0 10,000 cycles, FRAME_LEAD 8,000
   * - Eye buffers
     - 3,456 by 3,456 texels of RGBA8 UNORM per eye, tiled 4 by 4
   * - Mesh
     - Rectilinear, 16-pixel cells, scale 1.2 texels per pixel, for panel
       lines 1,312 to 1,567 (the window centred on a 2,880-line panel) unless
       a run names the top window
   * - Pose
     - Render pose is the identity, every slice latches a 15-degree roll
       unless a run names another delta
   * - Memory
     - Latency drawn per burst between 300 and 600 cycles, uniform, data
       returned out of order across IDs, with no ARREADY stall or R gap
       unless a run names them
   * - Chromatic spread
     - A vertical offset of the red and blue directions, half the spread
       each way from green. It is uniform unless a run names the edge ramp,
       which grows linearly with the distance from the panel centre and
       reaches the full spread at the left and right edges

A roll of 15 degrees makes each 2,880-pixel line cross about 890 source rows,
so a band touches new tiles along its whole width. Every run also compares
both video streams pixel by pixel with the reference model, classifying each
line as exact, black or wrong, and fails on any wrong line, framing or AXI
protocol error. A black line where the model gives an image is an underflow
line as seen by the display.

2. Throughput
=============

The requirement is zero underflow lines on the default panel. The run
``perf_throughput`` renders three frames of the centred window from the same
buffer with the 15-degree roll. The run ``perf_throughput_pitch`` renders one
frame of the window at the top of the panel with a pitch of -15 degrees and no
roll. With that sign the source footprint of the top lines is compressed to
about 212 source rows and 38,894 tiles per eye, against 67,424 tiles for the
rolled centre window. A single run of the same build with a pitch of +15
degrees, outside the test list, sampled no texel of the buffer. The results
per eye are listed below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Roll, eye 0
     - Roll, eye 1
     - Pitch, eye 0
     - Pitch, eye 1
   * - Active lines sent (LINES_SENT)
     - 768
     - 768
     - 256
     - 256
   * - UNDERFLOW_LINES
     - 0
     - 0
     - 0
     - 0
   * - Black lines seen by the display
     - 0
     - 0
     - 0
     - 0
   * - ABANDONED_BANDS
     - 0
     - 0
     - 0
     - 0
   * - TAG_STALLS
     - 0
     - 0
     - 0
     - 0
   * - STEP_STALLS
     - 0
     - 0
     - 0
     - 0
   * - WALK_IDLE
     - 25,275
     - 25,464
     - 8,425
     - 8,488

The roll columns were measured by ``make test TESTS=perf_throughput`` and the
pitch columns by ``make test TESTS=perf_throughput_pitch``. The target is met
in both runs, and every line of every frame is exact.

2.1 Chromatic Spread, Yaw, Memory Stalls and RGBA16F
----------------------------------------------------

The runs below repeat the measurement with an 8-texel chromatic spread under
each head motion, with memory stalls, and with RGBA16F buffers, whose tiles
are two-beat bursts. Every run but ``perf_throughput_s8`` and
``perf_throughput_16f_ramp`` renders one frame from a cleared cache. The
combined run composes the roll, the pitch and the yaw in each slice's delta,
on the window at the top of the panel. The memory-stall run draws an ARREADY
stall in 20% of cycles and an R gap in 10% of cycles. The results are listed
below, for eye 0 and eye 1.

.. list-table::
   :header-rows: 1

   * - Run
     - Case
     - Frames
     - UNDERFLOW_LINES
     - TAG_STALLS
     - Result
   * - ``perf_throughput_s8``
     - 15-degree roll, spread 8
     - 2
     - 0, 0
     - 3,474, 3,506
     - met
   * - ``perf_both_s8_pitch``
     - -15-degree pitch at the top, spread 8
     - 1
     - 0, 0
     - 0, 0
     - met
   * - ``perf_both_s8_yaw``
     - 15-degree yaw, spread 8
     - 1
     - 0, 0
     - 8,816, 11,170
     - met
   * - ``perf_both_s8_combined``
     - 15 degrees of roll, -15 of pitch and 15 of yaw at the top, spread 8
     - 1
     - 0, 0
     - 73, 75
     - met
   * - ``perf_both_edge8``
     - 15-degree roll, spread ramped to 8 at the edge
     - 1
     - 0, 0
     - 397, 389
     - met
   * - ``perf_both_s8_ramp``
     - Roll ramped from 13.5 to 15 degrees across the slices, spread 8
     - 1
     - 0, 0
     - 1,715, 1,709
     - met
   * - ``perf_both_stalls``
     - 15-degree roll, no spread, ARREADY stalls and R gaps
     - 1
     - 0, 0
     - 0, 0
     - met
   * - ``perf_both_16f``
     - 15-degree roll, no spread, RGBA16F
     - 1
     - 0, 0
     - 2,820, 2,758
     - met
   * - ``perf_throughput_16f_ramp``
     - Roll ramped from 13.5 to 15 degrees across the slices, no spread,
       RGBA16F, a new buffer before every frame
     - 2
     - 15, 16
     - 15,409, 15,741
     - missed

Each figure was measured by ``make test TESTS=<run>`` with the run named in its
row. The yaw run splits 7,424 and 9,728 pixel pairs per eye (STEP_STALLS equal
to the model's count), because the yaw magnifies the source on one side of the
panel. The memory-stall run peaked at 337 reads outstanding, against 474 to
495 in the runs without stalls. ``perf_both_16f`` was measured again at
commit e134b9d, after the tag banks lost their stage-1 copies and the register
block and texel store changed, and every line of both eyes is now exact.
Before those changes it sent active line 0 of the cold frame black on both
eyes, with 3,526 and 3,209 TAG_STALLS. Which change removed the black line
was not traced. In ``perf_throughput_16f_ramp``, where every frame starts with a cleared cache
and the pose changes from one slice to the next as in ``perf_latch``, 15 and 16
lines per eye are sent black over the two frames, and every other line is
exact. Its overfetch is 1.015 to 1.016. That run stays in the test list as
a known issue. The throughput target is stated for the 32-bit formats
(Interface Specification, section 8.8), and these runs hold RGBA16F to it.

2.2 Four Pixels per Clock
-------------------------

The runs ``perf_p4_throughput`` and ``perf_p4_throughput_s12`` use the build
``perf_p4`` (``dv/top/perf_p4/test.f``), which sets MAX_WIDTH to 4,096 and
PIX_PER_CLK to 4 and leaves the other parameters at their defaults. The window
is 4,096 pixels by 256 lines, centred on a square panel of 4,096 lines. The
display takes a four-pixel beat in every cycle of the 1,024 active beats of a
line, and a line lasts 1,164 cycles, so it is busy for 88% of its period. The
roll is 15 degrees and there is no spread. The buffer is 4,096 texels square
at scale 1.0 and 4,916 texels square at scale 1.2. The requirement is zero
underflow lines on both eyes at scale 1.0. The run at scale 1.2 is reported
as measured and is not held to a target.

Each run renders one frame from a cleared cache. Its 64 bands hold three that
are claimed before the first line and 61 that are rendered while lines are
sent, so one frame measures the steady rate, and a second frame would only
add a warm cache. A run simulates 317,082 cycles, which took 296 and 294
seconds on the loaded machine, and 532 and 171 seconds in a second
measurement. The results per eye are listed below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Scale 1.0, eye 0
     - Scale 1.0, eye 1
     - Scale 1.2, eye 0
     - Scale 1.2, eye 1
   * - UNDERFLOW_LINES
     - 0
     - 0
     - 0
     - 0
   * - Black lines seen by the display
     - 0
     - 0
     - 0
     - 0
   * - ABANDONED_BANDS
     - 0
     - 0
     - 0
     - 0
   * - TAG_STALLS
     - 388
     - 410
     - 1,639
     - 1,641
   * - WALK_IDLE
     - 7,748
     - 8,016
     - 7,673
     - 7,833
   * - Overfetch of the cold frame
     - 1.002
     - 1.002
     - 1.005
     - 1.005
   * - Result
     - met
     - met
     - reported
     - reported

The scale 1.0 columns were measured by ``make test TESTS=perf_p4_throughput``
and the scale 1.2 columns by ``make test TESTS=perf_p4_throughput_s12``. The
second measurement ran on the RTL of commit 68cb224 and gave every figure of
the table. The TAG_STALLS row was measured again on commit 072cbe0, in
which the tag banks register their allocations, read a waiting lookup's set
again and hold no stage-1 copies. The other rows are those of the second
measurement. The registered allocation adds about one cycle per eye against
the 378, 402, 1,638 and 1,638 of the first two measurements: with the
allocation pushed in its decision cycle on a copy of that commit, the runs
gave 387, 409, 1,638 and 1,641, while a window test in the decision cycle
left them unchanged.
The target is met, and every line of both eyes is exact at both scales. With
three band buffers a band's buffer is freed when the last line of the band
three before it has been sent (Interface Specification, section 8.5), which
leaves about 9,450 cycles until the band's first line for four lines of
4,096 clocks and the memory latency of 300 to 600 cycles. With two buffers
the same runs sent the first line of every band from band 2 on black, 62
lines per eye, because only about 4,790 cycles were left.

2.3 Four Pixels per Clock with Chromatic Spread
-----------------------------------------------

The runs ``perf_p4_both_spread8`` and ``perf_p4_both_spread12_s12`` repeat
the runs of section 2.2 on the same build, window and display timing, with a
uniform vertical chromatic spread of 8 texels at scale 1.0 and of 12 texels
at scale 1.2. Each renders one frame from a cleared cache and is held to
both targets of Interface Specification section 8.8, no underflow line and
an overfetch of at most 1.25. The results per eye are listed below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Spread 8, scale 1.0, eye 0
     - Spread 8, scale 1.0, eye 1
     - Spread 12, scale 1.2, eye 0
     - Spread 12, scale 1.2, eye 1
   * - UNDERFLOW_LINES
     - 2
     - 2
     - 206
     - 215
   * - Black lines seen by the display
     - 2
     - 2
     - 206
     - 215
   * - ABANDONED_BANDS
     - 0
     - 0
     - 26
     - 28
   * - TAG_STALLS
     - 4,506
     - 4,515
     - 90,618
     - 89,901
   * - WALK_IDLE
     - 7,050
     - 7,101
     - 1,892
     - 1,943
   * - Overfetch of the cold frame
     - 1.114
     - 1.116
     - 1.453
     - 1.449
   * - Result
     - missed
     - missed
     - missed
     - missed

The spread 8 columns were measured by ``make test
TESTS=perf_p4_both_spread8`` and the spread 12 columns by ``make test
TESTS=perf_p4_both_spread12_s12``. With the 8-texel spread at scale 1.0,
active lines 0 and 4, the first lines of bands 0 and 1, are sent black on
both eyes, every other line is exact, and the overfetch target is met. A
two-frame run of the same case outside the test list (``build/perf_p4/Vtb``
with the run's arguments and ``+frames=2``) sent lines 0 and 4 black again
in its second frame, whose overfetch was 1.115 and 1.117, so the loss comes
with every frame start and not only with a cleared cache. With the 12-texel spread at scale 1.2 the tag unit holds back
a ready pixel group in about 90,000 cycles per eye, about a third of the
frame's 262,144 clocks of rendering, so most bands are late. 206 and 215
lines per eye are sent black, 13 and 14 abandonments occur, and the
overfetch of 1.453 and 1.449 misses its target. The replay of section 2.5,
which abandons no band, gives 1.601 for eye 0, so the extra reads come from
uneven set use, and the abandoned bands skip some of them. Every line that is
not black is exact. Both runs stay in the test list as known issues.
The figures were measured twice, before and after the band buffers were
changed to take the lowest free buffer and to free the buffer of an ended
band (Interface Specification, section 8.5). Every figure was the same
except WALK_IDLE at 12 texels, whose definition changed with the walker and
which read 1,777 and 1,812 before, and the table gives the second
measurement. On the second design ``perf_p4_throughput`` and
``perf_p4_throughput_s12`` gave the figures of section 2.2 again. Both runs
were measured a third time, on the walker that tests an abandonment one
clock after its pulse (Belfort-ATW Microarchitecture, section 3), and the
table gives that measurement. The same make target on the design just
before that change gave the figures below. At the 8-texel spread, which has no
abandonment, every figure is the same, so the 4,510 TAG_STALLS and the
overfetch of 1.115 of eye 0 in the earlier measurement come from changes
made before the walker's. At the 12-texel spread the abandonments act one
clock later, and eye 1 sends two more lines black and abandons two more
bands.

.. list-table::
   :header-rows: 1

   * - Figure
     - Spread 8, eye 0
     - Spread 8, eye 1
     - Spread 12, eye 0
     - Spread 12, eye 1
   * - UNDERFLOW_LINES
     - 2
     - 2
     - 206
     - 213
   * - ABANDONED_BANDS
     - 0
     - 0
     - 26
     - 26
   * - TAG_STALLS
     - 4,506
     - 4,515
     - 91,570
     - 90,967
   * - WALK_IDLE
     - 7,050
     - 7,101
     - 1,918
     - 1,947
   * - Overfetch of the cold frame
     - 1.114
     - 1.116
     - 1.452
     - 1.459

On the walker with the registered test ``perf_p4_throughput`` and
``perf_p4_throughput_s12`` again gave the figures of section 2.2.
Interface Specification section 8.8 states the four-pixel throughput target
on this window at scale 1.0, so the underflow at scale 1.2 is reported
against the general target of that section.

The black lines at the 8-texel spread come from the read port at the frame
start. A run of ``perf_p4_both_spread8`` with event monitors bound into each
eye gave the cycles below, counted from the frame start. The monitors were
written for this one trace and are not part of the repository, and the
run's counters were those of the table above.

.. list-table::
   :header-rows: 1

   * - Event
     - Eye 0
     - Eye 1
   * - Band 0 claimed
     - 822
     - 820
   * - First group of band 0 taken by the tag unit
     - 897
     - 894
   * - Last group of band 0 taken by the tag unit
     - 9,473
     - 9,484
   * - Line 0 starts
     - 9,314
     - 9,314
   * - Last write of band 0 to the reorder buffer
     - 10,152
     - 10,165
   * - Last group of band 1 taken by the tag unit
     - 13,594
     - 13,600
   * - Line 4 starts
     - 13,970
     - 13,970
   * - Last write of band 1 to the reorder buffer
     - 14,248
     - 14,261

Band 0 finds none of its tiles in the cache, also in a later frame, whose
cache holds the bottom of the window. With the spread its footprint reaches
about four tile rows, so it takes 4,282 and 4,290 misses, about twice as
many as without spread, while band 1 adds 1,315 on eye 0. Every miss is a
single-beat read, and the two eyes share one read port, which issues one
read per clock. The 8,572 misses of band 0 therefore keep the port busy for
the whole 8,579 cycles of its walk. The tag unit holds back the walker in
4,481 and 4,495 of those cycles, because its bank job queues wait for the
miss path, and these are all but 25 and 20 of the frame's TAG_STALLS. The
request queue never filled, and the filter never held back the tag unit.
Band 1's walk can only follow band 0's, and it takes 4,112 cycles for its
4,096 groups. From band 2 on a band is rendered at one group per clock with
no gap and gains about 560 cycles on the display, and band 2 completes 282
cycles before line 8 starts.

Band 0 is claimed once mesh rows 0 and 1 of its eye have arrived. Both eyes
fetch their first four mesh rows (33 beats each) through the same port after
the frame start, and every burst of the run's memory returns 300 to 600
cycles after its request. The cycle in which the rows were ready was not
traced. With the claim at 822 the last of band 0's reads cannot issue before
9,469 cycles, after line 0 at 9,314, and band 0 could complete by line 0
only with a claim before about 350 cycles and read latencies near 300. The
display of these runs starts its first active line 9,312 cycles after the
vsync, which is below LATCH_LEAD0, so slice 0 latches 9 cycles after the
vsync (Interface Specification, section 8.3). The same run with the first
active line one line later, 10,476 cycles after the vsync, sent no black
line on either eye, with an overfetch of 1.115 and 1.116, the same
TAG_STALLS and a LATCH_MAX of 10,008. That run used the perf bench with its
first active line constant raised from 8 to 9 and is not in the test list.

2.4 Tag Bank Releases at Four Pixels per Clock
-----------------------------------------------

A tag bank applies the releases of a request one set per cycle (Interface
Specification, section 10.1), so a four-pixel group whose references reach
many sets of one bank costs that bank as many cycles. The runs
``perf_p4_release_sets3`` and ``perf_p4_release_sets6`` use the build
``perf_p4`` and choose the spread, scale and roll from the set mapping of
that section. Before simulating, each run counts the sets per bank of every
four-pixel group from the model's sample positions and the footprint rule of
section 9.11, and fails when too few groups reach the intended count.

At scale 1.0 and a 15-degree roll the footprint of a group spans at most
five texels in x and three in y per channel, so a channel reaches at most two
by two tiles, one in each bank, and a group at most three sets of one bank. ``perf_p4_release_sets3`` keeps the window, display rate, scale and roll
of section 2.2 and adds a uniform vertical spread of 16 texels, which puts
the three channels of 97.0% of the groups in three sets of one bank. It is
held to both targets of section 8.8. ``perf_p4_release_sets6`` reaches six
sets in one bank in 93.8% and 93.4% of the groups, the most two pairs can
reach, with scale 2.5, a 90-degree roll and a 32-texel spread. These lie
outside the scale and roll of section 8.8, so the run is held to no hang,
every line exact or black, and the counters. It uses a 256-pixel window on
1,200-cycle lines. The results per eye are listed below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Three sets, eye 0
     - Three sets, eye 1
     - Six sets, eye 0
     - Six sets, eye 1
   * - Groups at the intended count
     - 97.0%
     - 97.0%
     - 93.8%
     - 93.4%
   * - UNDERFLOW_LINES
     - 49
     - 17
     - 0
     - 0
   * - ABANDONED_BANDS
     - 2
     - 2
     - 0
     - 0
   * - STEP_STALLS
     - 0
     - 0
     - 32,768
     - 0
   * - TAG_STALLS
     - 40,569
     - 38,961
     - 47,333
     - 27,563
   * - WALK_IDLE
     - 1,035
     - 2,297
     - 16,593
     - 16,497
   * - Overfetch of the cold frame
     - 1.907
     - 1.911
     - 1.000
     - 1.000
   * - Result
     - missed
     - missed
     - pass
     - pass

The three-set columns were measured by ``make test
TESTS=perf_p4_release_sets3`` and the six-set columns by ``make test
TESTS=perf_p4_release_sets6``. Every line that is not black is exact in both
runs. In the three-set run the tag bank checkers report no cycle with a full
release queue, so its black lines and overfetch do not come from the release
rate. The cause is the set mapping (section 2.5), and the run stays in the
test list as a known issue. In the six-set run every pair of eye 0 splits, and the checkers
report a full release queue in 3,172 to 3,744 cycles per bank of eye 0 and
929 to 1,249 of eye 1.

The same count, made by ``build/perf_p4/Vtb`` with the arguments of a run and
``+sets_only``, gives one set in every group of ``perf_p4_throughput``, two
sets in 97.5% and three in 2.5% of the groups of ``perf_p4_both_spread8``,
and three sets in 76.5% and four in 13.2% of the groups of
``perf_p4_both_spread12_s12``, on both eyes.

2.5 Set Conflicts with Chromatic Spread
---------------------------------------

The extra reads of ``perf_p4_release_sets3`` come from the set mapping of
Interface Specification section 10.1, and not from the cache size, the
release timing or the read port. This was found by replaying the model's tile
sequence through the replacement rule outside the simulation. A copy of the
bench's release-set count, not part of the repository, wrote the tiles of
every four-pixel group of the model in walk order (Belfort-ATW
Microarchitecture, section 9.2), and a script replayed them against four
banks of 8-way sets with the last-use order of section 10.1. The replay frees
every reference at once and has no fill latency, so it counts the reads that
the mapping and the replacement order alone cause. It walks every run in the
four-pixel order, also those built with two pixels per clock. Its results for
eye 0 of the run are listed below. Eye 1 differs by less than 0.01.

.. list-table::
   :header-rows: 1

   * - Cache of 8,192 lines
     - Reads
     - Ratio to the 70,967 unique tiles
   * - Mapping and order of section 10.1
     - 135,139
     - 1.904
   * - Mapping of section 10.1, the line used farthest ahead taken first
     - 84,904
     - 1.196
   * - Fully associative, least recently used line taken first
     - 70,967
     - 1.000
   * - Set index tile x / 4 mod S alone, order of section 10.1
     - 70,967
     - 1.000

The replay gives 1.904 against the 1.907 measured, so the release timing and
the fill latency add almost nothing. The tiles that are live in a band, whose
first use lies at or before it and whose last use at or after it, peak at
6,381 on eye 0, and a fully associative cache of 8,192 lines keeps them all.
The sets do not share them evenly. With the 15-degree roll the tile rows of a
band move by about one tile row for every four tile columns, and the reversed
tile row in the set index then scatters the columns of a band over the sets of
a bank as if at random. A set holds 6.2 live tiles on average, but in the
median band 228 of the 1,024 sets hold more than eight, and the fullest set of
the frame holds 16. In a full set the last-use order takes the line used
longest ago, which is one that green last read about two bands earlier and red
is about to read, so most tiles are read twice. Without roll each set receives
exactly one tile of every tile row, and the replay of the same window with no
roll reads every tile once. The second row is the least any replacement order
can read with these sets, and it needs the future use of every line.

The replay of the same window and spread at other rolls is listed below.

.. list-table::
   :header-rows: 1

   * - Roll (degrees)
     - -15
     - -10
     - -5
     - 0
     - 5
     - 10
     - 15
   * - Ratio, 16-texel spread
     - 1.808
     - 1.418
     - 1.296
     - 1.000
     - 1.288
     - 1.413
     - 1.904

With the 8-texel spread of ``perf_p4_both_spread8`` the replay gives 1.113
against 1.114 measured, and 1.094 at -15 degrees. The same conflicts explain
two other runs. ``perf_p4_both_spread12_s12`` replays to 1.601 against 1.453
measured, where its 26 abandoned bands skip reads, and to 1.000 fully
associative. ``perf4096_overfetch_s8`` replays to 1.639 against 1.655 measured
with 4,096 lines, and also to 1.000 fully associative, so that cache is large
enough for its window and loses its reads to the same uneven sets.

The doubled reads also explain the black lines. The replay gives eye 0 1,617
to 2,720 reads in each of bands 1 to 9, where 1,026 are new tiles, so the two
eyes ask for up to about 5,400 reads in a band period of 4,656 cycles from a
port that issues one read per clock. Band 0 needs 6,375 and 6,370 reads from
the cleared cache under any mapping, so with its claim about 820 cycles after
the frame start the last of them cannot issue before about 13,570 cycles,
after line 0 starts at 9,314. A cache that reads every tile once would
therefore still send the first line of band 0 black on both eyes, as the
8-texel run does (section 2.3), and could meet only the overfetch target of
this run.

A copy of the RTL whose banks take the set index from tile x / 4 alone was
built and run outside the repository with the bench and arguments of
``perf_p4_release_sets3``, and it confirmed the replay. It read 0.998 and
0.999 times the unique tiles, below 1 because abandoned bands skip reads, and
TAG_STALLS fell from 40,569 and 38,961 to 8,611 and 8,522. Lines 0 to 7 were
still black on both eyes, because band 0 was incomplete when line 3 started
and bands 0 and 1 were abandoned. Every later line was exact, and the run
still missed the throughput target with 8 underflow lines per eye. The same
copy with the arguments of ``perf_p4_release_sets6`` (90-degree roll) sent
255 and 256 of the 256 lines black, abandoned all 64 bands per eye, read 1.731
and 1.330 times the unique tiles and gave TAG_STALLS of 309,728 and 304,917,
and that run failed its STEP_STALLS check because the abandoned bands were
never walked. With the arguments of ``perf_p4_both_spread12_s12`` it sent 233
lines black on each eye against 206 and 215, abandoned 44 bands per eye
against 26 and 28, and gave TAG_STALLS of 128,731 and 128,502 against about
90,000, with an overfetch of 1.414 on both eyes.

No change within the rules of section 10.1 removes the conflicts, because the
mapping and the replacement order are both fixed there. The organisations
below were replayed in the same way on eye 0. They need a change of the
specification, and each also changes every other figure of section 4.

.. list-table::
   :header-rows: 1

   * - Organisation
     - 16-texel spread, 15 degrees
     - 12-texel spread, scale 1.2
     - 8-texel spread, 4,096 lines
     - 90-degree roll (``perf_p4_release_sets6``)
   * - Section 10.1, 8-way sets
     - 1.904
     - 1.601
     - 1.639
     - 1.000
   * - Set index tile x / 4 mod S alone
     - 1.000
     - 1.710
     - 1.892
     - 4.189
   * - 16-way sets, S = CACHE_LINES / 64
     - 1.139
     - 1.231
     - 1.408
     - 1.000
   * - Twice the lines in 8-way sets
     - 1.045
     - 1.025
     - 1.053
     - 1.000

The replay of the runs that the test list holds to the overfetch target, and
of the runs named above, is listed below for eye 0 under both indexes, next to
the figure measured on the RTL. The column index removes the conflicts of
every run at 2,880 pixels with the default size and of the 4,096-pixel runs
at scale 1.0. It is worse where a band reaches more than S groups of four
tile columns, as in the 4,096-line cache at 2,880 pixels and scale 1.2 and at
4,096 pixels and scale 1.2 with a spread, and where the roll is 90 degrees.

.. list-table::
   :header-rows: 1

   * - Run
     - Measured
     - Replay, section 10.1
     - Replay, column index
   * - ``perf_overfetch_s0``
     - 1.001
     - 1.001
     - 1.000
   * - ``perf_overfetch_s2``
     - 1.003
     - 1.003
     - 1.000
   * - ``perf_overfetch_s8``
     - 1.055
     - 1.053
     - 1.000
   * - ``perf_overfetch_ramp``
     - 1.015
     - 1.015
     - 1.000
   * - ``perf_both_edge8``
     - 1.009
     - 1.008
     - 1.000
   * - ``perf_both_s8_ramp``
     - 1.160
     - 1.159
     - 1.000
   * - ``perf_both_s8_pitch``, ``perf_both_s8_yaw``, ``perf_both_s8_combined``
     - 1.000
     - 1.000
     - 1.000
   * - ``perf_w4096_overfetch``
     - 1.006
     - 1.005
     - 1.000
   * - ``perf4096_overfetch_s0``
     - 1.027
     - 1.026
     - 1.000
   * - ``perf4096_overfetch_s2``
     - 1.073
     - 1.073
     - 1.015
   * - ``perf4096_overfetch_s8``
     - 1.655
     - 1.639
     - 1.892
   * - ``perf4096_overfetch_ramp``
     - 1.125
     - 1.122
     - 1.000
   * - ``perf_p4_throughput``
     - 1.002
     - 1.002
     - 1.000
   * - ``perf_p4_both_spread8``
     - 1.114
     - 1.113
     - 1.000
   * - ``perf_p4_both_spread12_s12``
     - 1.453
     - 1.601
     - 1.710
   * - ``perf_p4_release_sets3``
     - 1.907
     - 1.904
     - 1.000
   * - ``perf_p4_release_sets6``
     - 1.000
     - 1.000
     - 4.189

The column index holds a band's rows of one tile column in one set, which is
exact while a band reaches no more than eight tile rows of a column and no
more than S groups of four tile columns, but it puts a steep band into few
sets. The 4,096-line column gives each organisation at that size, and the
last row gives the default 8,192 lines there.

Set indexes that stay as cheap as that of section 10.1 were replayed in the
same way on eye 0 of every dump, at both cache sizes. Each takes the group of
four tile columns c (tile x / 4) and the tile row r (tile y), and the set is
taken modulo S. The bank stays (tile x + 2 tile y) mod 4, which puts every 2
by 2 block of tiles in four banks. The only change to the bank that keeps this
is a term 2 h(c), with h any one-bit function of c. Adding bit 0 of c, or
the bit of c just above the set index, to the index of section 10.1 or to c +
9r changed no ratio by more than 0.05 on the 12 dumps tried, so the tables
keep the bank of section 10.1. Bit 0 of c lowered the most tiles that one
bank receives in a group at the 90-degree roll of ``perf_p4_release_sets6``
from 5.84 to 4.85 on average, which the replay does not turn into reads. The
candidates and their logic in front of the tag RAM address are listed below.

.. list-table::
   :header-rows: 1

   * - Candidate
     - Set
     - Logic in front of the set address
   * - Section 10.1
     - c XOR r with its log2(S) bits reversed
     - log2(S) two-input XOR gates
   * - Column
     - c
     - None
   * - Skew c + 9r
     - c + 9r mod S
     - Adder of three log2(S)-bit operands (c, r, r shifted left by 3)
   * - Skew 5c + r
     - 5c + r mod S
     - Adder of three operands (c, c shifted left by 2, r)
   * - Skew 3c - r
     - 3c - r mod S
     - Adder of three operands (c, c shifted left by 1, r inverted, carry in)
   * - Rotation
     - c XOR r rotated left by 5 bits within log2(S) bits
     - log2(S) two-input XOR gates, as section 10.1

The adders were not synthesized, so their timing at 450 MHz is not known.
Other functions were first replayed on 14 of the dumps and dropped. These were
c + m r for odd m from -7 to 7, 3c + r, 5c - r, c XOR 3r, c XOR 5r, c XOR the
carry-less products of r with 3 and 5, and r rotated by 1, 3 or 4 bits. Each
of them except c + 5r read more than section 10.1 on at least one of the 14,
and c + 5r read 4.651 at a roll of -1.59 degrees, against 1.065. Rotations by
2, 6 and 7 bits were replayed later on 14 dumps, those where the
rotation by 5 bits reads the most against section 10.1 or the least. Each
read more than section 10.1 on at least one of them, the rotation by 2 bits
4.340 at -3.5 degrees against 2.080.

The replay of every dump at 8,192 lines, and of the 2,880-pixel dumps at
4,096 lines, is listed below as reads per unique tile. A row without a run
name gives what differs from the conditions of section 1 (2,880 pixels) or
from those of ``perf_p4_throughput`` (4,096 pixels). The last column is a
fully associative cache of the same size that takes the least recently used
line.

.. list-table::
   :header-rows: 1

   * - Run
     - Section 10.1
     - Column
     - c + 9r
     - 5c + r
     - 3c - r
     - Rotation
     - Fully associative
   * - ``perf_overfetch_s0``
     - 1.001
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - ``perf_overfetch_s2``
     - 1.003
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - ``perf_overfetch_s8``
     - 1.053
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.001
     - 1.000
   * - ``perf_overfetch_ramp``
     - 1.015
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - ``perf_both_edge8``
     - 1.008
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - ``perf_both_s8_ramp``
     - 1.159
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - ``perf_both_s8_pitch``
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - ``perf_both_s8_yaw``
     - 1.000
     - 1.000
     - 1.323
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - ``perf_both_s8_combined``
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - 2,880 pixels, 8-texel spread, -15 degrees
     - 1.044
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.001
     - 1.000
   * - 2,880 pixels, 12-texel spread
     - 1.198
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.006
     - 1.000
   * - 2,880 pixels, no spread, 90 degrees
     - 1.000
     - 1.641
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - ``perf_w4096_overfetch``
     - 1.005
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - ``perf4096_overfetch_s0``
     - 1.026
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.010
     - 1.000
   * - ``perf4096_overfetch_s2``
     - 1.073
     - 1.015
     - 1.000
     - 1.000
     - 1.007
     - 1.032
     - 1.000
   * - ``perf4096_overfetch_s8``
     - 1.639
     - 1.892
     - 1.198
     - 1.276
     - 1.310
     - 1.524
     - 1.000
   * - ``perf4096_overfetch_ramp``
     - 1.122
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.006
     - 1.000
   * - 4,096 lines, ``perf_both_edge8``
     - 1.172
     - 1.207
     - 1.005
     - 1.023
     - 1.076
     - 1.129
     - 1.000
   * - 4,096 lines, ``perf_both_s8_ramp``
     - 1.975
     - 1.866
     - 1.297
     - 1.324
     - 1.357
     - 1.470
     - 1.005
   * - 4,096 lines, ``perf_both_s8_pitch``
     - 1.000
     - 1.028
     - 1.021
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - 4,096 lines, ``perf_both_s8_yaw``
     - 1.021
     - 1.356
     - 1.379
     - 1.002
     - 1.005
     - 1.022
     - 1.000
   * - 4,096 lines, ``perf_both_s8_combined``
     - 1.043
     - 1.020
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - 4,096 lines, 8-texel spread, -15 degrees
     - 1.550
     - 1.991
     - 1.251
     - 1.416
     - 1.391
     - 1.611
     - 1.000
   * - 4,096 lines, 12-texel spread
     - 2.525
     - 3.072
     - 2.276
     - 2.295
     - 2.229
     - 2.409
     - 4.238
   * - 4,096 lines, no spread, 90 degrees
     - 1.000
     - 1.641
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - ``perf_p4_throughput``
     - 1.002
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - ``perf_p4_both_spread8``
     - 1.113
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.005
     - 1.000
   * - ``perf_p4_both_spread12_s12``
     - 1.601
     - 1.710
     - 1.015
     - 1.050
     - 1.294
     - 1.236
     - 1.000
   * - ``perf_p4_release_sets3``
     - 1.904
     - 1.000
     - 1.034
     - 1.000
     - 1.000
     - 1.205
     - 1.000
   * - ``perf_p4_release_sets6``
     - 1.000
     - 4.189
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - 4,096 pixels, 8-texel spread, -15 degrees
     - 1.094
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.006
     - 1.000
   * - 4,096 pixels, 8-texel spread, -5 degrees
     - 1.022
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.002
     - 1.000
   * - 4,096 pixels, 8-texel spread, 5 degrees
     - 1.026
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.003
     - 1.000
   * - 4,096 pixels, 8-texel spread, 30 degrees
     - 1.068
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.012
     - 1.000
   * - 4,096 pixels, 12-texel spread, scale 1.2, -15 degrees
     - 1.544
     - 1.753
     - 1.074
     - 1.149
     - 1.050
     - 1.260
     - 1.000
   * - 4,096 pixels, no spread, 45 degrees
     - 1.139
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - 4,096 pixels, no spread, 90 degrees
     - 1.000
     - 1.969
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000

A fully associative cache that takes the least recently used line is no bound
once the live tiles of a band outgrow it. At 4,096 lines the 4,096-pixel
dumps with a spread read up to 5.632 times the unique tiles under the
candidates and 2.824 to 5.748 times fully associative, so the 4,096-pixel
dumps are left out of the table at that size.

Each skew maps every tile along one direction of the buffer to the same set.
That direction is the shortest (dc, dr) with a dc + b dr = 0 mod S, which is
(9, -1) for c + 9r, (1, -5) for 5c + r and (1, 3) for 3c - r. A band whose
rows run along that direction fills few sets, and the reads rise several
times. With tiles of 4 by 4 texels the rolls are -1.59, -51.34 and 36.87
degrees. The index of section 10.1 has no such direction, but it loads the
sets of a band as if at random. The roll was therefore swept with the
arguments of ``perf_p4_release_sets3`` (4,096 pixels, scale 1.0, 16-texel
spread, 8,192 lines), and the replay is listed below.

.. list-table::
   :header-rows: 1

   * - Roll (degrees)
     - Section 10.1
     - Column
     - c + 9r
     - 5c + r
     - 3c - r
     - Rotation
     - Fully associative
   * - -90
     - 1.019
     - 5.565
     - 1.000
     - 1.000
     - 1.000
     - 1.022
     - 1.000
   * - -75
     - 1.825
     - 5.734
     - 1.218
     - 1.383
     - 1.181
     - 1.204
     - 1.000
   * - -60
     - 1.603
     - 5.275
     - 1.131
     - 1.000
     - 1.117
     - 2.344
     - 1.000
   * - -51.34
     - 1.454
     - 4.517
     - 1.720
     - 5.875
     - 2.214
     - 1.504
     - 1.000
   * - -45
     - 3.311
     - 3.829
     - 1.052
     - 3.456
     - 1.035
     - 1.201
     - 1.000
   * - -36.87
     - 1.628
     - 2.068
     - 1.113
     - 1.350
     - 1.047
     - 1.300
     - 1.000
   * - -30
     - 1.594
     - 1.440
     - 1.028
     - 1.532
     - 1.151
     - 1.264
     - 1.000
   * - -20
     - 1.572
     - 1.000
     - 1.094
     - 1.198
     - 1.083
     - 1.291
     - 1.000
   * - -15
     - 1.808
     - 1.000
     - 1.029
     - 1.000
     - 1.000
     - 1.230
     - 1.000
   * - -12.5
     - 1.203
     - 1.000
     - 1.003
     - 1.004
     - 1.000
     - 1.233
     - 1.000
   * - -10
     - 1.418
     - 1.000
     - 1.030
     - 1.075
     - 1.000
     - 1.181
     - 1.000
   * - -7.5
     - 1.757
     - 1.000
     - 1.000
     - 1.053
     - 1.008
     - 1.071
     - 1.000
   * - -5
     - 1.296
     - 1.000
     - 1.062
     - 1.375
     - 1.077
     - 1.081
     - 1.000
   * - -3.5
     - 2.080
     - 1.000
     - 1.429
     - 1.007
     - 1.069
     - 1.090
     - 1.000
   * - -2.86
     - 1.136
     - 1.000
     - 1.000
     - 1.026
     - 1.039
     - 1.023
     - 1.000
   * - -2.5
     - 1.174
     - 1.000
     - 2.705
     - 1.324
     - 1.097
     - 1.041
     - 1.000
   * - -2.05
     - 1.113
     - 1.000
     - 4.575
     - 1.013
     - 1.079
     - 1.011
     - 1.000
   * - -1.59
     - 1.065
     - 1.000
     - 5.460
     - 1.000
     - 1.071
     - 1.019
     - 1.000
   * - -1
     - 1.009
     - 1.000
     - 4.566
     - 1.298
     - 1.037
     - 1.006
     - 1.000
   * - -0.5
     - 1.000
     - 1.000
     - 2.757
     - 1.000
     - 1.027
     - 1.000
     - 1.000
   * - 0
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - 0.5
     - 1.000
     - 1.000
     - 1.688
     - 1.014
     - 1.000
     - 1.000
     - 1.000
   * - 1
     - 1.010
     - 1.000
     - 1.267
     - 1.044
     - 1.000
     - 1.007
     - 1.000
   * - 1.59
     - 1.062
     - 1.000
     - 1.000
     - 1.120
     - 1.000
     - 1.022
     - 1.000
   * - 2
     - 1.091
     - 1.000
     - 1.185
     - 1.015
     - 1.000
     - 1.012
     - 1.000
   * - 2.5
     - 1.172
     - 1.000
     - 1.075
     - 1.072
     - 1.000
     - 1.040
     - 1.000
   * - 2.86
     - 1.090
     - 1.000
     - 1.000
     - 1.038
     - 1.000
     - 1.022
     - 1.000
   * - 3.5
     - 2.011
     - 1.000
     - 1.045
     - 1.022
     - 1.013
     - 1.105
     - 1.000
   * - 5
     - 1.288
     - 1.000
     - 1.019
     - 1.037
     - 1.029
     - 1.088
     - 1.000
   * - 7.5
     - 1.901
     - 1.000
     - 1.090
     - 1.005
     - 1.092
     - 1.088
     - 1.000
   * - 10
     - 1.413
     - 1.000
     - 1.010
     - 1.060
     - 1.290
     - 1.168
     - 1.000
   * - 12.5
     - 1.164
     - 1.000
     - 1.012
     - 1.078
     - 1.132
     - 1.234
     - 1.000
   * - 15
     - 1.904
     - 1.000
     - 1.034
     - 1.000
     - 1.000
     - 1.205
     - 1.000
   * - 20
     - 1.543
     - 1.000
     - 1.000
     - 1.017
     - 1.671
     - 1.284
     - 1.000
   * - 30
     - 1.573
     - 1.036
     - 1.238
     - 1.071
     - 3.401
     - 1.239
     - 1.000
   * - 36.87
     - 1.825
     - 1.524
     - 1.234
     - 1.750
     - 6.044
     - 1.445
     - 1.000
   * - 45
     - 3.298
     - 2.605
     - 1.135
     - 1.055
     - 3.522
     - 1.167
     - 1.000
   * - 51.34
     - 1.456
     - 3.666
     - 1.001
     - 1.093
     - 2.172
     - 1.528
     - 1.000
   * - 60
     - 1.614
     - 4.708
     - 5.404
     - 1.000
     - 1.000
     - 2.196
     - 1.000
   * - 75
     - 1.715
     - 5.696
     - 1.129
     - 1.044
     - 1.104
     - 1.260
     - 1.000
   * - 90
     - 1.019
     - 5.565
     - 1.000
     - 1.000
     - 1.000
     - 1.023
     - 1.000

No candidate reads no more than section 10.1 on every run. The rotation needs
the same logic as section 10.1 and reads no more on any run at 8,192 lines
with a roll of up to 15 degrees, the range of Interface Specification section
8.8. Its worst ratio there is 1.261 (4,096 pixels, 12-texel spread, scale 1.2,
-15 degrees), which is above the overfetch target of 1.25, against 2.080 for
section 10.1 at -3.5 degrees. It reads more than section 10.1 at 8,192 lines
at rolls of 51.34, 60 and 90 degrees of either sign (2.344 against 1.603 at
-60 degrees), and at 4,096 lines on five runs with a roll of up to 15 degrees
(1.611 against 1.550 with the 8-texel spread at -15 degrees). Skew 3c - r
reads up to 0.028 more than section 10.1 at rolls of -0.5 to -1.59 degrees,
and more at every swept roll from 20 to 51.34 degrees, up to 6.044 at 36.87
degrees. Skew c + 9r reads up to 5.460 between -0.5 and -2.5 degrees, and 5c +
r reads 1.375 at -5 degrees and 5.875 at -51.34 degrees. The rotation is
therefore the best candidate within the range of section 8.8, but none is no
worse than section 10.1 everywhere. Changing the index needs a change of
section 10.1 and a new measurement of every overfetch figure.

Eye 1 of the 26 dumps at 8,192 lines with a roll of up to 15 degrees, other
than the sweep, was replayed under section 10.1, 3c - r and the rotation. The
rotation again read no more than section 10.1 on any of them, at most 1.263.
Eye 1 of the sweep was not replayed.

These are replay figures, with every reference freed at once and no
fill latency, so they show only what the index and the replacement order
cause. No RTL with any of these candidates was built. The dumps were written
by a copy of the bench's release-set count (the roll sweep ran the ``perf_p4``
bench with the arguments of ``perf_p4_release_sets3``, another +roll and
+sets_only), and that copy and the replay scripts are not in the repository,
so no make target reproduces these figures.

3. Late Latch
=============

The requirement is at most 10,200 cycles from a slice's latch to the first
pixel of the slice. The run ``perf_latch`` submits a new buffer before every
frame, so each frame starts with a cleared cache, and ramps the roll from 13.5
to 15 degrees across the slices. The measured figure takes the latch cycle
from the latch rule (Interface Specification, section 8.3) and the first beat
of the slice's first left-eye line from the display. LATCH_LAST is read after
every slice's first line has started. The results over 24 slices are listed
below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slice 0
     - Slices 1 to 7
     - Measured by
   * - Latch to first beat, measured
     - 10,007
     - 9,207
     - ``make test TESTS=perf_latch``
   * - LATCH_LAST
     - 10,008
     - 9,208
     - ``make test TESTS=perf_latch``
   * - LATCH_MAX at the end of the run
     - 10,008
     - 10,008
     - ``make test TESTS=perf_latch``

The target is met, with 192 cycles to spare on slice 0. The first beat of a
line is taken seven cycles after its line-start pulse. LATCH_LAST reads one
cycle more than the measured distance on every slice, which is consistent
with counting the latch cycle itself. The run accepts a difference of zero or
one cycle, because the specification does not say which of the two cycles is
counted.

4. Overfetch
============

The requirement is at most 1.25 times the unique 64-byte lines touched. The
overfetch runs render one frame after reset, so the frame starts with a
cleared cache, and compare FRAME_BYTES with the bytes of the unique tiles
that the reference model reads for the frame (64 bytes a tile, 128 for
RGBA16F). The runs of section 2.1 check the same ratio on their cold frame.
The ratios are listed below, with a 15-degree roll unless a case names
another delta.

.. list-table::
   :header-rows: 1

   * - Case
     - Eye 0
     - Eye 1
     - Measured by
   * - No spread
     - 1.001
     - 1.001
     - ``make test TESTS=perf_overfetch_s0``
   * - Spread of 2 texels
     - 1.003
     - 1.003
     - ``make test TESTS=perf_overfetch_s2``
   * - Spread of 8 texels
     - 1.055
     - 1.049
     - ``make test TESTS=perf_overfetch_s8``
   * - No spread, roll ramped from 13.5 to 15 degrees across the slices
     - 1.015
     - 1.015
     - ``make test TESTS=perf_overfetch_ramp``
   * - Spread ramped from 0 at the centre to 8 texels at the edge
     - 1.009
     - 1.009
     - ``make test TESTS=perf_both_edge8``
   * - Spread of 8 texels, roll ramped from 13.5 to 15 degrees across the
       slices
     - 1.160
     - 1.155
     - ``make test TESTS=perf_both_s8_ramp``
   * - Spread of 8 texels, -15-degree pitch at the top, no roll
     - 1.000
     - 1.000
     - ``make test TESTS=perf_both_s8_pitch``
   * - Spread of 8 texels, 15-degree yaw, no roll
     - 1.000
     - 1.000
     - ``make test TESTS=perf_both_s8_yaw``
   * - Spread of 8 texels, roll, pitch and yaw combined at the top
     - 1.000
     - 1.000
     - ``make test TESTS=perf_both_s8_combined``
   * - No spread, ARREADY stalls and R gaps
     - 1.001
     - 1.001
     - ``make test TESTS=perf_both_stalls``
   * - No spread, RGBA16F
     - 1.001
     - 1.001
     - ``make test TESTS=perf_both_16f``

The runs ``perf_throughput``, ``perf_latch`` and the four
``perf_overfetch`` runs above were repeated on the RTL of commit 5fa76d7, in
which the tag banks register their allocations, test the miss window one
cycle ahead and choose the tag RAM port from registers. The roll columns of
section 2, the figures of section 3 and the first four rows above were the
same as before, except eye 1 of the 8-texel spread, which went from 1.050 to
1.049. The other runs of this document were not repeated.

The target is met in every case. The victim order by last-use band keeps
the lines of the leading channel until the trailing channel has read them,
so the worst case, the uniform 8-texel spread with the roll ramped across the
slices, gives 1.160 and 1.155. Before that order was built, the same cases
gave 1.352 and 1.346 (``perf_overfetch_s8``) and 1.462 and 1.465
(``perf_both_s8_ramp``). The warm second frame of ``perf_throughput_s8``,
which keeps the cache of the first, reads 1.053 and 1.050 times its unique
tiles. That figure is reported and not checked (section 8). The frames of
``perf_latch`` give 1.015 on both eyes.

4.1 Window of 4,096 Pixels
--------------------------

The run ``perf_w4096_overfetch`` uses a build with MAX_WIDTH 4,096 and the
other parameters at their defaults, through ``dv/top/perf_w4096/test.f``. Its
window is 4,096 pixels by 256 lines, centred on a square panel of 4,096 lines,
with lines of 2,420 cycles, which keeps the default panel's ratio of line
period to active width. The buffer is 4,916 by 4,916 texels of RGBA8 UNORM at
scale 1.2, the roll is 15 degrees and there is no spread. The figures are
listed below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Eye 0
     - Eye 1
     - Measured by
   * - Overfetch of the cold frame
     - 1.006
     - 1.005
     - ``make test TESTS=perf_w4096_overfetch``
   * - UNDERFLOW_LINES, reported only
     - 0
     - 0
     - ``make test TESTS=perf_w4096_overfetch``

The run holds the overfetch target, which applies at every active width up
to MAX_WIDTH (Interface Specification, section 8.8). The run does not check the throughput,
because its line period was chosen for the run and not taken from a specified
panel.

5. Overfetch with a 4,096-Line Cache
====================================

The same four cases were run on a build with CACHE_LINES 4,096, the previous
default, through ``dv/top/perf4096/test.f``. These figures are reported for
comparison and are not a target of the default build. They are listed below.

.. list-table::
   :header-rows: 1

   * - Case
     - Eye 0
     - Eye 1
     - Measured by
   * - No spread
     - 1.027
     - 1.025
     - ``make test TESTS=perf4096_overfetch_s0``
   * - Spread of 2 texels
     - 1.073
     - 1.072
     - ``make test TESTS=perf4096_overfetch_s2``
   * - Spread of 8 texels
     - 1.655
     - 1.659
     - ``make test TESTS=perf4096_overfetch_s8``
   * - No spread, roll ramped from 13.5 to 15 degrees across the slices
     - 1.125
     - 1.123
     - ``make test TESTS=perf4096_overfetch_ramp``

At 4,096 lines the ratio exceeds 1.25 with a spread of 8 texels (1.655 and
1.659), so that run fails its check and is listed as a known issue. The
replay of section 2.5 gives 1.639 for eye 0 of this case and 1.000 for a fully
associative cache of the same size, so the loss comes from uneven set use.

6. Geometric Accuracy
=====================

The requirement is 0.25 texel between each sample that reads the eye buffer
and its double-precision reprojection (Interface Specification, section
9.14). The runs ``top_accuracy_c16``, ``top_accuracy_c32`` and
``top_accuracy_c64`` compute the model's sample positions on the full 2,880
by 2,880 panel at scale 1.2 with barrel meshes and aberration, over every pose
of the pose set. Each run covers 99,532,800 valid channel samples. The figures
are listed below.

.. list-table::
   :header-rows: 1

   * - Cell
     - Worst, samples that read the buffer
     - Worst, all samples
     - Measured by
   * - 16
     - 0.061 texel
     - 0.374 texel
     - ``make test TESTS=top_accuracy_c16``
   * - 32
     - 0.053 texel
     - 0.248 texel
     - ``make test TESTS=top_accuracy_c32``
   * - 64
     - 0.063 texel
     - 0.358 texel
     - ``make test TESTS=top_accuracy_c64``

The target is met with every cell size. The all-sample figures of 0.374 and
0.358 texel were earlier held against the target and failed it. They no
longer count, because every sample above 0.25 texel lies at the far panel
corners with its footprint wholly outside the buffer, where the pixel takes
the border color whatever the sample position.

7. Simulation Limits
====================

The ``perf`` test binds every checker of the top-level test. On a shared and
heavily loaded machine the runs of sections 2 to 5 simulated 1,470 to 5,510
cycles per second. A one-frame run of 462,842 cycles took 84 to 320 seconds
and a three-frame run of 1,374,042 cycles about 430 seconds, against the
900-second limit of a single run. The runs of sections 2.1 and 4.1 simulated
1,427 to 6,637 cycles per second and took 114 to 617 seconds each, the
two-frame ``perf_throughput_s8`` being the longest. The runs of section 2.2
simulated 490 and 519 cycles per second with two band buffers, and 613 and
1,926 in the second measurement with three. The runs of section 2.3
simulated 317,050 cycles each, at 3,201 and 3,135 cycles per second (99 and
101 seconds) in the first measurement and at 1,783 and 3,794 (178 and 84
seconds) in the second. The same runs simulate
faster on an idle machine, but no rate on an idle machine was measured with
every checker bound.

8. Not Measured
===============

The test list holds no measured run in RGBA8 sRGB or RGB10A2, at the other
parameter values of the sweep except MAX_WIDTH 4,096 and PIX_PER_CLK 4, of
throughput at MAX_WIDTH 4,096 with two pixels per clock, or of RGBA16F with a
chromatic spread. The overfetch checks
hold only frames that start with a cleared cache, so a frame that keeps the cache of the previous one is reported and not
checked. The figures above therefore say nothing about those cases.
