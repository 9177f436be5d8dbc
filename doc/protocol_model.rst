.. =============================================================================
.. protocol_model.rst: Murphi models of the fetch-ahead cache protocol
.. =============================================================================

=====================================
Fetch-Ahead Cache Protocol Models
=====================================

1. Models
=========

Two Murphi models check the fetch-ahead cache protocol of one eye at the
smallest size at which requests collide. They are run with rumur, and their C
output is compiled with ``-O2 -mcx16``.

The message model (``model/bat_cache_msg.m``) follows pixel pairs from the
mapper to the filter. It covers lookups in lane order, way allocation with
reference counts, miss numbering at allocation, miss issue after any number
of lost arbitration rounds, fills returning in any order with or without an
error response, the frontier, filter pops, releases carried in requests,
replacement, the run closed on the last pair of a band, and a walker stop at
any point of a band. A stop is followed by an empty pair marked last of band,
which releases every run still open, including runs opened by the lookups of
the pair that was cut. A fill for a slot that is not waiting for it, a release
of a slot with no reference, and a filter read of a pending slot or of a slot
holding another tile are errors.

The pipeline model (``model/bat_tag_pipe.m``) follows one tag bank clock by
clock. Stage 1 reads the set from the tag and count RAM, and stage 2 compares,
allocates and writes back. The RAM returns the old word when a write and a
read of the same set meet in one cycle. In each cycle a new lookup may be
queued, the filter may release the oldest reference held, and a fill may
complete. Between two clocks a band may end. Valid and pending are reset
flops and are seen at once. Each way keeps the bands since its last use,
saturating at 1, and a miss takes a free invalid way first, then a free way
of the largest age. The
only stalls are the ones the architecture states: a lookup waits when no way
is free or when the count is at its maximum, and it then reads the set again.

2. Sizes
========

The table below gives the sizes used in both models.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Message model
     - Pipeline model
   * - Sets and ways
     - 1 set of 2 ways
     - 1 set of 2 ways
   * - Tiles
     - 3
     - 3
   * - Lanes in the bank
     - 2
     - lookups in one stream
   * - Request queue
     - 3 entries
     - 3 references held
   * - Fills in flight
     - 2
     - any pending line
   * - Largest reference count
     - 2
     - 3
   * - Lookup queue at the bank
     - none, one lookup at a time
     - 2 entries
   * - Bands since last use
     - not modelled
     - 0 or 1

Ways, tiles and trackers are declared as scalarsets, so rumur reduces states
that differ only by a permutation of them.

3. Decisions
============

The points below were not fixed by the architecture and were decided for the
models.

1. Miss numbers are held relative to the frontier. A number that would reach
   the window of (queue entries + 1) x lanes + 1 is an error. The model passes,
   which shows that the misses ahead of the frontier never exceed one per lane
   for each queued request and the pair being looked up. For the engine this
   bound is 12 x (REQ_DEPTH + 1), which is 12,300 at the default and fits the
   half range of a 16-bit serial number.
2. A request's stamp is the miss counter at its creation, and the filter pops
   it once the frontier has reached the stamp.
3. A lookup that hits a line filled after an error response is treated as a
   miss, so the failed line is never hit again. It serves the requests already
   queued for it and is replaced once its count is zero.
4. A lookup that waits keeps the references already taken by the earlier
   lanes of its pair.
5. The filter releases references in request order. In the pipeline model the
   oldest reference held is released first. The bank registers releases for a
   cycle before they reach the counts, which the model covers as a release
   made one cycle later.
6. In the pipeline model the count update is one of three variants, chosen by
   the constant VARIANT. Variant 0 is the architecture as written, where the
   lookup write-back and the filter release each write the count they read.
   Variant 1 merges both into one count write per cycle, but stage 2 still
   uses the set as read in stage 1. Variant 2 merges the writes and bypasses
   the stage 1 read, so stage 2 works on the current counts and tags.
7. Only variant 2, the built one, takes its victim by age and can end a
   band. Variants 0 and 1 take the first free way, as before, so that their
   counterexamples stay those of the count update.

4. Not Modelled
===============

The models leave out the parts below.

* The mapper's footprint split for large steps. Each request holds at most
  one tile per lane, which the split guarantees.
* The message model allocates any free way, which covers every choice the
  victim order can make. The stamp's wrap after 32 bands is not modelled.
* The tag RAM's row buffer. With one set the buffer always matches the
  lookup's set, so the model would not reach its write-back. The buffer is
  checked by the tag bank proof (``a_watch_tag``) at two sets and by the
  stage-1 tag check of ``bat_tag_bank_chk`` in every tag run.
* More than one set or bank, lanes of different channels sharing one lookup,
  and the fixed order between banks when misses are numbered in one cycle.
* The absolute miss number and its wrap, which are replaced by the window
  check of decision 1.
* Data values. A read is checked against the tile that its request expects.
* The pipeline model has no mapper and no request queue. Its lookups arrive
  as a stream and each one takes a reference until it is released.

5. Invariants
=============

The models check the invariants below in every reachable state.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Message model
     - Pipeline model
   * - A referenced line is never replaced
     - yes
     - yes
   * - An open run keeps its line with a nonzero count
     - yes
     - not modelled
   * - Every count equals the references held by open runs and queued
       releases, so no reference leaks and none is lost
     - yes
     - yes
   * - A pending line has exactly one miss in flight, and every fill returns
       once into its own slot
     - yes
     - not modelled
   * - The filter reads only filled lines holding the expected tile
     - yes, in the pop rule
     - not modelled
   * - A queued stamp never runs ahead of the miss counter
     - yes
     - not modelled
   * - A miss takes a free invalid way, else the free way of the largest age
     - not modelled
     - yes, in the clock rule
   * - A miss waits only while no way of its set is free
     - not modelled
     - yes, in the clock rule
   * - No deadlock
     - yes, with and without stops
     - not applicable, the clock rule is always enabled

The deadlock check of rumur only reports a state in which no rule can fire.
A mid-band stop can fire in almost every state, so the message model is also
run with stops disabled (constant STOPS), where a wait that can never end is
reported.

6. Results
==========

The results below were produced by ``make model``.

Each run is listed with the states rumur explored and its time on one
machine of 8 cores. A run that does not finish within 300 seconds fails.

.. list-table::
   :header-rows: 1

   * - Run
     - Configuration
     - Result
     - States
     - Time
   * - cache_msg
     - Message model, mid-band stops enabled
     - no error
     - 2,826,308
     - 136 s
   * - cache_msg_nostop
     - Message model, stops disabled
     - no error, no deadlock
     - 1,057,778
     - 29 s
   * - tag_pipe_v0
     - Pipeline model, variant 0
     - counterexample: a release and a lookup write one count in the same
       cycle
     - 289
     - below 1 s
   * - tag_pipe_v1
     - Pipeline model, variant 1
     - counterexample: stage 2 allocated a way that is referenced or pending
     - about 500
     - below 1 s
   * - tag_pipe_v2
     - Pipeline model, variant 2, with line ages and the victim order
     - no error
     - 1,276,400
     - 61 s

``make model`` passes when the two message runs and variant 2 find no error
and variants 0 and 1 end on the counterexample listed. The runs of variants
0 and 1 show that the model detects both hazards of section 7.

7. Findings
===========

The pipeline model as written (variant 0) fails. A lookup in stage 2 and a
release from the filter can write the count of one line in the same cycle,
and each writes the value it read, so one of the two updates is lost.

With one merged count write (variant 1) the model still fails. A lookup in
stage 2 uses the set as read in stage 1, one cycle earlier. The allocation
or count increment of the lookup ahead of it, and a release in between, are
not seen. Two back-to-back misses can then allocate the same way, and a
later release can free a line that is still referenced.

Variant 2 passes. The tag unit must therefore update each count once per
cycle with the sum of its lookup increment and its release decrement, and
stage 2 must see the write-back of the previous lookup and the releases
made since its read, either by a bypass or by holding a lookup that follows
one to the same set.
