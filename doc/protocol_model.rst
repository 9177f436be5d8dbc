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
clock through the lookup and release pipelines of the Belfort-ATW
Microarchitecture, sections 4.3 to 4.6. The issue stage reads the use RAM
(acquire counts and stamps) and the release view RAM at the set of the next
lookup, or at the set of stage 1 in a clock after stage 1 waited. Stage 1
takes the use word and the release word from the forward registers when
stage 1 or R1 wrote the set in the read clock, else from the RAM words. In
the first clock after it waited its words are undefined and it decides
nothing, and a lookup does not issue in a clock that re-reads or that
writes the row of an allocation. A RAM word read in a clock that writes its
set is never used, and the model reports it if it is. Stage 1 forms each way's count as
(acquire - release) modulo the counter range, chooses the hit or the victim
in the order of section 4.1 and writes the whole use word back. The filter pops the oldest request once its
line is filled and every bank has room for its releases, counting the push
of that cycle. The releases arrive at the bank a cycle later, wait in the
release queue, and R0 and R1 read, add and write the release word, with the
word of the previous R1 forwarded. After reset the bank clears its RAMs
before it takes a job. Jobs, fills with or without an error, band ends and
the valid clear of a frame that takes a new buffer occur between two clocks,
which is the same as at the clock edge before. The only stalls are the ones
the microarchitecture states: a lookup issues only with a result place kept
for it, and in stage 1 waits for room in its count on a hit, and for a free
way, room in the miss queue and an open miss window on a miss.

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
     - 2 requests, one lookup each
   * - Fills in flight
     - 2
     - any pending line
   * - Largest reference count
     - 2
     - 3 (2-bit counters), 1 or 2 references per lookup
   * - Release queue
     - not modelled
     - 2 entries
   * - Lookup queue at the bank
     - none, one lookup at a time
     - 1 job of one lookup
   * - Band sequence
     - not modelled
     - 1 bit, or none

Ways, tiles and trackers are declared as scalarsets in the message model, so
rumur reduces states that differ only by a permutation of them. In the
pipeline model only the tiles are, because the rotation orders the ways.

The pipeline model runs in the three configurations below, because ages
together with two references per lookup ran past five minutes.

.. list-table::
   :header-rows: 1

   * - Run
     - References per lookup
     - Band sequence
     - Release lanes in a second set
   * - tag_pipe
     - 1 or 2
     - none, every line has age 0
     - no
   * - tag_pipe_ages
     - 1
     - 1 bit
     - no
   * - tag_pipe_sets
     - 1
     - none
     - yes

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
5. The filter releases references in request order. In the pipeline model a
   request holds the references of its one lookup and releases them when it
   is popped.
6. With one set every release queue entry is applied in one R0 cycle, so the
   queue never fills. Run tag_pipe_sets therefore lets a pop carry lanes in a
   second set, whose lines are outside the model, before or after the lanes
   of the modelled set, or only lanes in the second set (a request of
   another set). Each takes an R0 cycle and breaks the R1 forward, and the
   queue fills.
7. Counters are only added, subtracted and compared, so after each clock the
   model moves every copy of a way's counters down by its release count, and
   stamps are held relative to the band sequence. Tags and stamps of invalid
   lines that no request holds, and RAM read words that no stage will use,
   are made undefined. These steps merge states that behave alike, and a
   read of an undefined value is an error.
8. The stated release time is checked as follows. When a release queue entry
   is pushed, the R0 cycles still ahead of its lanes in the set are counted
   (one per set of every entry ahead, and one more when its own lanes in
   the second set come first). From the decision cycle two cycles after the
   push plus that number, stage 1 must see every release of the line. For a
   pop in cycle t and an empty queue that is cycle t + 4, the time of the
   Belfort-ATW Interface Specification, section 10.1.
9. The constant VARIANT applies one deliberate fault at a time, only to show
   that the checks fire: 1 drops the use word forward, 2 drops the R1
   forward to the next R1, 3 lets the filter pop without release queue
   room, 4 keeps a re-read of a waiting lookup's set from R1's word, 5 drops
   the release word forward to the lookup issued beside R1's write, and 6
   lets stage 1 decide in the first clock after it waited.

4. Not Modelled
===============

The models leave out the parts below.

* The mapper's footprint split for large steps. Each request holds at most
  one tile per lane, which the split guarantees.
* The message model allocates any free way, which covers every choice the
  victim order can make. The stamp's wrap after 32 bands is not modelled.
* In the pipeline model, ages together with two references per lookup, and
  either of them together with release lanes in a second set. Ages with two
  references ran past five minutes, and the combinations with the second set
  were not run. The band sequence has one bit, so ages are 0 or 1.
* The job queue holds one job of one lookup, so the issue of a later lookup
  of the same job, the result queue's partial result and a lookup without
  references are not modelled, and the request queue holds two requests.
* Lookups in a second set, so the set compare of the use word forward and
  of the row buffer always matches, a re-read always reads the right set,
  and the tag RAM's row buffer.
* The RAM clearing after reset takes one cycle for the one set.
* The tag RAM's row buffer. With one set the buffer always matches the
  lookup's set, so the model would not reach its write-back. The buffer is
  checked by the tag bank proof (``a_watch_tag``) at two sets and by the
  stage-1 tag check of ``bat_tag_bank_chk`` in every tag run.
* More than one bank, lanes of different channels sharing one lookup, and the
  fixed order between banks when misses are numbered in one cycle.
* The absolute miss number and its wrap, which are replaced by the window
  check of decision 1.
* Data values. A read is checked against the tile that its request expects.
* The pipeline model has no mapper and no miss numbering. The filter pops a
  request once its own line is filled, which allows earlier pops than the
  frontier does.

5. Invariants
=============

The models check the invariants below in every reachable state. A check
marked "in the clock rule" is made in every cycle in which its event occurs.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Message model
     - Pipeline model
   * - A referenced line is never replaced
     - yes
     - yes, the miss's victim holds no reference and no fill, and every
       request's line keeps its tile until the filter reads it
   * - An open run keeps its line with a nonzero count
     - yes
     - not modelled
   * - Every count equals the references held by open runs and queued
       releases, so no reference leaks and none is lost
     - yes
     - yes, (acquire - release) of the RAMs equals the references of the
       requests and of the releases not yet written, and the view RAM holds
       the release RAM's words
   * - A count stays within its limit, and stage 1 never sees fewer
       references than a line holds
     - not modelled
     - yes, in the clock rule
   * - Stage 1 sees the use RAM's acquire counts and stamps
     - not modelled
     - yes, in the clock rule
   * - Stage 1 sees every release of a line from the stated time on
     - not modelled
     - yes, in the clock rule (decision 8)
   * - No stage takes a RAM word read in a clock that wrote its set
     - not modelled
     - yes, in the clock rule
   * - A release never finds the release queue full
     - not modelled
     - yes, in the clock rule
   * - A pending line has exactly one miss in flight, and every fill returns
       once into its own slot
     - yes
     - not modelled
   * - The filter reads only filled lines holding the expected tile
     - yes, in the pop rule
     - yes, in the clock rule
   * - A queued stamp never runs ahead of the miss counter
     - yes
     - not modelled
   * - A miss waits only while no way of its set is free, and a hit only
       while its count is full, counting releases seen since the stated time
     - not modelled
     - yes, in the clock rule
   * - No deadlock
     - yes, with and without stops
     - by the two wait checks above, as the clock rule is always enabled

The deadlock check of rumur only reports a state in which no rule can fire.
A mid-band stop can fire in almost every state, so the message model is also
run with stops disabled (constant STOPS), where a wait that can never end is
reported. In the pipeline model every wait is on an input (room in a queue,
a fill, the filter's pop) or on a release on its way, which the wait checks
bound. The liveness property of rumur was tried on a reduced pipeline model
and its check had not finished after two minutes, so it is not used.

6. Results
==========

The results below were produced by ``make model``.

Each run is listed with the states rumur explored and its time on one
machine of 8 cores, with two threads for a run expected to pass and one
thread for a run expected to end on a counterexample. A run that does not
finish within 300 seconds fails.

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
     - 63 s
   * - cache_msg_nostop
     - Message model, stops disabled
     - no error, no deadlock
     - 1,057,778
     - 21 s
   * - tag_pipe
     - Pipeline model, 1 or 2 references per lookup
     - no error
     - 109,679
     - 6 s
   * - tag_pipe_ages
     - Pipeline model, 1-bit band sequence
     - no error
     - 129,649
     - 7 s
   * - tag_pipe_sets
     - Pipeline model, release lanes in a second set
     - no error
     - 109,501
     - 14 s
   * - tag_pipe_v1
     - Fault 1, no use word forward
     - counterexample: stage 1 took a use RAM word read while it was written
     - 31
     - below 1 s
   * - tag_pipe_v2
     - Fault 2, no R1 forward to the next R1
     - counterexample: R1 took a release RAM word read while it was written
     - 5,077
     - below 1 s
   * - tag_pipe_v3
     - Fault 3, pop without release queue room, lanes in a second set
     - counterexample: a release arrived at a full release queue
     - 9,006
     - 1 s
   * - tag_pipe_v4
     - Fault 4, a re-read of a waiting lookup's set does not take R1's word
     - counterexample: stage 1 misses a release after the stated time
     - 4,270
     - below 1 s
   * - tag_pipe_v5
     - Fault 5, no release word forward at issue
     - counterexample: stage 1 took a view RAM word read while it was
       written
     - 2,411
     - below 1 s
   * - tag_pipe_v6
     - Fault 6, stage 1 decides in the first clock after it waited
     - counterexample: stage 1 decided on words not read in the cycle before
     - 18
     - below 1 s

``make model`` passes when the two message runs and the three pipeline runs
find no error and each fault run ends on the counterexample listed.

7. Findings
===========

The pipeline as specified passes in all three configurations. Stage 1 never
takes a referenced or pending line, no count passes 3 or drops below zero,
no stage takes a RAM word read while its set was written, and stage 1 sees
every release from the stated time on, including the cycle added for each
set applied ahead of it. The faults show what each forward path and the
pop's room check prevent. Without the use word forward, or the release word
forward at issue, a lookup issued beside a write to its set would take the
RAM's word of that clock. Without the R1 forward, R1 would take such a word
for two releases of one set in consecutive cycles. A re-read of a waiting
lookup's set without R1's word sees a release later than stated, a pop
without room overflows the release queue once an entry takes two R0 cycles,
and a lookup that decides in the first clock after it waited reads words
that no RAM gave it in the clock before. With one set the model cannot
re-read a wrong set. That case is left to the tag bank proof at two sets and
to the checker's ``a_reread_addressed`` (design review, row W12).

An earlier form of the model checked the bank with per-line count flops and
one count write per cycle. It found the counterexamples of rows P1 and P2 of
the design review, which the count RAMs keep fixed by construction, because
the acquire and release counts each have one writer.
