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
     |      |                  misses  |    | fill done  | texels          |
     |      |                          |    |     +------+-------+         |
     |      |                          |    +-----| bat_texstore |         |
     +------|--------------------------|----------+------^-------+---------+
            | mesh rows                |                 | tile writes, fill done
         +--v--------------------------v-----------------+--+
         |                  bat_axi_rd                      |
         +------------------------+-------------------------+
                                  | AXI4 512-bit read

A fill's completion passes from the AXI read master through the texel store,
which holds it back until every write of the fill has reached its sub-bank,
and then on to the tag unit's frontier.

The register bank is made of the modules listed below. ``bat_regs_apb`` holds
every read-write word and passes the values as written to the shadow
registers, the queues and the interrupt enable in ``bat_regs``. ``bat_regs``
returns its read-only state (``bat_regs_readback_t``) and the counter words to
the read data multiplexer of ``bat_regs_apb``, which registers the read data
in the setup cycle of the access.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bat_regs``
     - Time base, frame-, slice- and mesh-shadowed configuration, interrupt
       status and the modules below
   * - ``bat_regs_apb``
     - Address decode, APB transfer, read-write words under their field
       masks, write commands, TIME_HI snapshot and read data
   * - ``bat_pose_queue``
     - Eight timestamped pose entries with their due flags, and the latched
       pose
   * - ``bat_sub_queue``
     - Newest submission, IDs of the pending ones, buffer in use and the
       retire FIFO
   * - ``bat_counters``
     - Saturating event counters and byte snapshots

2. Unit Interfaces
==================

Every interface below uses a packed structure of ``bat_pkg``. A valid and
ready pair transfers in a cycle where both are high. Interfaces marked push
have no ready, and the receiver accepts one transfer per cycle. From the
walker to the reorder buffer the pixel pipeline moves one group per transfer,
an array of one record per pair lane under one valid (section 9). The
table below lists the interfaces.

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
     - Levels. Both eyes' buffers hold the new matrices 103 cycles after
       the start pulse. A buffer whose slice the eye's walker still reports
       in use holds its new matrix from the cycle after that report changes.
       Until its walker's first report of a frame, an eye that renders the
       frame counts as using slice 0. The homography decides this from the
       enable, ACTIVE_HEIGHT, the buffer in use and the eye's mesh valid
       flag, the same levels the walker tests when it starts the frame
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
     - ``bat_pair_t`` per pair lane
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
     - texstore
     - ``bat_fill_done_t`` per eye
     - Push, with the last beat of the fill
   * - texstore
     - tag
     - ``bat_fill_done_t``
     - Push, once every write of the fill has landed, in the order of the
       last beats
   * - tag
     - filter
     - ``bat_request_t`` per pair lane
     - Valid and ready; valid only when the fill frontier has passed the
       request's miss number
   * - filter
     - texstore
     - read enable, and one enable and one slot per pair lane, channel and
       bank
     - Data one cycle later
   * - texstore
     - filter
     - read stall
     - Level, registered; the filter pops no request while it is high
   * - filter
     - rob
     - ``bat_rob_write_t`` per pair lane
     - Push
   * - filter
     - walk
     - write valid, with the last-of-band flag and epoch of lane 0 of the
       write to the reorder buffer
     - Push
   * - rob
     - walk
     - band buffer free flag, abandon with band number and keep flag
     - Level and pulse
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

The walker starts a frame once the previous frame's work has drained from it
and no work of an earlier frame of the same parity is in flight, at the
earliest in the cycle after the frame start. It renders the frame when the
enable, the eye's mesh and a buffer are all in effect, and otherwise stays idle
until the next frame start. The mesh streamer of the eye is started and
stopped by the walker, so a vsync also halts the old frame's row fetch at once.

For band b the walker waits until the reorder buffer reports a free band
buffer, the homography of the band's slice is valid in one of the two
homography buffers, and mesh rows 4b >> k and the row below it have arrived,
where the cell size is 2^k. It then claims the buffer with a band start pulse
in the same cycle. The slice in use that is
reported to the homography unit changes only when every corner request of the
previous slice has returned, and a vsync clears it at once.

The corner path walks the band's corner columns left to right. For each column
it issues the top corner's three channels and then the bottom corner's, reads
the mesh ring once per corner and interpolates the directions in a six-stage
pipeline. Requests wait in a 16-entry queue for the vertex transform. At most
four corner columns are issued ahead of the interpolator, eight with four
pixels per clock, and the column queue holds as many, so every result that the
vertex transform pushes has space and the corner path runs at least two blocks
ahead. A column's entry in the queue is reserved at the column's first issue,
which writes its tag, and each corner result is written into it as it
returns. The entry is pushed with the column's last result, so no separate
assembly register is needed.

The interpolator takes a block's left and right corner columns, computes the
forward-difference constants of the block while the previous block is
running, and then produces one group of PIX_PER_CLK
pixels per clock with no gap between blocks or between bands whose columns
are ready. With two pixels per clock a group is one pixel pair, and the pair
order inside a block of 16 by 4 pixels is given below. Pairs go down each pair
column before moving right, so a lane's footprint stays in the same tiles for
four pairs. Section 9.2 gives the order for one and four pixels per clock.

.. list-table::
   :header-rows: 1

   * - Pair in block
     - Line
     - Pixels
   * - 0 to 3
     - 0 to 3
     - 16 i and 16 i + 1
   * - 4 to 7
     - 0 to 3
     - 16 i + 2 and 16 i + 3
   * - 4 p to 4 p + 3
     - 0 to 3
     - 16 i + 2 p and 16 i + 2 p + 1
   * - 28 to 31
     - 0 to 3
     - 16 i + 14 and 16 i + 15

The band's last group is the last group of its last block, on line 3. Each
group passes eight output stages (coordinate rounding, three stages of edge
distance, the fade multiply and its clamp), built once per pixel of the group,
into a 16-entry pair queue of groups. The interpolator issues a group only when
it holds a credit for a queue entry. The group's tag is written into that
entry at issue and its rounded coordinates one clock later, and the entry is
pushed with the fade at the last stage, so only the fade datapath runs the
full eight stages. The first group of a frame carries the
frame-start flag, which makes the tag unit take the new buffer descriptor and,
when the buffer changed, clear every line.

When the walker stops in the middle of a band, because of an abandonment or a
vsync, it sends one empty group marked as the last of its band in every lane.
That group closes every open lane run in the tag unit and so returns every
reference. No empty group is sent for a band none of whose groups has been
sent. After the
abandonment of band b the walker restarts at band b + 2, and after a vsync it
starts the new frame at band 0. Requests already queued for the vertex
transform still go out, and their results are dropped.

Every group carries the frame epoch, the parity of its frame, which the walker
toggles at every frame start. Reads have no latency bound, so groups of frame
N can still be in flight at the frame start of N + 2, whose groups carry the
same epoch. A frame therefore begins only when no band of its parity is in
flight. ``bat_walk_interp`` pulses a band end with its epoch when the last
group of a band enters the pair queue, whether that group holds the band's
last pixels or is the empty group of a stop. ``bat_walk_band_ends`` keeps one
count per parity, raised by that pulse and lowered when the filter writes a
group marked last of its band to the reorder buffer. The filter's write valid
and the last-of-band flag and epoch of lane 0 are registered once before they
reach the count. The pair queue, the tag unit (whose request queue is a FIFO)
and the filter keep the order of groups and drop none, so the last group of a
band reaches the reorder buffer after every other group of that band. A count
of zero therefore means that no group of its parity lies between the
interpolator and the reorder buffer.

After its flush the walker enters the start of a pending frame only when the
count of that frame's parity is zero. The mesh fetch and the band claims of
the frame begin with that start. A frame start during the wait replaces the
pending frame, which then waits on the count of its own parity. The restart
after an abandonment does not wait. The wait can outlast the frame's first
line starts, so the reorder buffer may abandon bands of the frame before the
walker begins it. Such an abandonment, or one in the cycle in which the frame
begins, is recorded, and the frame begins at the band after the abandoned
ones, in that band's slice. An abandon pulse in the cycle after a frame start
comes from a line taken in the frame-start cycle, which is of the old frame,
and is ignored. The mesh ring's base row returns to row 0 when a frame
begins, so that the fetch of the new frame cannot overwrite the rows of a
band that the frame skips to. At the usual read latencies the work of
frame N - 2 has reached the reorder buffer long before the frame start of N,
and the wait costs nothing. When reads return more than a frame period late,
frame N begins only once that work has been written or dropped, and a line
whose band is not complete when it begins to be sent is sent black and
counted as an underflow (Interface Specification, section 8.5). No line
carries pixels of another frame.

The walker acts on an abandon pulse one clock after it. In the cycle of the
pulse it claims no band, issues no corner item and does not advance a skip,
whatever the pulse's band and keep flag. In the next cycle it tests the
registered band number and keep flag against its front band, which the hold
has left unchanged, and stops in that cycle when the test restarts it, so
its flush begins one clock later than a flush after a vsync. In the cycle of
the pulse the interpolator can still take a column of band b or b + 1, and
its groups leave before or during the flush. The reorder buffer drops them
by band number. The registers keep the band compare off the paths from the
reorder buffer's ports to the claim and mesh read outputs. The behaviour of
Interface Specification section 8.5 is unchanged, and every pulse costs the
walker one clock of claims and corner issue, also a pulse that it then
ignores because the keep flag is set or its front band is past b + 2.

With three band buffers the walker may already have claimed band b + 2 when
bands b and b + 1 are abandoned. It then neither stops nor restarts. The
groups of b and b + 1 still in the walker go out as usual and are dropped by
the reorder buffer by their band number, and band b + 2 keeps its buffer. The
reorder buffer sets a keep flag with the abandon pulse when band b + 2 holds a
buffer or claims one in the cycle of the decision, and the walker runs on
after its one-clock hold when the flag is set. ``bat_walk_chk`` asserts that the
flag is set exactly when the walker has claimed band b + 2, which is when it
is running band b + 2 or stands past it.

A WALK_IDLE event is counted in every cycle in which the walker offers no
group to the tag unit and one of the following holds:

* A band is open. A band opens with its claim and closes in the cycle after
  the tag unit accepts its last group, in the cycle after a frame start or an
  early vsync, or three cycles after an abandonment that restarts the walker,
  because the walker tests the abandonment one cycle after its pulse and this
  logic acts from the registered skip target one cycle later still. Groups
  of a stopped band can still leave the pair queue after the flush, so a group
  closes a band only when its band number and frame epoch match the oldest
  open band.
* A band buffer is free and the frame has a band left to claim. The frame
  opens in the cycle after the walker starts it (the cycle after its mesh
  fetch is started) and closes in the cycle after a frame start or an early
  vsync. The next band to claim is band 0 at the start, one past each claimed
  band, and band b + 2 from three cycles after an abandonment of band b that
  restarts the walker. A band is left while that number is below the frame's
  band count.

The event is registered and so reaches the counter one clock later. The
cycles in which a flush after a restarting abandonment drains the corner path
count, because a buffer is then free and bands are left. After an
abandonment of the frame's last band, and from a frame start or an early
vsync to the start of the new frame, including any wait for the work of its
parity, no band is open or left, so no cycle is counted.

4. Tag Unit
===========

The tag store is split into four banks by the tile class (tile x + 2 tile y)
mod 4. Each bank owns CACHE_LINES / 4 slots in 8-way sets and checks one tag
per clock. Line valid and fill pending are flops, one bit per line, so a
reset clears them at once. Tags, reference counts and last-use stamps sit in
RAMs with one word per set (section 4.3), and the bank clears the count and
stamp RAMs after reset before it takes its first job (section 4.6). The mapper works one request ahead and writes
a release into the request that ends a lane's run. Misses are numbered per
eye when their way is allocated, and every request records the newest miss
number at its creation. The fill path marks completed misses in a bitmap,
and a frontier advances over them in order. The filter pops a request only
once the frontier has passed its number.

A bank registers its allocation and pushes the miss into its miss queue in
the next cycle, with the number attached there. The numbering therefore
starts from registers only. Within a clock the misses are numbered in bank
order, and each bank's number is one of four candidates formed from the
newest number, selected by the count of lower banks that allocated. The
newest number of a cycle counts every allocation decided up to the cycle
before, which is the value a request made in that cycle records. The window
test is made one cycle ahead into a register. Its limit is the window size
less 2 x 4 numbers, which leaves room for the allocations of the cycle in
which the test is made and of the cycle in which it is used.

A bank queues the lookups of each request and reads a set's eight tags from
one word of its tag RAM, deciding hit or miss in the next cycle (section
4.4). The reference count of a line is the difference of two 6-bit counters
that wrap. Apart from the clearing after reset, the acquire count is written
only by the lookups and the release count only by the bank's release
pipeline (section 4.5), so no count has two writers. A hit waits while its count plus the lookup's references, up to six
with four pixels per clock, would exceed 63. At most 1,024 misses (fewer in
caches below 1,024 lines) lie between the frontier and the newest miss. A
lookup that would allocate waits while the test of the previous cycle found
fewer than eight numbers left in that window.

The first group of a frame waits until the previous frame's lookups and miss
addresses have left the banks. It then latches the buffer descriptor and,
when the frame took a new buffer, clears every line valid flag. Lines with
references or fills pending keep them, so they are not reallocated until
released and filled. Tags hold tile coordinates only, so no generation number
can wrap.

4.1 Replacement
---------------

The unit counts bands in a 5-bit band sequence. It advances after every
request that ends a band, including the empty marker of a band cut short, and
it is neither reset nor restarted at a frame start. Every lookup that hits or
allocates a line writes the sequence value of its request into that line's
last-use stamp. A miss chooses its way among the free ways of the set, which
are those with no reference and no fill pending, in the order below.

.. list-table::
   :header-rows: 1

   * - Order
     - Ways taken
   * - 1
     - Free ways that are not valid
   * - 2
     - Free valid ways whose last use is the most bands ago, the age being
       (request stamp - line stamp) mod 32, where the request stamp is the
       sequence value that the lookup's own request carries
   * - 3
     - Among several ways of equal rank, the first at or after the way that
       follows the bank's last allocation

The stamps of the set are read with its acquire counts, and stage 1 compares
their ages and combines the order with the free ways. Only a lookup writes a
stamp, and the word written by the lookup leaving stage 1 is forwarded to the
next lookup of its set, so the order is exact and stays so while the lookup
waits.

A line read by the leading channel of the chromatic spread is read again by
another channel in every band until the trailing channel has passed it, so
its stamp stays young, and the lines whose last reader has passed are taken
first. A referenced or pending way is never taken, so a miss waits only while
every way of its set is referenced, pending or released too recently to be
seen by stage 1 (section 4.5). The stamp cannot
tell apart two lines last used in the same band, and a line unused for 32
bands looks new again. Both cost at most a refetch.

A frame start changes no stamp. When the frame takes a new buffer every valid
flag is cleared, so the old buffer's lines go first once their references and
fills have cleared. The lines of an abandoned band keep their stamps and age
like any other, and its empty marker advances the sequence. A fill that
completes with an error is written as border color, and its line is marked
invalid as it completes, so later lookups miss, the requests already queued
still read it, and it is the first victim once they have released it.

4.2 Tag RAM
-----------

The tag RAM of a bank is a one-port RAM (``bat_ram_1rw``) of one word per set
holding the eight tags. An allocation writes the whole updated word into a
row buffer, which always holds the newest word of its set, and stage 1 takes
the buffer's word instead of the RAM's when the sets match.

The port use of a cycle is chosen from registers, so the stage 1 decision
reaches no pin of the RAM. The buffer is written to the RAM in the cycle
after every allocation. In a cycle after stage 1 waited, the RAM is read
again at the set of stage 1, and in every other cycle with a job it is read
at the set of the head's next lookup, whether or not that lookup issues. A
lookup issues only in a cycle that reads its set. An allocation in the cycle
of a buffer write leaves the earlier word to the RAM and the new one to the
buffer, so two allocations in a row cost the issue two cycles.

The RAM output is valid in the cycle after the read only, and stage 1 keeps
no copy of it. A lookup that waits in stage 1 has its set read again in
every following cycle (section 4.4). The wrapper is built without its read
hold register (READ_HOLD 0).

4.3 Line State RAMs
-------------------

The state of a bank's lines is held as listed below. S is the number of sets
per bank, CACHE_LINES / 32, and every RAM word holds the eight ways of one set,
way w in bits w times the field width. Each RAM port makes at most one access
per clock.

.. list-table::
   :header-rows: 1

   * - State
     - Storage
     - Word (bits)
     - Written
     - Read
   * - Line valid, fill pending
     - Flops, one bit per line
     - None
     - Stage 1, fills, frame start
     - Stage 1, the set's eight bits
   * - Tag
     - Tag RAM, ``bat_ram_1rw``
     - 8 x 22
     - From the row buffer (section 4.2)
     - Issue
   * - Acquire count and stamp
     - Use RAM, ``bat_ram_1r1w``
     - 8 x (6 + 5)
     - Stage 1, by a lookup that takes references, and the clearing
     - Issue
   * - Release count
     - Release RAM, ``bat_ram_1r1w``
     - 8 x 6
     - Release stage R1 and the clearing
     - Release stage R0
   * - Release count, lookup copy
     - Release view RAM, ``bat_ram_1r1w``
     - 8 x 6
     - Release stage R1 with the same word as the release RAM, and the
       clearing
     - Issue

The RAMs built at 2,048 slots per bank (S = 256) are given below, per bank,
as chosen by the rules of section 8.1. At 256 slots per bank or fewer the
three ``bat_ram_1r1w`` arrays are 4,096 bits or less and are built from
flops.

.. list-table::
   :header-rows: 1

   * - RAM
     - Size
     - Macros
   * - Tag RAM
     - 256 x 176
     - 6 x fakeram7_128x64
   * - Use RAM
     - 256 x 88
     - 4 x fakeregfile_128x64
   * - Release RAM
     - 256 x 48
     - 2 x fakeregfile_128x64
   * - Release view RAM
     - 256 x 48
     - 2 x fakeregfile_128x64

A line holds (acquire - release) mod 64 references. Stage 1 computes this
count from its copy of the set's release counts, which holds every release
that R1 has written up to the previous cycle (section 4.4). Releases still
in the queue or in R0 are not in it, so stage 1 sees a count at or above the
true one. A line that has just been released can look referenced for a few
more cycles, and a line with a reference never looks free. The count seen by
stage 1 never exceeds 63, because it is at most the count checked by the
last lookup that took references on the line plus those references, and a
later copy of the release count is never smaller. The 6-bit difference
therefore never wraps, and a line is free exactly when its acquire count
equals its copied release count and no fill is pending.

4.4 Lookup Pipeline
-------------------

A lookup passes through two stages, issue and stage 1. The actions of each
stage are listed below. A lookup that takes references is one with at least
one reference that completes stage 1, whether it hits or allocates.

.. list-table::
   :header-rows: 1

   * - Stage
     - Action
   * - Issue
     - Picks the first lookup of the job queue head not yet issued, and
       issues it when stage 1 is empty or completes in this cycle, the RAMs
       are read at its set in this cycle (section 4.2) and, for the job's
       last lookup, the result queue holds fewer than its depth counting a
       last lookup in stage 1. The job is popped with its last lookup.
   * - Issue
     - Reads the use RAM, the release view RAM and, unless the row buffer is
       written, the tag RAM. The read set is that of stage 1 in a cycle
       after stage 1 waited (a re-read), else that of the head's next
       lookup, whether or not the lookup issues.
   * - Issue
     - Registers into stage 1 the lookup, its set, the request's stamp and
       the job's last-lookup flag. Sets the use forward flag when stage 1
       takes references in this cycle on the read set, with the word it
       writes, and the release forward flag when R1 writes the read set in
       this cycle, with the word R1 writes.
   * - Stage 1
     - Takes the tag row from the row buffer when its set matches, else from
       the tag RAM. Takes the use word from the use forward register when its
       flag is set, else from the use RAM. Takes the release word from the
       release forward register when its flag is set, else from the release
       view RAM. The words are current only in a cycle after an issue or a
       re-read, and stage 1 decides only in such a cycle.
   * - Stage 1
     - For each way forms count = (acquire - release) mod 64, free = (acquire
       = release) and not pending, hit = valid and tag equal, and the age
       (request stamp - line stamp) mod 32. Chooses the hit way or the
       victim by the order of section 4.1.
   * - Stage 1
     - Completes in a cycle after an issue or a re-read when the lookup is
       empty, or it hits within the count limit, or it misses with a victim
       found, room in the miss queue for it and for the miss waiting for its
       number, and the window register set. The result queue always has room
       for it.
   * - Stage 1
     - On completion with references writes the whole use word at its set,
       with acquire + references and the request's stamp in the chosen way.
       An allocation also sets the way's valid and pending flags, writes the
       row buffer and registers the miss, which enters the miss queue in the
       next cycle with its number. The result slots are written for the
       references.

The conditions under which a stage waits are given below.

.. list-table::
   :header-rows: 1

   * - Where
     - Waits while
   * - Job input
     - The job queue is full, or the bank is clearing its RAMs (section 4.6)
   * - Issue
     - The job queue is empty, stage 1 holds a lookup that does not complete,
       the row buffer is written, stage 1 waited in the previous cycle, or
       the head's next lookup is the job's last and the result queue has no
       place kept for it
   * - Stage 1, any lookup
     - The cycle follows a cycle in which stage 1 waited and the RAMs were
       read at another set
   * - Stage 1, hit
     - Count plus references exceeds 63
   * - Stage 1, miss
     - No free way, the miss queue has no room for it and the miss waiting
       for its number, or the window register is clear

While stage 1 waits nothing issues, and from the next cycle on its set is
read again in every cycle. The first cycle after a wait therefore decides
nothing, and the cycle in which the lookup completes issues nothing, so a
wait of n cycles delays the next issue by n + 2 cycles, or n + 3 when it
ends in an allocation. A release that R1 writes to the set of stage 1 in
cycle t is in its release word in cycle t + 1 if the set was read in cycle
t. The forward and bypass paths are listed below. Every word that a RAM
returns for a set written in the same clock is replaced by a forward, so the
bank does not depend on what ``bat_ram_1r1w`` returns in that case.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - When
   * - Row buffer
     - Stage 1 tag row
     - The buffered set equals the set of stage 1 (section 4.2)
   * - Use word written by stage 1 in cycle t
     - Stage 1 in cycle t + 1
     - The set read in cycle t. Any later read finds the word in the RAM.
   * - Release word written by R1 in cycle t
     - Stage 1 in cycle t + 1
     - The set read in cycle t, by an issue or a re-read. Any later read
       finds the word in the RAM.
   * - Release word written by R1 in cycle t
     - R1 in cycle t + 1
     - Same set, since R0 read the RAM in cycle t

The bank checker (``bat_tag_bank_chk``) keeps its own acquire, release and
held counts per line and checks the rules of sections 4.3 and 4.4 in every
tag unit and top-level run. The assertions are listed below.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_use_row_exact``
     - Stage 1's acquire counts and stamps, in a cycle after a read of its
       set, equal every take so far
   * - ``a_view_row_exact``
     - Stage 1's release counts, in a cycle after a read of its set, equal
       every release written by R1 so far
   * - ``a_stale_no_done``, ``a_wait_rereads``, ``a_reread_fresh``
     - Stage 1 decides only in a cycle after a read of its set, and a
       lookup that waits has its set read again from the next cycle on
   * - ``a_reread_addressed``, ``a_fresh_read``
     - A re-read reads all three RAMs at the set of stage 1, and the words
       of a deciding stage 1 come from a read of its set in the cycle before
   * - ``a_result_room``
     - A job's last lookup in stage 1 always has a place in the result queue
   * - ``a_view_not_early``
     - No line has more releases applied than have reached the bank, and
       acquire minus applied releases is at most 63
   * - ``a_free_nothing_queued``
     - A way is free only when it has no reference, no release still queued
       and no fill pending
   * - ``a_alloc_free_line``
     - An allocated way holds no reference and no pending fill
   * - ``a_take_no_overflow``, ``a_release_no_underflow``
     - The held count stays between 0 and 63
   * - ``a_victim_order``
     - The victim follows the order of section 4.1, ties included, with the
       checker's own record of the way after the last allocation
   * - ``a_issue_waits_for_reason``
     - A lookup that stage 1 could take waits only for a tag RAM write, a
       re-read or a result place
   * - ``a_buffer_written_next``, ``a_no_write_in_reread``
     - The row buffer is written in the cycle after every allocation, never
       in a re-read cycle
   * - ``a_miss_staged``, ``a_miss_push_room``
     - A miss enters the miss queue in the cycle after its allocation, with
       its tile and slot, and always finds room
   * - ``a_release_reuse_gap``
     - A released line is allocated no earlier than three cycles after its
       release reaches the bank
   * - ``a_no_needless_wait``
     - Stage 1 completes whenever its counts, flags and queues allow it

4.5 Release Pipeline
--------------------

The request queue registers the releases of a popped request and hands them
to each bank in the next cycle, up to 3 x PAIR_LANES per bank, each with a
slot. A bank pushes them as one entry into its release queue when any of its
lanes releases. The queue holds four entries, eight with PIX_PER_CLK 4, so
that one request with releases in six sets does not stop the requests behind
it. A bank has room when its queue count plus a push in the current cycle is
below the depth. The request queue offers the filter its head only when every
bank that the head releases into has room, which it reads from the head's own
release bits. An offered request keeps its offer until the filter takes it,
because no push arrives without a pop. The two stages of the release
pipeline are listed below.

.. list-table::
   :header-rows: 1

   * - Stage
     - Action
   * - R0
     - Takes the lanes of the queue head not yet applied. The lowest of them
       selects its set, and every remaining lane in that set joins it. The
       increment of each way is the number of joining lanes that name it,
       zero to 3 x PAIR_LANES. Reads the release RAM at the set, marks the
       joining lanes applied, and pops the head when no lane remains.
   * - R1
     - Takes the release word from the previous R1 write when that was in
       the previous cycle to the same set, else from the release RAM read of
       the previous cycle. Adds each way's increment modulo 64 and writes the
       word to the release RAM and the release view RAM at the set, and hands
       it to stage 1 (section 4.4).

Neither stage waits, so the pipeline applies one set per clock. A request
whose releases to a bank lie in one set leaves that bank's queue in one
clock, and one with releases in k sets takes k clocks, at most 3 x
PAIR_LANES. The references of one tile share a slot and so a set, and tiles
of one class that lie close together fall in different sets, so k is about
the number of tiles whose runs end in the request. That is on average the
number of lookups that the bank makes for a request, which is also at most
one per clock. The queue absorbs a request with many sets followed by
requests with one set each. When the runs of one tile end in different
requests more often than they start in different requests, the queue fills
and the filter waits for that bank, and the sustained rate is then one
request per k clocks. The bank checker counts the cycles in which a bank has
no room.

The releases of a request taken by the filter in cycle t are in the bank's
queue in cycle t + 1, and in R0 in cycle t + 2 when no set is still to be
applied ahead of them. R1 writes them in cycle t + 3, and stage 1 can take
the line as a victim in cycle t + 4, whether its lookup waits there or
issues in cycle t + 3. Every set that R0 applies ahead of them from cycle
t + 2 on adds one cycle. The idle flag of a bank, for which the first group
of a frame waits, does not wait for the release pipeline, because a release
changes no tag and no valid flag. The checker asserts the rules of this
section as listed below.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_release_push_room``
     - A push always finds room in the queue
   * - ``a_release_apply_row``
     - Every R1 word equals the releases applied to its set so far
   * - ``a_release_head_progress``
     - The queue head leaves within 3 x PAIR_LANES cycles
   * - ``a_idle_applied``
     - An empty release pipeline has applied every release that reached it

4.6 Initialization
------------------

After reset the bank writes a zero word into the use RAM, the release RAM and
the release view RAM at set 0, 1 and onward, one set per clock, for S clocks.
It holds job_ready low and reports itself busy until the last set is written,
so the unit's first pair waits. No lookup or release reaches the RAMs in that
time. The tag RAM is not cleared, because a tag is compared only while its
valid flag is set and every valid flag is cleared by the reset. Stamps of
invalid ways do not enter the victim order. The checker asserts that the
clearing lasts exactly S cycles and that no job, lookup or release is taken
during it (``a_init_length``, ``a_init_ends``, ``a_init_quiet``).

5. Reorder Buffer
=================

The band store holds two bands of four lines by MAX_WIDTH pixels, and three
with PIX_PER_CLK 4, where a band's four lines take nearly all of the four line
periods of the band before it. A word
holds one beat of PIX_PER_CLK pixels. Each band buffer has its own one-port
RAMs, one per pixel position of a word, so that no write needs a write mask.
Writes carry their band number and frame epoch and are dropped unless that
band of the current frame owns the buffer. A write of an abandoned band
therefore cannot land in the band that reuses its buffer, and a late write
of an earlier frame, such as one cut short by an early vsync, cannot land in
the new frame's band of the same number. The abandoned band's queued
requests still pass the tag unit and filter and return their references, but
their writes are dropped.

Each buffer keeps a state (free, claimed or complete), the band that owns
it, the frame epoch of its claim and an old flag. The epoch is one bit, the
parity of the frame. The walker begins a frame only when no work of its
parity is in flight (section 3), so at most one frame per parity has groups
on their way, and the band and epoch of a write name exactly one frame. The
old flag is set by every frame start that leaves the buffer held and cleared
when the buffer is freed or claimed, and a buffer of the current frame is
one whose old flag is clear. The free flag to the walker is set when any
buffer is free, and a claim takes the free buffer with the lowest number. A
write goes to the claimed buffer of the current frame whose band and epoch
match its own, found by comparing every entry. The formatter finds the
complete buffer of its line's band by band, epoch and old flag.

Each buffer registers its own write (enable, address, pixel mask and data)
in front of its RAMs, so the band match and the address sum end at a
register instead of driving the address pins of every RAM of every buffer.
A write reaches its RAM one clock after the filter sends it. The last write
of a band therefore completes the buffer one clock later as well, on the
edge that writes that word, so the formatter never reads a word still held
in the register. A completion is dropped when the buffer is freed or claimed
in that clock, and a buffer about to complete accepts no further write.

A buffer is normally freed in the clock in which the formatter issues the
last read of its band's last line. An abandonment of bands b and b + 1 frees
the buffers of those two bands of the current frame, and an early vsync
frees every buffer once the line being sent has been read. The formatter makes
the completeness and abandonment tests of a line when it takes the line from
the waiting slot, so at an abandonment it reads no buffer of band b or b + 1.
A line of an abandoned band is sent black even when a late write has
completed its buffer in the meantime.

An ignored start of a band's last line (Belfort-ATW Interface Specification,
section 8.6) is tested in its own cycle. When the band has no complete buffer
of the current frame and is not already abandoned, the reorder buffer
abandons bands b and b + 1 through the same registers as a line that is
taken, and with the same keep flag for band b + 2. The two sources cannot
meet in one clock, because a start is ignored only while the waiting slot is
full and not taken.

A complete band whose last line start is ignored is never read to its end, so
its buffer is given up by a separate rule. The reorder buffer keeps the number
of the latest band whose last line start was ignored in the current frame.
Each buffer has an ended flag, which is set one clock after its band is found
at or below that number. A buffer whose flag is set is freed as soon as
neither the waiting line start nor the line being read matches its band, epoch
and old flag. A frame start frees at once every buffer that no line of the old
frame still needs, and sets the flag of the one that a line still needs. The
compare ends at the flag register, so it adds nothing to the path from the
buffer state to the free flag.

A line keeps the active width, the buffer valid flag and the frame epoch
that were in effect at its line start, so a line of the old frame still
waiting at a frame start is sent with the old frame's width and framing. The
waiting line and the line being sent also carry an old flag, which is set by
every frame start they meet, one in the cycle of the line start included.
A line whose flag is set never abandons a band of the new frame, and the new
frame's abandonment registers never make it black. An early vsync blocks the
take of the waiting line in its own cycle, because the line is dropped and
its buffer freed in that cycle.

The first beat of a line taken on the stream is reported to the sequencer with
its line number one cycle later, for the LATCH_LAST measurement (Belfort-ATW
Interface Specification, sections 8.3 and 8.4), unless the line's old flag is
set or the beat is taken in the frame-start cycle. A line of an earlier frame
therefore never discards a measurement of the new frame. A line is taken only
once no beat of the line before it is left in the formatter, so one flag in
the generator serves every beat in flight.

These frees do not follow band order, so a claim takes the lowest free
buffer rather than a buffer fixed by turn, and the next band takes whichever
buffer came free. At an abandonment of band b the bands b and b + 1 have not
ended, so a buffer held by band b + 2 still means that all three buffers are
held by b, b + 1 and b + 2, and the keep rule of the walker (section 3) is
unchanged.

The filter writes one group per clock, a ``bat_rob_write_t`` per pair lane
(section 9), and every pixel of a group lands in one word. The table below
gives the word and the RAM column of each pixel.

.. list-table::
   :header-rows: 1

   * - PIX_PER_CLK
     - Word of a write
     - Column of slot s in lane g
   * - 1
     - 2 xpair + pix_valid[1]
     - 0, from slot 0
   * - 2
     - xpair
     - s
   * - 4
     - xpair / 2, from a lane that holds a pixel
     - 2g + s

A column is written when its pixel is valid in pix_valid. Band, line, epoch
and the last-of-band flag are taken from lane 0, and ``bat_rob_chk`` asserts
that every lane of a group carries the same values. It also asserts that
every pixel of the active width is written exactly once between the claim
of a buffer and the completion of its band. The formatter reads one word
per beat.

6. Texel Store
==============

6.1 Banks and Sub-Banks
-----------------------

Each eye's texel store has three channel slices of 16 banks. Bank i of a
slice holds texel (x, y) of every line with i = 4 (y mod 4) + (x mod 4), and
channel 0 is red. A channel and bank pair is called a lane, so each eye has
48 lanes. Every lane is split into four sub-banks by the top two slot bits,
which are also the slot's tag bank. A sub-bank is a one-port RAM
(``bat_ram_1rw``) of CACHE_LINES / 4 entries of 16 bits and does one read or
one write per clock. Its read data is selected by the sub-bank of the read,
registered with it.

The filter reads with one enable for the request and one enable per lane.
A lane is enabled only for a texel of nonzero weight inside the buffer, so an
unused lane neither reads nor delays a write. The output of an unread lane is
an old or undefined word, so the filter forces such a texel to zero before
the multiply, which keeps four-state simulation free of X.

Each eye has 192 sub-banks, whose size follows from CACHE_LINES as listed
below.

.. list-table::
   :header-rows: 1

   * - CACHE_LINES
     - Sub-bank entries
     - Sub-bank bits
   * - 256
     - 64
     - 1,024
   * - 512
     - 128
     - 2,048
   * - 1,024
     - 256
     - 4,096
   * - 4,096
     - 1,024
     - 16,384
   * - 8,192
     - 2,048
     - 32,768

6.2 Write Queue
---------------

Every fill beat enters the eye's write queue whole, with its slot, texel mask
and 768 data bits, and sets one pending bit per lane from its mask. With two
bank groups (section 9.4) an entry keeps its data once and a pending bit for
every lane of both groups. For each
lane and sub-bank the write candidate is the oldest entry still pending there.
In one clock a lane can therefore land writes in every sub-bank it does not
read, and the writes of one lane to one sub-bank land in arrival order. An
entry whose pending bits are all clear retires from the head of the queue,
at most two entries per clock, in the clock after its last write.

The queue figures are given in the table below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Queue entries
     - 8
   * - Stall level, entries held after a clock
     - 6
   * - Head wait that raises the stall, clocks
     - 16
   * - Fill-done records
     - 8
   * - Highest queue level
     - 7

6.3 Conflicts and Stall
-----------------------

A read and a write that meet on one sub-bank of one lane in the same clock
resolve in favour of the read, and the write waits in the queue. A read of
one bank group holds only that group's writes. The store
raises a registered stall for the next clock when the queue holds 6 or more
entries after a clock, or when the head entry has waited 16 clocks without
retiring. While the stall is high the filter accepts no request, so no read
enters and every lane writes its candidate in every sub-bank. The head entry
is therefore written in the first stalled clock and retires in the next.
Fill beats are never held back, because the AXI read data path has no
back-pressure.

6.4 Fill Done
-------------

The fill-done of the AXI master comes with the last beat of its fill. It
enters a record queue in arrival order, tagged with the queue entry of that
beat, and is marked landed when that entry retires. The head record goes to
the tag unit in the clock its entry retires or later, one per clock. An entry
retires only when every lane of every group has written it, so with two bank
groups a fill-done leaves after its writes have landed in both. Entries
retire in order and the records follow the same order, so the fill-dones
reach the tag unit in the order of their last beats. With no conflict a beat in clock t is written in
t + 1, and its fill-done reaches the tag unit in t + 2. The frontier, and
with it the release of every request that reads the line, therefore comes
after the last write of the line has landed. The tag unit releases a slot
only after its last read has been popped, and the refill of a slot starts
after that, so a read never targets a slot with queued writes.

An RGBA16F fill is two entries with complementary half masks, and its
fill-done follows the second. An error beat has a full mask and border data,
and the AXI master keeps the error for the rest of the burst, so an error
fill always ends with a whole-line border beat. Both beats of a fill write
the same slot, which is one sub-bank in every lane, and the arrival order
lands the border last whichever beat failed.

A reset clears the queue, the pending bits, the records and the stall.
Queued writes and unsent fill-dones are dropped together with the AXI
master's and tag unit's state. The RAM contents are not reset.

6.5 Depth and Throughput
------------------------

An entry lives at least two clocks, so beats arriving on every clock with no
conflict keep 2 entries in the queue, and the stall level leaves 4 entries
for beats held by reads. Retirement at two per clock lets the queue recover
while beats still arrive on every clock. In the worst case every beat goes to
a sub-bank that some lane reads on every clock. No entry is written until the
level reaches 6, the stall then stops reads, the head is written and retires
in the clock after, so with a beat on every clock the level stays at 7 and
never reaches 8. In that case reads get only the clocks without a beat for
that eye, which is the sub-bank's limit of one access per clock. The stall
ends at most two clocks after the last beat of the run. An entry leaves the
head at most 18 clocks after reaching it, and a record needs at most 8
places, since unlanded records belong to distinct entries and one landed
record leaves per clock.

The bound checker counts stalled clocks in every run and reports them at the
end of the simulation. The measured stalls are listed below. In the unit test
every read enables a random 70 % of the lanes at random slots, so the
sub-banks read are spread evenly, which is harsher than a footprint. With
four pixels per clock both groups are read in this way. With one pixel per
clock a read enables one lane in a random 70 % of the physical banks,
because a footprint never enables more, so it reads at most 12 of the 24
RAM lanes and stalls far less often. The fills start in 30 % of the clocks,
a quarter of them as runs of 16 to 63 fills at one beat per clock, or in
every clock.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Reads stalled
     - Command
   * - Unit test, fills in 30 % of clocks with runs
     - 4.96 % (seed 1), 4.83 % (seed 2)
     - ``make test TESTS="texstore_s1 texstore_s2"``
   * - Unit test, one beat per clock
     - 6.59 % (seed 1), 6.60 % (seed 2)
     - ``make test TESTS="texstore_s1 texstore_s2"``
   * - Unit test, every beat meeting reads, runs of 48 beats and 16 idle
       clocks
     - 74.61 %
     - ``make test TESTS="texstore_s1 texstore_s2"``
   * - Unit test at PIX_PER_CLK 1, fills in 30 % of clocks with runs
     - 0.19 % (seed 1), 0.19 % (seed 2)
     - ``make test TESTS="texstore_p1_s1 texstore_p1_s2"``
   * - Unit test at PIX_PER_CLK 1, one beat per clock
     - 0.26 % (seed 1), 0.24 % (seed 2)
     - ``make test TESTS="texstore_p1_s1 texstore_p1_s2"``
   * - Unit test at PIX_PER_CLK 1, every beat meeting reads
     - 74.61 %
     - ``make test TESTS="texstore_p1_s1 texstore_p1_s2"``
   * - Unit test at PIX_PER_CLK 4, fills in 30 % of clocks with runs
     - 7.99 % (seed 1), 7.82 % (seed 2)
     - ``make test TESTS="texstore_p4_s1 texstore_p4_s2"``
   * - Unit test at PIX_PER_CLK 4, one beat per clock
     - 10.69 % (seed 1), 10.70 % (seed 2)
     - ``make test TESTS="texstore_p4_s1 texstore_p4_s2"``
   * - Unit test at PIX_PER_CLK 4, every beat meeting reads
     - 74.61 %
     - ``make test TESTS="texstore_p4_s1 texstore_p4_s2"``
   * - Three frames at 2,880 pixels with a 15-degree roll, both eyes
     - 0 of 1,374,063 clocks per eye, no underflow line
     - ``make test TESTS=perf_throughput``
   * - One frame of the top window with a pitch of -15 degrees
     - 0 of 462,863 clocks (eye 0), 1 (eye 1), no underflow line
     - ``make test TESTS=perf_throughput_pitch``

In the same unit runs a fill-done reached the tag unit 4.5 clocks after its
last beat on average and 35 clocks at most, 3.4 and 35 clocks at
PIX_PER_CLK 1 and 4.8 and 35 clocks at 4. With reads of its sub-bank in every
clock a lone beat's fill-done came 18 clocks after the beat at every rate.
With four pixels per clock this holds when only one group is read, and with
one pixel per clock when only the RAM of the beat's tile rows is read. A
beat whose sub-bank is read only in the other group, or whose half mask
misses the RAM read, gave its fill-done 2 clocks after the beat. In an
RGBA16F fill whose first half is held, both halves retire together 18 clocks
after the first beat. When the second half is held it reaches the head only
when the first retires, and the fill-done comes after 20 clocks.

7. Cache Sizing
================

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

These counts assume that the live lines are shared evenly among the sets,
and with roll they are not. At 15 degrees the tile rows of a band move by
about one tile row for every four tile columns, and the reversed tile row in
the set index (Interface Specification, section 10.1) scatters the columns of
a band over the sets of a bank as if at random. Some sets must then hold more
live tiles than their eight ways while others have room. At 4,096 pixels with
a 16-texel spread a set holds 6.2 live tiles on average and up to 16, and in
an overfull set the last-use order takes the line that the trailing channel
of the spread reads next, so the tile is read again (Measured Results,
section 2.5). A replay of the model's tiles reads every tile once in a fully
associative cache of 4,096 lines at the 8-texel spread of 2,880 pixels, so
the loss of that size also comes from the set index and not from its size.

8. Memories
===========

8.1 RAM Wrappers
----------------

Every RAM is a ``bat_ram_1rw`` (one port, read-first) or a ``bat_ram_1r1w``
(one read and one write port with a write mask). An array of 4,096 bits or
fewer is built from flops. A larger ``bat_ram_1rw`` is tiled in depth and
width from one type of ASAP7 one-port macro (fakeram7). The type is chosen at
elaboration as the one with the smallest total footprint, counting the 2 um
placement halo on every side, and the table of sizes sits in
``bat_ram_pkg``. A larger ``bat_ram_1r1w`` is tiled from one register-file
macro (fakeregfile) only if it needs at most four of them. Anything larger
stops elaboration with a message naming the instance, and the owning unit
builds it from one-port RAMs.

A macro returns the read word one cycle after the read, and the old word in a
write cycle. Its output is lost in a cycle without a read, so a wrapper on
macros keeps the last read word in a register while READ_HOLD is set (the
default), which matches the flop build. The units below clear READ_HOLD
where they take the word only in the cycle after the read. A
``bat_ram_1r1w`` read of the word that its write port writes in the same
clock returns the old word, in the flop build and in the simulation model of
the register-file macros. The macros' Liberty files do not state that case,
so the tag bank replaces every such word with a forward (section 4.4). Simulation models
of the macros, with the macros' own names and ports, sit in ``dv/macros``.
Synthesis takes the macros as black boxes from their Liberty files.

The arrays over 4,096 bits that these rules build in the default
configuration are listed below. The texel store and the tag bank RAMs have
their own sections.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Organisation
     - Macros
   * - Request queue, per eye
     - 1,024 x 228 samples and 1,024 x 201 slots
     - Two banks of 512 entries for each
     - 8 x fakeram7_256x256
   * - Band store, per eye
     - 2 x 4 x 2,880 pixels of 30 bits, 3 buffers with PIX_PER_CLK 4
     - One 5,760 x 30 RAM per buffer and pixel position
     - 12 x fakeram7_2048x39
   * - Mesh vertex ring, per eye
     - 4 rows x 2 parities x 46 x 194
     - One RAM per row slot and parity
     - 56 x fakeram7_64x28
   * - Read tracker entries
     - 512 x 83
     - Two copies
     - 12 x fakeram7_256x32
   * - Pair queue
     - 16 x 378
     - One register per entry
     - none, flops

8.2 FIFOs
---------

A ``bat_fifo`` deeper than 16 entries keeps its entries in two one-port banks,
entry n in bank n mod 2, behind a two-entry prefetch buffer. The bank ring
has an even number of entries, one more than DEPTH when DEPTH is odd, so
consecutive entries always alternate banks. A RAM read always gets its bank.
A push to the bank being read waits one cycle in a staging register and is
written in the next cycle. RAM reads and RAM writes each step through
consecutive entries, so in that next cycle both use the other bank, the
staged word always lands, and it is never the entry being read. Push and pop
therefore each keep one transfer per clock, and push_ready and pop_valid
depend only on the count. ``bat_fifo_banks_chk`` asserts the rule and checks
every read word against the last write of its entry.

A FIFO of up to 16 entries keeps one register per entry, so synthesis never
infers a memory from it.

8.3 Band Store
--------------

The filter writes only a buffer in state CLAIMED and the formatter reads
only a buffer in state COMPLETE. A buffer leaves COMPLETE only after the last
read of its last line has been issued, also at an early vsync or an
abandonment, and the walker claims only a free buffer. A write and a read
therefore never meet on one buffer. If a claim of a busy buffer broke this,
the read would keep the port and the write would be dropped.
``bat_rob_chk`` asserts that they never meet.

At four pixels per clock a buffer's RAMs are read in every cycle of a line
that reads the buffer, not only in the cycles that issue a beat. The read
enable and the address select then come from a register set with the line,
because a gate in front of the address pins drives 48 macros and leaves no
time for the output credit. A read without a beat fetches the word that the
next beat reads again. A write to that buffer is dropped for the whole line,
and ``bat_rob_chk`` asserts that the registered write of a buffer never meets
a line that reads it.

8.4 Mesh Vertex Ring
--------------------

The fetch position names the burst after the one in the request register,
and that burst is loaded in the cycle in which the offered one is taken. A
burst whose row the ring can take is therefore offered in the next cycle,
which ``bat_mesh_chk`` asserts (``a_req_back_to_back``). A row's slot count is
cleared when its first burst is loaded, which happens only after the slot's
previous row has fully arrived and the walker has left it.

A beat writes one entry of both parity RAMs of its row slot, and a walker
read reads both parity RAMs of the slots of rows r and r + 1. Beats cannot
wait, so a beat write keeps the port and a read of the same slot in that
cycle returns no data. The slot being written holds a row that has not fully
arrived, so the lost read is always of a row that is not ready yet, whose
vertices are not defined in any case. The walker can read such a row only as
the second row of a lower corner. ``bat_mesh_chk`` asserts that a read which
meets a write is of a row that is not ready. The ring keeps the selected vertices of the last read in a
register, because the walker uses them for three channels.

8.5 Read Tracker
----------------

The tracker writes an entry's record when the read is issued and reads it at
every returning beat. It keeps two one-port copies of the entry store and one
bit per entry naming the copy that holds the record. An issue writes the copy
that the beat of that cycle does not read, so issues and beats never wait for
each other. ``bat_axi_tracker_chk`` asserts that the two never use one copy
in a cycle.

Free entries are kept as one flag per entry. Each cycle the flags of the next
cycle, with the issue cleared and the last beat's entry set, go through a
tree of pairs to the lowest free entry, which is registered together with a
ready flag. An issue therefore takes the lowest free entry, and after reset
the entries are handed out in order from 0.

Only the oldest read of an ID takes beats, and its last beat clears its beat
count and error flag before the next read of that ID takes one. The tracker
therefore keeps one record per ID (256 at 512 entries, one per entry below).
A beat reads its record in stage 1, and one incrementer updates it in stage
2. A beat of the same ID in stage 2 is forwarded to the read.

9. Pixel Rate
=============

9.1 Pair Lanes
--------------

The pixel pipeline carries PIX_PER_CLK pixels per clock as pair lanes. A pair
lane is one ``bat_pair_t`` record and everything that the tag unit, texel
store and filter build for it. The lanes of one clock form a group, which
moves through every interface as one transfer with one valid and one ready.
The lane records of a group carry the same band, line and flags. Group m of
a line is the m-th group of that line in x, as listed below.

.. list-table::
   :header-rows: 1

   * - PIX_PER_CLK
     - Pair lanes
     - Pixels per lane
     - Pixels of lane g in group m
     - xpair of lane g
   * - 1
     - 1
     - 1
     - m, held in slot 0
     - fl(m / 2)
   * - 2
     - 1
     - 2
     - 2m and 2m + 1
     - m
   * - 4
     - 2
     - 2
     - 4m + 2g and 4m + 2g + 1
     - 2m + g

With one pixel per clock the pixel's coordinates, samples and result always
sit in slot 0 of its record, and pix_valid gives its position, 01 for an
even m and 10 for an odd m. Slot 1 is not built. An empty marker has
pix_valid 00 in every lane.

9.2 Walk Order
--------------

The interpolator produces one group per clock. Inside a block of 16 by 4
pixels the groups go down each group column over the four lines before
moving right, as the pairs do with two pixels per clock. A block therefore
takes 64, 32 or 16 clocks for one, two or four pixels per clock. Group k of
block i lies on line k mod 4 in group column c = fl(k / 4), as the table
below shows.

.. list-table::
   :header-rows: 1

   * - PIX_PER_CLK
     - Groups per block
     - Pixels of group column c
     - Lane records
   * - 1
     - 64
     - 16 i + c
     - xpair 8 i + fl(c / 2), pix_valid 01 for even c and 10 for odd c
   * - 2
     - 32
     - 16 i + 2 c and 16 i + 2 c + 1
     - xpair 8 i + c
   * - 4
     - 16
     - 16 i + 4 c to 16 i + 4 c + 3
     - lane g holds 16 i + 4 c + 2 g and the next pixel, xpair 8 i + 2 c + g

The block setup takes one channel and axis per clock, six in all, through
two stages, and writes the top and step of every pixel of a group and the two
strides of that channel and axis into the next-block bank. The column at the
head of the queue stays there until its last channel and axis have been read,
and is then popped and kept as the next block's left column. A block's setup
is done eight clocks after it starts, within the 16 clocks of the shortest
block. The runner holds the top, step and accumulator of each pixel and adds
the strides to the top and step at the end of each group column. The runner,
output stages and pair queue are built for PIX_PER_CLK pixels, so a one-pixel
build holds a single pixel's accumulators and fade datapath. The queue stores
the group's coordinates, fades and tag once, and the lane records are formed
at its output. An empty group
carries no pixel in any lane, and its lane g has xpair g.

With four pixels per clock the corner path must deliver a corner column every
16 clocks to keep its lead of two blocks, which is 12 corner requests of both
eyes to the shared vertex transform in that time. A change of slice empties
the corner path before the new slice's first request, so the eight columns
issued ahead at this rate hold the interpolator busy across the change. At the
start of a frame the corner path has no lead, and when the vertex transform
takes a request in only half of the cycles the first band can wait a few
cycles between its first blocks.

The walker bench's throughput runs gave the figures below, measured by
``make test`` over every band of two frames of 2,880 by 16 pixels. The bench
returns every corner 32 clocks after it takes the request, two more than
VX_LATENCY, and a shared run takes a request in a random half of the cycles.

.. list-table::
   :header-rows: 1

   * - Run
     - PIX_PER_CLK
     - Corner requests taken
     - Groups
     - Cycles
   * - walk_p1_throughput_c16
     - 1
     - Every cycle
     - 92,160
     - 92,160
   * - walk_p1_throughput_shared
     - 1
     - Half
     - 92,160
     - 92,160
   * - walk_throughput_c16
     - 2
     - Every cycle
     - 46,080
     - 46,080
   * - walk_throughput_shared
     - 2
     - Half
     - 46,080
     - 46,080
   * - walk_p4_throughput_c16
     - 4
     - Every cycle
     - 23,040
     - 23,040
   * - walk_p4_throughput_c64
     - 4
     - Every cycle
     - 23,040
     - 23,040
   * - walk_p4_throughput_shared
     - 4
     - Half
     - 23,040
     - 23,040
   * - walk_p4_throughput_shared_s12
     - 4
     - Half
     - 23,040
     - 23,047

The walker's size follows the pixel rate. ``make synth-unit UNIT=bat_walk
SYNTH_KEEP=1000``, with ``BAT_PARAMS="PIX_PER_CLK 1 MAX_WIDTH 1280"`` or
``BAT_PARAMS="PIX_PER_CLK 4"`` for the other rates, gave the figures below
before placement at the slow corner. The worst path runs from the ready mesh
rows to ``walk_rob_band_start`` at every rate, and the worst path between
registers from the fade gain register into the first stage of a fade
multiplier. Synthesis Timing, section 7.5, gives the cells of each submodule.

.. list-table::
   :header-rows: 1

   * - PIX_PER_CLK
     - Cells
     - Area (µm²)
     - Worst slack (ps)
     - Worst register-to-register slack (ps)
   * - 1
     - 68,624
     - 9,367
     - 482.9
     - 896.1
   * - 2
     - 106,295
     - 14,496
     - 447.6
     - 773.4
   * - 4
     - 189,615
     - 25,958
     - 394.6
     - 429.2

9.3 Tag Unit
------------

Each pair lane has its own 12 tag lanes (channel and tile class), with their
own runs and releases, and the mapper maps every lane of the group in the
same clock. A run continues only within its own pair lane, so two lanes that
read one tile hold one reference each. A bank job holds the references of
one request to that bank, one per pair lane and channel (``LANE_REFS``, index
lane times 3 plus channel). References to one tile are merged into one
lookup, which is placed at the first of them, so a job has at most 6 lookups
and the bank still checks one per clock. The tile compares of the merge are
made in the mapper's last stage and registered with the request, and so is
the compare of each lane tile with the previous request's, which decides
whether a run continues. A pop of
the request queue releases up to 6 references per bank, which the bank's
release pipeline applies one set per clock (section 4.5).

The request queue is built as two FIFOs of REQ_DEPTH entries, one entry per
group in each. The sample queue takes a group's samples as the group leaves
the mapper, and the slot queue takes the rest once the bank results are in,
so the samples never wait in flops for the lookups. Both are popped together,
and the queue holds at most REQ_DEPTH groups from the mapper to the filter,
including those whose lookups are still running. In the slot queue band,
line, flags and miss number are held once, and each pair lane adds its
pix_valid, xpair, releases and lane slots. A lane's slot always lies in the
bank of the lane's tile class, so only the slot within the bank is stored,
and the bank number is put back as the request leaves. With one pixel per
clock only the slot 0 samples are stored. The entry widths are given in the
table below.

.. list-table::
   :header-rows: 1

   * - PIX_PER_CLK
     - Sample queue entry (bits)
     - Slot queue entry (bits), CACHE_LINES 256
     - Slot queue entry (bits), CACHE_LINES 8,192
   * - 1
     - 114
     - 141
     - 201
   * - 2
     - 228
     - 141
     - 201
   * - 4
     - 456
     - 251
     - 371

A pair lane is split as with two pixels per clock, and each lane decides on
its own. A group in which any lane splits goes out as two requests. The
first carries pixel 0 of every split lane and both pixels of the other
lanes. The second carries pixel 1 of every split lane, while the other lanes
have pix_valid 00 and no tag lane in use. The first request keeps the
group's frame start and the second its band end. STEP_STALLS counts every
split pair lane, so a frame gives the same count as with two pixels per
clock. The first request of a split group counts one, and the second counts
one more when both lanes split. With one pixel per clock a footprint is 2 by
2 texels, and the mapper builds no split logic.

The mapper, the run logic, the job build and the request queue each take a
whole group in one clock, so the unit accepts one group per clock while its
lookups hit and no group splits.

9.4 Texel Store
---------------

Each pair lane reads its own bank group, and every fill writes every group.
The groups share the eye's one write queue, whose entries hold a pending bit
for every lane of both groups, and its one record queue. An entry therefore
retires, and its fill-done leaves, only once the beat has been written in
both groups, and the one stall stops the reads of both. The banks of each
rate are listed below.

.. list-table::
   :header-rows: 1

   * - PIX_PER_CLK
     - Bank groups
     - Banks per channel slice
     - Bank of texel (x, y)
     - Footprint read without conflict
   * - 1
     - 1
     - 4
     - 2 (y mod 2) + (x mod 2)
     - One pixel, 2 by 2 texels
   * - 2
     - 1
     - 16
     - 4 (y mod 4) + (x mod 4)
     - One pair, up to 4 by 4 texels
   * - 4
     - 2
     - 16 per group
     - 4 (y mod 4) + (x mod 4)
     - Two pairs, up to 4 by 4 texels each

With one pixel per clock a bank holds four texels of each line, those with
the same x mod 2 and y mod 2. It is built as two one-port RAMs of 32 bits,
one for tile rows 0 and 1 and one for rows 2 and 3, so each half beat of an
RGBA16F fill writes whole words. Texel (x, y) sits in the RAM of rows
2 (y div 2) and 2 (y div 2) + 1, in the low half of the word when x < 2. The
read port keeps its 16 lanes per channel at every rate, numbered
4 (y mod 4) + (x mod 4). A lane enables the RAM that holds its texel and
takes its half of the word read, so a one-pixel footprint, which touches
every x mod 2 and y mod 2 once, enables at most one lane per bank. The
sub-banks, write queue, stall and fill-done rules of section 6 apply to
every bank group unchanged, with a lane being one channel, bank and RAM, so
each eye has 24 lanes with one pixel per clock and 96 with four.

The sub-banks of one eye are listed below. Each has CACHE_LINES / 4
entries and is a ``bat_ram_1rw`` of section 8.1, so it is built from flops up
to 4,096 bits.

.. list-table::
   :header-rows: 1

   * - PIX_PER_CLK
     - Sub-banks
     - Sub-bank width
     - Sub-bank bits at 8,192 lines
     - Macros at 8,192 lines
     - Macros at 4,096 lines
   * - 1
     - 96
     - 32
     - 65,536
     - 96 x fakeram7_2048x39
     - 384 x fakeram7_256x32
   * - 2
     - 192
     - 16
     - 32,768
     - 192 x fakeram7_2048x39
     - 768 x fakeram7_256x32
   * - 4
     - 384
     - 16
     - 32,768
     - 384 x fakeram7_2048x39
     - 1,536 x fakeram7_256x32

At 1,024 lines a 32-bit sub-bank is one fakeram7_256x32 and a 16-bit one is
built from flops. At 512 lines and fewer every sub-bank is built from flops.

9.5 Filter and Reorder Buffer
-----------------------------

The filter builds one pixel datapath per built slot, so 1, 2 or 4 of them,
and pops one group per clock. Each pair lane has its own texel store read
port and bank group, and the group's single enable and stall serve both. It
writes one ``bat_rob_write_t`` per pair lane in the same clock, 8 clocks
after the pop at every rate, and the band store places each by its xpair and
pix_valid. With one pixel per clock the datapath of slot 0 filters the pixel
whenever pix_valid is not 00, whichever of the two pixels it names, and the
pixel field of slot 1 is written as zero.
