.. =============================================================================
.. mutants.rst: one-line RTL faults for mutation testing
.. =============================================================================

================
Mutation Table
================

1. Method
=========

The rows of the table in section 5 are deliberate test bugs. Each is a
one-line fault on a line drawn with shuf across the units, with its fault
taken from a fixed list of operators by ``scripts/mutants.py draw``.
``make mutants`` applies each row to a copy of the repository under
``build/mutants/`` and runs the named test run on it. A row is killed when
that run fails, its cycle watchdog included. A build error or a wall-clock
time-out is not a kill. The product source is never changed. Rows are only
added by later draws, and a row leaves only if it no longer builds or its
line is gone, with the reason written in section 4.

A copy builds only the test of its own row. Every copy shares one ccache
folder when ccache is installed, so only the C++ files that the fault changes
are compiled again. The folder is ``build/ccache`` unless CCACHE_DIR is set.

2. Finding a Row
================

A row is found by its old text, not by its line number, because the line
numbers move as the RTL is edited. When the old text occurs once in the
file, that line is taken. When it occurs more than once, the anchor column
picks the line whose nearest non-blank neighbours hash to the recorded value
(``k:hash``, with k lines on either side). A row whose text is gone, or whose
anchor no longer singles out one line, fails the run. It is never skipped.

``make mutants-check`` lists every row as found (at its recorded line),
moved (found at another line), ambiguous or gone, and fails on the last two.
After the RTL has been integrated, ``python3 scripts/mutants.py check
--update`` writes the new line numbers and anchors of the rows that were
found into the table. An ambiguous row is anchored again by naming its line,
once it has been read in the source, with ``--update --pin M026:87`` for
example.

3. Results
==========

The outcomes that ``make mutants`` reports are listed below. The run fails
on any other outcome, and also when ``dv/mutant_known.list`` waives more than
two rows.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Meaning
   * - killed
     - The row's test run failed on the mutated copy
   * - waived survivor
     - The run passed, and the row is waived with its reason in
       ``dv/mutant_known.list``
   * - equivalent
     - The row is listed as equivalent, and its miter proof
       (``formal/equiv/<id>.sby``) passed
   * - survived
     - The run passed and the row is not waived
   * - no-build, time-out
     - The copy did not build or the run ran out of wall-clock time
   * - line gone, line ambiguous
     - The old text was not found, or not in exactly one place
   * - unknown run
     - The row names a run that ``dv/tests.list`` does not hold
   * - equivalence fail, timeout, unknown, error
     - The miter proof of an equivalent row did not pass
   * - no equivalence proof
     - An equivalent row has no ``formal/equiv/<id>.sby``

The last full run of ``make mutants`` (two rows at a time, on a machine
shared with other jobs at a load average of about 30 on 8 cores) reported 25
rows killed, M022 and M026 equivalent and M001, M004 and M027 waived. It took
4 minutes 1 second with the compiler cache of earlier runs. The first run
started with an empty cache, which served about half of its C++ compiles,
and took 23 minutes 27 seconds. It ran the test of M026 instead of its
proof, which was not yet listed. That run failed, because three rows were
waived where at most two are allowed. Since then M004 has left the table
(section 4), M027 is killed by ``homography_s1``, rows M001 and M002 have
left the table and rows M033 and M034 have been drawn. Rows M027, M003, M032,
M033 and M034 and the two miter proofs were run alone after these changes:
M003 and M034 are killed by ``tag_walk_s1``, and M032 and M033 survive it.

Rows M036 to M044 and M047 were drawn after that run and have not been
part of a full run. Each was run alone with ``python3 scripts/mutants.py run
--rows <id> --jobs 1``, the runner that ``make mutants`` calls for every row,
with COVERAGE=0 and a compiler cache that held the builds of earlier runs of
the same rows. Their outcomes are listed below with the check that failed
and the wall-clock time of the row (copy, build and test run, or the miter
proof). The first pass of the ten rows first drawn, M035 to M044, took
108 seconds with only the unmutated unit builds in the cache.

.. list-table::
   :header-rows: 1

   * - Row
     - Outcome
     - Failing check
     - Time (s)
   * - M036
     - Killed by ``texstore_s1``
     - ``a_queue_peak`` of the texel-store checker
     - 16.5
   * - M037
     - Killed by ``axi_rd_os512_s1``
     - Mesh beat with no read in flight, cycle 6
     - 8.8
   * - M038
     - Killed by ``axi_rd_os512_s1``
     - RGBA16F texel is 0 where the border value is expected
     - 10.7
   * - M039
     - Killed by ``axi_rd_os512_s1``
     - RGBA16F texel differs from the expected value
     - 9.7
   * - M040
     - Killed by ``axi_rd_os512_s1``
     - RGBA16F texel differs from the expected value
     - 9.9
   * - M041
     - Killed by ``seq_directed``
     - Early vsync not flagged
     - 2.1
   * - M042
     - Proved equivalent
     - None, see below
     - 29.7
   * - M043
     - Proved equivalent
     - None, see below
     - 118.5
   * - M044
     - Killed by ``rob_p4_s4``
     - Pixel of line 12 differs from the expected value
     - 1.7
   * - M047
     - Killed by ``texstore_s1``
     - ``a_queue_peak`` of the texel-store checker
     - 12.6

The rows that are not killed are listed below with the evidence for each.
M022, M026, M042 and M043 are proved equivalent. The SymbiYosys miter of
each row, started from reset, passed, so no test can tell the mutant from
the product. M032 and M033 are waived by reading alone.

.. list-table::
   :header-rows: 1

   * - Row
     - Outcome
     - Reason
   * - M022
     - Proved equivalent from reset (``formal/equiv/M022.sby``, k-induction
       of depth 2)
     - The submission-queue head resets to 3 instead of 0. The ring then
       holds every entry three slots further round, which no port shows
   * - M026
     - Proved equivalent from reset (``formal/equiv/M026.sby``, k-induction
       of depth 2)
     - The store-pending flags are set instead of cleared at a start. Only
       the store state reads them, and the last step of every computation
       sets them before that state is entered
   * - M042
     - Proved equivalent from reset (``formal/equiv/M042.sby``, PDR after
       signal correspondence)
     - The latch offset of the sequencer resets to all ones instead of zero.
       Only the difference and advance states read it, and the scheduler
       reaches them only through the product state, which loads the offset
   * - M043
     - Proved equivalent from reset (``formal/equiv/M043.sby``, PDR after
       signal correspondence)
     - The border color register of the filter resets to all ones instead
       of zero. It is reloaded every cycle, and in the one cycle after reset
       that holds the reset value the request ready flag is still low, so no
       pixel is at stage 7
   * - M032
     - Waived, not proved
     - The default of the hit way is read only when a way hits, where the
       loop overwrites it, so a miss never uses it
   * - M033
     - Waived, not proved
     - The buffer-change flag of the tag unit is set instead of cleared at
       reset. It only makes the first frame-start pair clear every line
       valid flag, which the reset has already cleared, and no lookup is
       made before that pair

Row M027 loads the homography's step counter with all ones at a start
instead of zero. The counter wraps to zero one cycle later, so every
homography writes the same values one cycle late. The Belfort-ATW Interface
Specification, section 8.3, places the matrices 104 cycles after the latch,
and ``homography_s1`` fails when a matrix appears in any other cycle.

A miter holds the product and the mutated copy on the same inputs, with
reset in its first step, and compares every output. Lemmas that relate the
registers of the two copies, read through hierarchical names, make the output
checks provable by induction, and every lemma is proved with them. Registers
without reset power up alike in both copies of the homography miter. The
submission-queue miter lets them power up freely and compares the retire
FIFO's head only while that FIFO holds an ID. ``make equiv`` runs only these
proofs, and its last run (four proofs, one at a time) took 3 minutes 14
seconds. An output inverted in a further copy (the homography's busy flag,
or the queue's drop flag on top of the M022 fault) makes the miter fail, which shows that its assumptions leave the
checks live.

The miters of M042 and M043 are proved by ABC's PDR after signal
correspondence (``abc scorr; pdr``). The induction step of the M042 miter
did not finish in ten minutes with bitwuzla, nor in 150 seconds with yices,
z3 or boolector, and a miter of two ``bat_mul`` copies on equal operands
alone timed out after 60 seconds with bitwuzla. The solvers appear to
compare the two multipliers bit by bit. Signal correspondence merges the
matching registers of the two copies before PDR runs, but its candidates
must hold in the initial state. The two proof scripts therefore power every
register without reset up as zero in both copies (``setundef -zero
-init``), which is a narrower premise than those of the other two miters.
The M043 miter is built at the default of two pixels per clock for eye 0.
Run by hand with ``read_slang -G PIX_PER_CLK=1``, it also passed at one pixel
per clock in 54 seconds. At four pixels per clock it timed out after ten
minutes, so that rate is not proved.

Both miters fail on a further copy with a visible fault. For M042, a copy
that also drops the offset load of the product state fails ``l_offset``, and
one with the homography start inverted fails ``a_outputs``. For M043, a copy
with the write valid inverted fails ``a_outputs``, and a copy whose border
register is never reloaded fails ``l_border_out`` under the proof script
and, with the lemmas removed, ``a_outputs`` in a 14-step BMC.

The miters use SymbiYosys rather than eqy, because eqy cuts both designs at
registers of the same name and compares the pieces from any state. In both
rows a register of the mutant holds another value than the product's for
long stretches, so the equivalence holds only from reset and only through a
relation between the two copies.

Row M010 is caught by ``walk_random_c16`` through the walker bench's
WALK_IDLE check, which follows the bench's own count of claimed and sent
bands every cycle. Row M023 is caught by ``regs_random_1`` rather than by
the first regs run it was drawn with.

4. Table Changes
================

Row M016 left the table because it did not build (its part-select fell
outside the vector), and row M031 was drawn in its place. The anchor column
was added to every row, computed on the file each row was drawn from.

Row M007 is caught by walk_mesh_errors. Since the mesh ring moved to one-port
RAMs, walk_random_c16 no longer shows the fault. With 16-pixel cells the right
vertex of a block has zero weight and its validity is not used, so the fault
shows only where that vertex is invalid, which the mesh-error run provides.
Why the ring change removed it from walk_random_c16 was not traced.

Row M004 left the table because its line is gone: the tag bank's forward
register it faulted was replaced by the row buffer of the one-port tag RAM.
Row M032 was drawn in its place. The line of row M001, the reset branch of
the next-band mark, now resets the last-use stamp that replaced the mark, and
the row was anchored there with the test run that reads the victim order.

Rows M001 and M002 left the table because their lines are gone: the tag
bank's per-line count and stamp flops they reset moved into RAMs that the
bank clears after reset. Rows M033 and M034 were drawn in their place, as
control rows of the tag unit.

Row M010 was redrawn on the new first line of the WALK_IDLE condition, with
the same inversion, after the walker's count of open bands was replaced by
the oldest open band and the next band to claim.

Rows M015, M017 and M031 were redrawn on the filter's lines after the filter
gained pair lanes. M017 and M031 apply the same faults to the rewritten lines.
The read condition of M015 now spans two lines, so its row inverts the bank
comparison instead of the whole condition.

Units ``bat_texstore`` and ``bat_axi_rd`` joined the unit list after their
own runs passed (``texstore_s1``, ``texstore_s2``, ``texstore_p1_s1``,
``texstore_p1_s2`` and the five ``axi_rd`` runs). The draw of rows M035 to
M044 was weighted to the units with the fewest rows by drawing each group on
its own with seed ``belfort``. Two rows each came from ``bat_texstore``,
from ``bat_axi_rd`` with ``bat_axi_tracker``, from ``bat_unpack`` and from
``bat_seq``, and one each from ``bat_filter`` and ``bat_rob``.

Rows M035, M045 and M046 left the table because they did not build. M035
and M046 moved the top of a part-select from ``ADDR_W-1`` or
``SUB_ADDR_W-1`` to ``+1``, which Verilator rejects as a truncating
assignment. M045 faulted the tile texel of a texel-store word, which is
used only at one pixel per clock. With ``texstore_s1`` at two pixels per
clock its copy built and survived unchanged, and with ``texstore_p1_s1`` its
texel index went negative and the copy did not build. M045 was drawn in
place of M035, M046 in place of M045 and M047 in place of M046, each from
``bat_texstore``.

Row M044 was drawn with ``rob_s1``, which it survived, and now runs
``rob_p4_s4``. Its line is in the whole-line read of the band store, which
is built only at four pixels per clock, so no run at two pixels per clock
reaches it.

5. Table
========

The rows below are deliberate test bugs, each with its location at the last
anchoring.

.. csv-table:: One-line RTL faults
   :header: "Id", "Unit", "Location", "Kind", "Old text", "New text", "Test run", "Anchor"
   :widths: 6, 12, 22, 8, 40, 40, 16, 10

   "M003","bat_tag","rtl/bat_tag_bank.sv:183","control","if (!rst_n) begin","if (rst_n) begin","tag_walk_s1","1:41a20079"
   "M005","bat_tag","rtl/bat_tag_map.sv:293","data","mapped_s2.lane_tile = '0;","mapped_s2.lane_tile = '1;","tag_walk_s1",""
   "M006","bat_tag","rtl/bat_tag_map.sv:195","data","delta_x = texel_x_s1[1][chan] - texel_x_s1[0][chan];","delta_x = texel_x_s1[1][chan] + texel_x_s1[0][chan];","tag_walk_s1",""
   "M007","bat_walk","rtl/bat_walk_corner.sv:93","control","&& ((cell_x_s1 == '0) || mesh_walk_rd_vertex_valid[0][1])","&& ((cell_x_s1 == '0) && mesh_walk_rd_vertex_valid[0][1])","walk_mesh_errors",""
   "M008","bat_walk","rtl/bat_walk_interp.sv:242","control","&& left_q[1][channel].valid_point","|| left_q[1][channel].valid_point","walk_random_c16",""
   "M009","bat_walk","rtl/bat_walk_interp.sv:112","data","frame_first_q <= 1'b0;","frame_first_q <= 1'b1;","walk_random_c16","1:cd0d0769"
   "M010","bat_walk","rtl/bat_walk.sv:825","data","assign work_waiting = band_open","assign work_waiting = !band_open","walk_random_c16",""
   "M011","bat_mesh","rtl/bat_mesh.sv:291","control","assign slot_count = axi_mesh_beat_valid && (state_q == MESH_FETCH)","assign slot_count = axi_mesh_beat_valid || (state_q == MESH_FETCH)","mesh_random_s1",""
   "M012","bat_mesh","rtl/bat_mesh.sv:257","data","fetch_row_q  <= fetch_row_q + ROW_CNT_W'(1);","fetch_row_q  <= fetch_row_q - ROW_CNT_W'(1);","mesh_random_s1",""
   "M013","bat_axi_tracker","rtl/bat_axi_tracker.sv:137","control","if (!rst_n) begin","if (!(!rst_n)) begin","axi_rd_os512_s1","1:6201cfd4"
   "M014","bat_unpack","rtl/bat_unpack.sv:55","data","sign = value[HALF_W-1];","sign = value[HALF_W+1];","axi_rd_os512_s1",""
   "M015","bat_filter","rtl/bat_filter.sv:203","control","&& (bank_s0[lane][pix][chan][texel] == BANK_W'(bank))) begin","&& (bank_s0[lane][pix][chan][texel] != BANK_W'(bank))) begin","filter_s1",""
   "M017","bat_filter","rtl/bat_filter.sv:186","data","&& !samp.outside[texel];","&& samp.outside[texel];","filter_s1",""
   "M018","bat_rob","rtl/bat_rob.sv:272","control","pending_valid_q <= 1'b0;","pending_valid_q <= 1'b1;","rob_s1","1:834f636d"
   "M019","bat_rob","rtl/bat_rob.sv:268","control","pending_valid_q <= 1'b0;","pending_valid_q <= 1'b1;","rob_s1","1:61d0304f"
   "M020","bat_rob","rtl/bat_rob.sv:147","data","epoch_q <= !epoch_q;","epoch_q <= epoch_q;","rob_s1",""
   "M021","bat_regs","rtl/bat_regs_apb.sv:423","control","assign retire_pop = apb_read_fire && (access_q.region == REGION_GLOBAL) &&","assign retire_pop = apb_read_fire && (access_q.region != REGION_GLOBAL) &&","regs_directed",""
   "M022","bat_sub_queue","rtl/bat_sub_queue.sv:84","control","pending_head_q  <= '0;","pending_head_q  <= '1;","regs_directed",""
   "M023","bat_counters","rtl/bat_counters.sv:132","data","mesh_errors_q    <= '0;","mesh_errors_q    <= '1;","regs_random_1","3:d8fcf038"
   "M024","bat_seq","rtl/bat_seq.sv:400","control","if (!rst_n) begin","if (!(!rst_n)) begin","seq_directed","1:91aa30f5"
   "M025","bat_seq","rtl/bat_seq.sv:280","data",".A_SIGNED(1'b0),",".A_SIGNED(1'b1),","seq_directed","2:143bb934"
   "M026","bat_homography","rtl/bat_homography.sv:94","control","store_pending_q <= '0;","store_pending_q <= '1;","homography_s1","1:0ae31197"
   "M027","bat_homography","rtl/bat_homography.sv:92","data","step_q          <= '0;","step_q          <= '1;","homography_s1","1:5f48bcb3"
   "M028","bat_vxform","rtl/bat_vxform.sv:349","data","numer_q[stage] <= numer_q[stage-1];","numer_q[stage] <= numer_q[stage+1];","vxform_s1",""
   "M029","bat_recip","rtl/bat_recip.sv:102","data","y0_delay_q[stage] <= y0_delay_q[stage-1];","y0_delay_q[stage] <= y0_delay_q[stage+1];","vxform_s1",""
   "M030","bat_vxform","rtl/bat_vxform.sv:377","data",".B_SIGNED(1'b0)",".B_SIGNED(1'b1)","vxform_s1",""
   "M031","bat_filter","rtl/bat_filter.sv:181","data","assign y_low = samp.y_low[2:0] + 3'(DY);","assign y_low = samp.y_low[2:0] - 3'(DY);","filter_s1",""
   "M032","bat_tag","rtl/bat_tag_bank.sv:444","data","hit_way = '0;","hit_way = '1;","tag_walk_s1",""
   "M033","bat_tag","rtl/bat_tag.sv:96","control","change_pending_q <= 1'b0;","change_pending_q <= 1'b1;","tag_walk_s1",""
   "M034","bat_tag","rtl/bat_tag_bank.sv:403","control","hit_vector[way]  = set_valid[way] && (tag_row_s1[way] == lookup_s1.tile);","hit_vector[way]  = set_valid[way] || (tag_row_s1[way] == lookup_s1.tile);","tag_walk_s1",""
   "M036","bat_texstore","rtl/bat_texstore.sv:181","control","assign queue_count_next = queue_count_q + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(retire_count);","assign queue_count_next = queue_count_q + QUEUE_COUNT_W'(push) + QUEUE_COUNT_W'(retire_count);","texstore_s1",""
   "M037","bat_axi_rd","rtl/bat_axi_rd.sv:331","control","assign mesh_beat_s2  = beat_valid_s2 && beat_entry_s2.mesh;","assign mesh_beat_s2  = beat_valid_s2 || beat_entry_s2.mesh;","axi_rd_os512_s1",""
   "M038","bat_axi_tracker","rtl/bat_axi_tracker.sv:255","control","assign record_next_s2.error_seen = !beat_last_s2 && (record_s2.error_seen || beat_error_s2);","assign record_next_s2.error_seen = beat_last_s2 && (record_s2.error_seen || beat_error_s2);","axi_rd_os512_s1",""
   "M039","bat_unpack","rtl/bat_unpack.sv:67","control","if (sign) begin","if (!(sign)) begin","axi_rd_os512_s1",""
   "M040","bat_unpack","rtl/bat_unpack.sv:60","control","down_amount = (exponent == '0) ? EXP_W'(EXP_SHIFT_DOWN - 1) : EXP_W'(EXP_SHIFT_DOWN) - exponent;","down_amount = (exponent != '0) ? EXP_W'(EXP_SHIFT_DOWN - 1) : EXP_W'(EXP_SHIFT_DOWN) - exponent;","axi_rd_os512_s1",""
   "M041","bat_seq","rtl/bat_seq.sv:182","control","assign active_last_s2 = active_s2 &&","assign active_last_s2 = active_s2 ||","seq_directed",""
   "M042","bat_seq","rtl/bat_seq.sv:354","data","offset_q       <= '0;","offset_q       <= '1;","seq_directed",""
   "M043","bat_filter","rtl/bat_filter.sv:134","data","border_out_q <= '0;","border_out_q <= '1;","filter_s1",""
   "M044","bat_rob","rtl/bat_rob.sv:640","control","line_read_q <= start_complete && start_buf[buffer];","line_read_q <= start_complete || start_buf[buffer];","rob_p4_s4",""
   "M047","bat_texstore","rtl/bat_texstore_lane.sv:123","control","if (sub_write[sub]) begin","if (!(sub_write[sub])) begin","texstore_s1",""
