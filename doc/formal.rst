.. =============================================================================
.. formal.rst: SymbiYosys proofs at reduced sizes
.. =============================================================================

==========================
Belfort-ATW Formal Proofs
==========================

1. Method
=========

The proofs cover the invariants that random simulation reaches least often.
These are line reuse in the tag banks, the miss frontier, the read tracker's
free entries, the FIFO wrapper and the walker's pair and column queues. Each unit is elaborated alone at a reduced
size with Yosys ``read_slang`` and checked with SymbiYosys.

A proof wrapper ``formal/bat_<unit>_formal.sv`` is bound into the unit. It
holds the environment assumptions and one-expression immediate assertions,
since the Yosys flow takes no implications or sequences. Every assertion has a
concurrent counterpart in the unit's bound checker under ``dv/checkers/``, so
the simulation tests check the same property at full size.

The solver starts from an arbitrary state with reset asserted in the first
step. Reset stays released afterwards, so a reset in the middle of operation
is not explored. Where a wrapper follows one freely chosen line, entry, miss or
push, the choice is held in a flop without reset, which the solver sets once.
A proof holds for every such choice.

Every task states how far its result reaches. A result marked unbounded
holds for every reachable state, found either by pdr or by k-induction of the
stated depth. A bounded result holds for every trace up to the stated number
of cycles from reset and says nothing beyond it. A cover task shows that the
environment reaches a named situation within the stated number of steps, so
that the assertions checked along the way are not vacuous.

Two rows of the mutation table are proved equivalent to the product by
miters of their own, which ``make mutants`` and ``make equiv`` run. The
Mutation Table document describes them in its section 3. The frontier's
registered allocation count is proved equivalent to a count loaded directly
by a miter of its own in ``make formal`` (section 4.5).

2. Running
==========

``make formal`` runs every task listed in ``formal/proofs.list`` from the
repository root. Task ``<proof>_<task>`` writes its work folder and log under
``build/formal/``. The target prints one line per task with its status, its
time and its reach (unbounded, bounded with its depth, or cover with its
depth), read from the task's options, and then the summary line
``formal: N passed, N failed``. It fails unless every task returns PASS. A
time-out, an error or an undecided result counts as a failure. Each task
stops at its time limit, which is 600 seconds for the three tag bank tasks,
180 seconds for the shared-ID tracker proof and the pair queue proof, 120
seconds for the other tracker proof, the shared-ID bounded check and the wide
frontier miter, and 60 seconds for the others, so a run ends within 51
minutes even when every task runs out of time. The tag bank tasks have the longest limits, because
the 12-cycle check of ``bat_tag_bank_tag`` took 79 s alone and ran out of
180 s among the other CI jobs.

3. Results
==========

The table below lists every task with its size, engine, reach and result, as
measured by ``make formal``. A complete run took 4 minutes 5 seconds, of
which the shared-ID proof took 71 seconds, on a machine shared with other jobs
at a load average of about 30 on 8 cores. That run predates the tag bank's
state RAMs. The three tag bank tasks and the three frontier tasks were run
again on their own with the command of ``make formal``, on commit 0fa234d
with the registered allocation and the window test one cycle ahead. They
passed in 17 seconds (bank prove), 53 seconds (tag), 15 seconds (lanes),
5 seconds (frontier prove), 1 second (miter) and 9 seconds (wide miter) on
a shared machine of 8 cores. The other tasks were not run again.

The proof file's ``bmc`` task, a bound of 20 cycles with abc bmc3, is not in
``formal/proofs.list``, and the unbounded prove task holds the same
properties. It reached 18 cycles in 500 seconds without a failure and did
not finish.

The four walker queue tasks were run with the whole list by ``make formal``
on commit ad6b13d, where all 17 tasks passed in 108 seconds on a shared
machine of 8 cores. Their times are given in their rows. The column queue
proof file also holds a ``bmc`` task of 20 cycles, which is not in
``formal/proofs.list``. It gives the counterexamples of section 4.6, and on
the product it passed in 32 seconds.

The two band end count tasks were added later and run on their own with the
command of ``make formal``. Their times are given in their rows.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit and size
     - Engine
     - Reach
     - Result
   * - ``bat_tag_bank_prove``
     - ``bat_tag_bank``, SLOTS 16 (2 sets of 8 ways), job, result, miss and
       release queues 2 deep
     - smtbmc bitwuzla
     - Unbounded, k-induction of depth 3
     - Proved
   * - ``bat_tag_bank_tag``
     - As ``bat_tag_bank_prove``, with ``a_watch_tag`` and
       ``a_watch_valid_known``
     - abc bmc3
     - 12 cycles
     - No failure within the bound
   * - ``bat_tag_bank_lanes``
     - As ``bat_tag_bank_prove``, PAIR_LANES 2 (six references and six
       releases per cycle)
     - abc bmc3
     - 10 cycles
     - No failure within the bound
   * - ``bat_tag_frontier_prove``
     - ``bat_tag_frontier``, WINDOW 16
     - smtbmc yices
     - Unbounded, k-induction of depth 4
     - Proved
   * - ``bat_tag_frontier_equiv_prove``
     - ``bat_tag_frontier`` against ``bat_tag_frontier_ref``, WINDOW 16
     - smtbmc yices
     - Unbounded, k-induction of depth 2
     - Proved
   * - ``bat_tag_frontier_equiv_wide``
     - As ``bat_tag_frontier_equiv_prove``, WINDOW 256
     - smtbmc yices
     - Unbounded, k-induction of depth 2
     - Proved
   * - ``bat_axi_tracker_prove``
     - ``bat_axi_tracker``, OUTSTANDING 4, ENTRY_W 1, BEAT_CNT_W 2, one
       entry per ID
     - abc pdr
     - Unbounded
     - Proved
   * - ``bat_axi_tracker_bmc``
     - ``bat_axi_tracker``, OUTSTANDING 8, ENTRY_W 2, one entry per ID
     - abc bmc3
     - 14 cycles
     - No failure within the bound
   * - ``bat_axi_tracker_shared``
     - ``bat_axi_tracker``, OUTSTANDING 4, AXI_ID_W 1 (two entries per ID),
       ENTRY_W 1, BEAT_CNT_W 2
     - abc pdr
     - Unbounded
     - Proved
   * - ``bat_axi_tracker_shared_bmc``
     - ``bat_axi_tracker``, OUTSTANDING 8, AXI_ID_W 2 (two entries per ID),
       ENTRY_W 2
     - abc bmc3
     - 14 cycles
     - No failure within the bound
   * - ``bat_axi_tracker_shared_cover``
     - As ``bat_axi_tracker_shared``
     - smtbmc yices
     - Cover within 12 steps
     - Reached
   * - ``bat_fifo_flops_prove``
     - ``bat_fifo``, DEPTH 4, WIDTH 2, flop storage
     - abc pdr
     - Unbounded
     - Proved
   * - ``bat_fifo_ram_bmc``
     - ``bat_fifo``, DEPTH 17, WIDTH 1, two one-port banks with prefetch
     - abc bmc3
     - 14 cycles
     - No failure within the bound
   * - ``bat_walk_pair_queue_prove``
     - ``bat_walk_pair_queue``, DEPTH 4, TAG_BITS 2, COORD_BITS 3,
       FADE_BITS 4
     - abc pdr
     - Unbounded
     - Proved in 15 s
   * - ``bat_walk_pair_queue_cover``
     - As ``bat_walk_pair_queue_prove``
     - smtbmc yices
     - Cover within 16 steps
     - Reached in 2 s
   * - ``bat_walk_column_queue_prove``
     - ``bat_walk_column_queue``, DEPTH 4, fields at their ``bat_pkg``
       widths
     - smtbmc bitwuzla
     - Unbounded, k-induction of depth 2
     - Proved in 4 s
   * - ``bat_walk_column_queue_cover``
     - As ``bat_walk_column_queue_prove``
     - smtbmc bitwuzla
     - Cover within 40 steps
     - Reached in 7 s
   * - ``bat_walk_band_ends_prove``
     - ``bat_walk_band_ends`` at its ``bat_pkg`` widths
     - smtbmc yices
     - Unbounded, k-induction of depth 6
     - Proved in 1 s
   * - ``bat_walk_band_ends_cover``
     - As ``bat_walk_band_ends_prove``
     - smtbmc yices
     - Cover within 12 steps
     - Reached in 1 s

4. Properties
=============

4.1 Tag bank
------------

The bank proof follows one freely chosen line. It keeps wide shadows of the
references held on it (taken by lookups, dropped as their releases reach the
bank), of the releases received and not yet applied by R1, and of its
applied release count, together with a copy of its pending flag and, in the
tag task, the tile last allocated to it. The acquire count that the line
must have is the sum of the three. The release queue is 2 entries deep. With
two sets the tag RAM's row buffer, the use and release forwards and R1's
forward all move between sets. The properties are listed below.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
     - Checker counterpart
   * - ``a_alloc_free_line``
     - An allocated victim holds no reference and has no fill in flight
     - ``a_alloc_free_line``
   * - ``a_alloc_at_victim``
     - An allocation writes the line of the chosen victim way
     - ``a_alloc_at_victim``
   * - ``a_take_no_overflow``
     - A lookup never takes references past 63, counting the releases that
       have reached the bank and are not yet applied
     - ``a_take_no_overflow``, ``a_view_not_early``
   * - ``a_apply_not_early``
     - R1 never applies a release that has not reached the bank
     - ``a_view_not_early``
   * - ``a_count_range``
     - The references held and the releases queued stay between 0 and 63
       together, so neither count wraps
     - ``a_take_no_overflow``, ``a_release_no_underflow``,
       ``a_view_not_early``
   * - ``a_watch_pending``
     - A line is pending from its allocation until a fill names it, and at no
       other time
     - ``a_pending_update``
   * - ``a_view_acquire``, ``a_view_release``
     - Stage 1, in a cycle after a read of its set, sees the line's acquire
       count and applied release count exactly
     - ``a_use_row_exact``, ``a_view_row_exact``
   * - ``a_hit_progress``
     - Stage 1, in a cycle after a read of its set, completes a hit on the
       line, its only hit way, whenever the count allows it
     - ``a_no_needless_wait``
   * - ``a_miss_progress``
     - Stage 1, in a cycle after a read of its set, completes a miss in the
       line's set whenever the miss queue has room and the line is free with
       nothing queued
     - ``a_no_needless_wait``
   * - ``a_release_head_progress``
     - The release queue head leaves within 3 x PAIR_LANES cycles
     - ``a_release_head_progress``
   * - ``a_init_ends``, ``a_init_quiet``
     - The clearing lasts one cycle per set, and no job or lookup is taken
       during it
     - ``a_init_length``, ``a_init_ends``, ``a_init_quiet``
   * - ``a_idle_applied``
     - With the release queue empty and R1 idle, every release that reached
       the bank has been applied
     - ``a_idle_applied``
   * - ``a_watch_tag``
     - A lookup in stage 1, in a cycle after a read of its set, sees the
       valid line's tag as last allocated, through the one-port tag RAM and
       the row buffer (tag task only)
     - ``a_stage_tags``
   * - ``a_watch_valid_known``
     - A valid line has been allocated since reset (tag task only)
     - ``a_alloc_sets_state``

The assertions below are induction lemmas over the bank's internal state.
They name the RAM words of the line's set (``g_flops.mem`` of the RAM
wrappers, which hold the word in flops at this size), the release queue's
storage and pointers and R1's forward register, so they are written for two
sets. The checker has no counterpart for them yet.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``a_inv_use_word``
     - Once the clearing has passed its set, the use RAM holds the line's
       acquire count
   * - ``a_inv_release_word``, ``a_inv_view_word``
     - The release RAM and the release view RAM hold its applied count
   * - ``a_inv_last_row``
     - R1's forward word of the line's set holds its applied count
   * - ``a_inv_queued``
     - The releases queued for the line are its lanes in the queue entries
       not yet applied, plus R1's step
   * - ``a_inv_queue_ptr``, ``a_inv_head_applied``
     - The queue's count and pointers agree, and only a waiting head has
       lanes marked applied

The environment assumes that a release returns a reference that the line
holds, counting every release lane that names the line in that cycle, that
a release follows a pop made while the bank had room and had cleared its
RAMs, that a fill names a pending line, and that a job is offered only while
the bank takes it. The checker asserts these as ``a_release_no_underflow``,
``a_release_push_room``, ``a_init_quiet``, ``a_fill_pending`` and
``a_job_push_ready``, so the tag unit tests check that the rest of
``bat_tag`` keeps them.

Copies of the bank with one planted fault each in the re-read of a waiting
lookup's set make the ``lanes`` task fail and the ``prove`` task end without
a proof, its base case passing. These are deliberate test faults in copies outside the repository.
The faults and the first assertion reported by each task are listed below.

.. list-table::
   :header-rows: 1

   * - Fault
     - ``bat_tag_bank_lanes``
     - ``bat_tag_bank_prove``
   * - A waiting lookup's set re-read at the head's set
     - ``a_miss_progress`` fails
     - Induction step fails on ``a_view_acquire``
   * - Stage 1 decides without a read of its set in the cycle before
     - ``a_alloc_free_line`` fails
     - Induction step fails on ``a_alloc_free_line``
   * - Use and release forwards compared with the head's set, not the read
       set
     - ``a_miss_progress`` fails
     - Induction step fails on ``a_view_release``

4.2 Miss frontier
-----------------

The frontier proof keeps its own map of outstanding misses from allocations
and fills alone, and it follows one freely chosen miss number from its
allocation to its fill. The properties are listed below. The checker
``bat_tag_frontier_chk`` holds each of them under the same name, except
``a_open_miss_outstanding``. That one concerns the followed miss only, and the
checker covers every miss through ``a_done_inside`` and
``a_frontier_below_open_miss``.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``a_window_bound``
     - The newest miss number leads the frontier by at most WINDOW
   * - ``a_alloc_fresh_index``
     - A new miss never takes the bitmap place of a miss still outstanding
   * - ``a_done_inside``
     - Inside the window the completion map holds exactly the filled misses
   * - ``a_clear_outside``
     - Outside the window neither the completion map nor the outstanding map
       has a bit set
   * - ``a_open_miss_outstanding``
     - The followed miss stays outstanding until its fill
   * - ``a_frontier_below_open_miss``
     - The frontier never reaches a miss whose fill has not arrived

The banks register their allocations, so the environment assumes an
allocation in a cycle only when ``window_open`` was set in the cycle before,
and fills only of outstanding misses. The checker asserts these as
``a_alloc_in_window`` and ``a_fill_outstanding``. The newest miss number in
these properties is the frontier's base ``newest_q``, the last number given
before the current cycle.

4.3 Read tracker
----------------

The tracker proof keeps the reads on the bus per AXI ID in issue order, and a
map of held entries. It also follows one freely chosen entry with the record
written at its allocation and a count of its beats. The properties are listed
below.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
     - Checker counterpart
   * - ``a_alloc_free_entry``
     - An allocation never hands out a held entry
     - ``a_alloc_free_entry``
   * - ``a_release_held_entry``
     - A release never frees an entry that is already free, so no entry is
       freed twice
     - ``a_release_busy_entry``
   * - ``a_ready_while_free``
     - Allocation is ready while any entry is free, so no entry leaks
     - ``a_ready_while_free``
   * - ``a_beat_to_oldest``
     - A returning beat is looked up in the entry of the oldest read still
       on the bus with its ID, so two reads sharing an ID return their data
       in issue order
     - ``a_beat_to_oldest``
   * - ``a_watch_held``
     - A returning beat lands in a held entry
     - ``a_beat_busy_entry``
   * - ``a_watch_entry``
     - A returning beat reads the record written when its read was issued
     - ``a_beat_entry_record``
   * - ``a_watch_beat_number``
     - A returning beat carries its own beat number within the read
     - ``a_beat_number``

The environment assumes that a read is issued only while ``alloc_ready`` is
set, and that a beat carries the ID of a read still on the bus and belongs to
the oldest such read, as AXI returns the data of one ID in order. The last
beat ends that read. The ID of an entry is its low index bits, as at the
port. The checker counterparts are concurrent assertions in
``bat_axi_tracker_chk``, which the ``axi_rd`` runs check at 512, 256 and 64
entries in Verilator.

The shared-ID tasks read the tracker with ``formal/bat_axi_tracker_id_pkg.sv``
in place of ``bat_pkg``. It declares only AXI_ID_W, set to 1 for 4 entries
and to 2 for 8 entries, so two entries share every ID and the tracker
elaborates its head-bit branch as it does at 512 entries. The cover task
``bat_axi_tracker_shared_cover`` reaches a beat that returns while two reads
of its ID are on the bus, which shows that the order check is not vacuous.
A fault planted in a copy of the tracker (the head bit loaded with the wrong
half at issue) makes ``bat_axi_tracker_shared`` fail.

4.4 FIFO
--------

The FIFO proof follows one freely chosen push through the queue. The
properties are listed below.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
     - Checker counterpart
   * - ``a_count_range``
     - The count never exceeds DEPTH
     - ``a_count_range``
   * - ``a_ready_not_full``
     - ``push_ready`` is set exactly when the FIFO is not full
     - ``a_no_push_when_full``, ``a_ready_when_not_full``
   * - ``a_valid_not_empty``
     - ``pop_valid`` is set exactly when the FIFO is not empty
     - ``a_no_pop_when_empty``, ``a_valid_when_not_empty``
   * - ``a_count_step``
     - The count moves by the accepted pushes minus the accepted pops
     - ``a_count_step``
   * - ``a_watch_in_queue``
     - The followed push stays inside the occupied part of the queue
     - ``a_shadow_count``
   * - ``a_watch_order``
     - The followed push leaves in order and with its own data
     - ``a_pop_order``

4.5 Miss Numbering Miter
------------------------

The frontier numbers the banks' registered allocations by an AND-OR select
of four candidate numbers formed from its base (Microarchitecture, section
4). The reference ``bat_tag_frontier_ref`` forms each bank's number by an
indexed select of the base plus the count of lower banks, with the same
window register, frontier and completion map.
The miter binds it into ``bat_tag_frontier`` and drives both from the same
inputs. Reset is asserted in the first step and is free afterwards, and
``alloc``, ``fill_valid`` and ``fill_index`` are free in every step, with no
window or outstanding-miss assumption. The assertions are listed below.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``a_same_newest``
     - The newest miss numbers are equal
   * - ``a_same_frontier``
     - The frontiers are equal
   * - ``a_same_window_open``
     - ``window_open`` is equal
   * - ``a_same_alloc_seq``
     - The miss number given to each bank is equal, one assertion per bank
   * - ``a_same_done``
     - The completion maps are equal, an induction lemma

Copies of the frontier with one planted fault each make the ``prove`` task
fail. These are deliberate test faults in copies outside the repository, and
the product carries none of them. The faults and the outcome of each are
listed below. For a task that ends without a result, the same task run as a
bounded check of 10 cycles (miter) or 14 cycles (frontier proof) gave the
counterexample named.

.. list-table::
   :header-rows: 1

   * - Fault
     - ``bat_tag_frontier_equiv_prove``
     - ``bat_tag_frontier_prove``
   * - Window limit one too high
     - ``a_same_window_open`` fails
     - ``a_alloc_fresh_index`` fails
   * - Window limit with room for one cycle of banks (WINDOW - 4)
     - ``a_same_window_open`` fails
     - ``a_alloc_fresh_index`` fails
   * - Window test made on the base, without the numbers of the cycle
     - ``a_same_window_open`` fails
     - ``a_alloc_fresh_index`` fails
   * - Each candidate number one too low
     - ``a_same_alloc_seq`` fails
     - Passes, as the proof does not read the numbers given
   * - Candidates taken in reverse bank order
     - ``a_same_alloc_seq`` fails
     - Passes, as above
   * - Base not loaded for a single allocation
     - ``a_same_newest`` fails
     - ``a_clear_outside`` fails

4.6 Walker Queues
-----------------

The walker's two queues are filled field by field. A pair queue entry takes
its tag when the group is issued, its coordinates one clock later and its
fade with the push from the last output stage. A column queue entry takes its
tag at the column's first issue and its six corner results (two rows of three
channels) as they return, and it is pushed with the last one. A flush of the
column queue drops every entry and reservation.

Each proof counts the entries from the inputs alone and follows one freely
chosen tag write to its pop. For each later field and for the pop, it counts
down the entries ahead that still wait for the same step, records the field
written when none is left ahead, and compares the head with the record at
the pop. The properties are listed below.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
     - Checker counterpart
   * - ``a_open_range``
     - No more than DEPTH entries are held from tag write to pop
     - ``a_tag_room``
   * - ``a_count_held``
     - The count equals the entries pushed and not popped
     - ``a_count_held``
   * - ``a_reserved_open`` (column)
     - ``reserved`` equals the entries tagged and not popped
     - ``a_reserved_held``
   * - ``a_valid_not_empty``
     - ``pop_valid`` is set exactly when the count is not zero
     - ``a_valid_not_empty``
   * - ``a_watch_pop_ahead``, ``a_watch_visible``
     - The followed entry stays among the held ones, and fewer entries than
       the count are ahead of it exactly when it has been pushed
     - ``a_count_held``
   * - ``a_watch_coord_ahead``, ``a_watch_push_ahead``,
       ``a_watch_pushed_coord``, ``a_watch_coord_first`` (pair)
     - Its coordinates and push come in tag order and its push never before
       its coordinates
     - ``a_coord_has_tag``, ``a_push_has_coord``
   * - ``a_fill_idle``, ``a_watch_mask``, ``a_watch_mask_waiting``,
       ``a_watch_filled``, ``a_watch_pop_split`` (column)
     - Corner results reach only the oldest entry not yet pushed, and the
       followed entry has all six fields written when it is pushed
     - ``a_corner_has_tag``, ``a_push_filled``
   * - ``a_watch_tag``, ``a_watch_coord``, ``a_watch_fade`` (pair),
       ``a_watch_tag``, ``a_watch_corner`` (column)
     - The followed entry pops in order with every field as last written to
       it
     - ``a_pop_tag``, ``a_pop_coord``, ``a_pop_fade``, ``a_pop_corner``

With abc pdr the column queue proof at full field widths did not finish
within 60 seconds, so it runs by k-induction with the lemmas below. They name
the queue's pointers and storage and have no checker counterpart.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``a_inv_pop_ptr``
     - The pop pointer is below DEPTH
   * - ``a_inv_tag_ptr``, ``a_inv_corner_ptr``
     - The tag and corner pointers lead the pop pointer by ``reserved`` and
       by the count, modulo DEPTH
   * - ``a_inv_watch_tag``, ``a_inv_watch_corner``
     - The storage entry of the followed entry holds its tag and every corner
       field written so far

The environment gives the writer's contract, which the checkers assert in
every walker and top-level run. A tag write needs a free entry, counting an
entry popped in the same cycle. The pair queue's coordinates follow a tag and
its push follows coordinates, each in the same cycle or later. The column
queue's corner results and push come only while an entry is tagged and not
pushed, a result names a channel below 3, a push comes once the entry's six
fields are written, and nothing is written or pushed in a flush cycle. The
checker counterparts are ``a_tag_room``, ``a_coord_has_tag``,
``a_push_has_coord``, ``a_flush_quiet``, ``a_corner_has_tag``,
``a_corner_channel``, ``a_push_has_tag`` and ``a_push_filled``. The checker
also asserts ``a_corner_once`` (each field written once), which the proof does
not assume, so the proof also holds when a field is written again.

The cover tasks reach a full queue and the pop of a followed entry after
it. In the pair queue that entry took its three fields in three different
cycles, and in the column queue the next entry is being filled at the pop,
and a followed entry also pops after a flush of a full queue.

Copies of the queues with one planted fault each make the proofs and the
checkers fail. These are deliberate test faults in copies outside the
repository, and the product carries none of them. The walker column gives
the first assertion that fired in the walker unit binary at PIX_PER_CLK 2
with the command lines of ``walk_random_c16``, ``walk_random_mixed`` and
``walk_abandon``, and the last column the same runs built without the two
queue checkers. For the column queue the prove task ends undecided, which
``make formal`` counts as a failure, and the ``bmc`` task gives the
counterexample named.

.. list-table::
   :header-rows: 1

   * - Fault
     - Proof
     - Walker runs
     - Without the queue checkers
   * - Pair queue coordinates written at the tag pointer
     - ``a_watch_coord`` fails at step 4
     - ``a_pop_coord`` fires in all three
     - 270 pixel errors in two runs, ``a_pair_hold`` in the third
   * - Pair queue count raised by a push and a pop in the same cycle
     - ``a_count_held`` fails at step 6
     - ``a_count_held`` fires in all three
     - ``a_pair_fifo_credit`` fires in all three
   * - Column queue corner pointer skips its last entry
     - Induction fails on ``a_inv_corner_ptr``, ``bmc`` fails on it at
       step 19
     - ``a_pop_corner`` fires in all three
     - 270, 266 and 165 pixel errors
   * - Column queue corner results written at the tag pointer
     - Induction fails on ``a_inv_watch_corner``, ``bmc`` fails on it at
       step 3
     - ``a_pop_corner`` fires in one run, ``a_pop_hold`` in two
     - 270, 270 and 191 pixel errors
   * - Column queue reservations kept by a flush
     - Induction fails on ``a_reserved_open``, ``bmc`` fails on
       ``a_inv_tag_ptr`` at step 3
     - ``a_reserved_held`` fires in ``walk_abandon``, the other two pass
     - ``a_column_tag_space`` fires in ``walk_abandon``, the other two pass

4.7 Band End Count
------------------

The walker's band end count is proved at its product width. The proof
counts the band ends made and not yet written per parity from the unit's
inputs. The environment writes a band end only while one of its parity is
open and opens no more than the counter holds. The properties are listed
below.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - Count invariant
     - The count equals the open band ends, less a pulse not yet counted
       and plus a write not yet counted
   * - ``a_zero_flag``
     - The zero flag of each parity is set exactly when its count is zero
   * - ``a_clear_zero``
     - The clear output is the zero flag of the parity asked for
   * - ``a_clear_none_open``
     - With no pulse of its parity waiting, a clear parity has no band end
       open

The cover task reaches both parities holding band ends at once, and a
parity draining from three band ends to clear. That the walker begins a frame
only on a clear parity, and that the path keeps the order of band ends, is
checked in simulation by ``bat_walk_chk`` and ``bat_eye_chk``.

5. Limits of the reduced sizes
==============================

The reduced sizes keep the logic of each unit and shorten its arrays. The
points below are not covered by the proofs and rest on simulation alone.

1. The tag bank proof uses 2 sets of 8 ways instead of 256 sets per bank,
   and a release queue of 2 entries instead of 4 (8 with PIX_PER_CLK 4).
   Set indexing, the four-bank split and the tag unit around the banks are
   not part of it, and the fill and release inputs are assumed correct
   rather than produced by ``bat_tag``. Its induction lemmas name the words
   of the two sets and work only at this size. pdr, run with an earlier and
   smaller set of these lemmas, did not close the properties within 600
   seconds, and abc bmc3 reached 18 of 20 cycles in 500 seconds, so the
   proof uses k-induction. pdr was not run again with the final lemmas. The
   induction runs on bitwuzla, which closed it in 27 s where yices took 399 s
   (``sby -f formal/bat_tag_bank.sby prove``, both on one loaded machine). Progress on a hit is proved
   only when the line is the one way that hits. That no two valid ways of a
   set hold one tile rests on the tags and on the checker's ``a_one_hit``
   in simulation.
2. The frontier proof uses a 16-miss window in place of 1,024. The frontier
   logic is the same, but the completion map has 2 words instead of 128.
3. Same-ID order is proved with 4 entries sharing 2 IDs and checked for
   14 cycles with 8 entries sharing 4 IDs, where the product has 512 entries
   sharing 256 IDs. The head-bit and order-count logic per ID is the same,
   but the reduced tasks replace ``bat_pkg`` by a one-constant package, so a
   change of the ID width in ``bat_pkg`` is not seen by them. At 8 entries
   pdr did not finish within 400 seconds, and a bound of 20 cycles did not
   finish within 120 seconds. The per-ID decode over 256 IDs is checked in
   simulation only.
4. The tracker keeps one free flag per entry and one beat record per ID at
   every size, so the proved size of 4 entries and the bounded size of 8 run
   the same free-entry and record logic as the product. The pick of the
   lowest free entry is a tree of 2 levels at 4 entries, 3 at 8 and 9 at 512,
   and the trees at 64, 256 and 512 entries are checked in simulation only.
5. The FIFO RAM branch is checked for 14 cycles at DEPTH 17. The bound is
   shorter than the 17 pushes needed to fill it, so the full-FIFO behaviour
   of the RAM branch is not reached. A bound of 20 cycles did not finish
   within 150 seconds, and pdr did not finish within 400 seconds.
6. ``bat_axi_rd`` around the tracker is not covered.
7. The frontier miter uses windows of 16 and 256 misses. At 1,024 misses it
   did not finish within 120 seconds. Its reference is a copy of the
   numbering kept in ``formal/``, so it shows that the change of structure
   kept the behaviour and not that the behaviour is right, which the frontier
   proof and the tag unit tests check.
8. The walker queue proofs use DEPTH 4, where the product has 16 pair queue
   entries and 4 or 8 column queue entries, and the pair queue proof uses
   fields of 2 to 4 bits. The pointer and count logic is the same at every
   depth. The column queue proof takes a flush in any cycle, but neither
   proof takes a reset in the middle of operation, which the ``walk_reset``
   runs check with the checkers bound. That the walker keeps the writer's
   contract is checked in simulation only.
