Lens corrector test plan
========================

The lens corrector is verified at three levels. A transaction-level C++
model, written from the lens corrector specification without reference to
the RTL, gives the expected value of every output pixel. The top-level
testbench runs ``atw_ldc_top`` with both of its clocks and compares every
pixel it captures on the video stream with the model. The cache, the
hardest unit, also has a testbench of its own. Bound checkers run in every
simulation, and the fill protocol is model-checked in Murphi.

Top-level testbench
-------------------

The harness runs ``clk`` at 2,353 ps and ``display_clk`` on its own period
and phase, with separate resets. Its agents are the engine's AXI memory
(160-cycle read latency, read data interleaved across IDs, error ranges by
address) and APB driver, a display model that pulses ``display_vsync`` and
takes the stream in one of three modes (always ready, random ``TREADY``,
panel timing with an underrun count), and the register header
``sw/atw_ldc_regs.h``. Every test fails on a pixel that differs from the
model, an AXI rule broken at the memory, a failed assertion, the cycle
watchdog or a stream that stalls inside a frame. Single-frame tests also
require the block to read exactly the source lines and mesh bursts that the
model says the frame needs.

Frames and sampling:

=====================  ======================================================
test                   what it covers
=====================  ======================================================
smoke                  ID register, a 64x48 frame through an identity mesh
identity_1080          a 1920x1080 random source copied exactly through an
                       identity mesh (output, model and source agree)
lens_profile           a 1920x1080 frame of the target lens profile on a ramp
                       source, then the SciPy comparison of its case folder
grid_16, _32, _64      each grid spacing, on a 480x270 lens mesh
odd_size               a 1000x563 output at spacing 64 with padded pitches
edges                  coordinates on, just inside, just outside and far
                       beyond every edge of a 100x70 source whose last line
                       is part used
split_offsets          R eight rows above G and B eight below, so every pixel
                       splits for a slot collision
two_frames             a set committed during frame 1 with a new source,
                       mesh, spacing and pitch, applied at vsync 2
late_frame             a frame cut by vsync with split pixels in flight, then
                       a whole frame under the set committed meanwhile
tiny_sizes             outputs of 1x1, 3x2, 17x1, 1x17, 2x2 and 33x2, a 1x1
                       and a one-line source, each set committed during the
                       frame before it
largest_sizes          a 2048x8 output (129 mesh points a row) and a 24x2048
                       output (129 mesh rows)
=====================  ======================================================

Commit and late frames:

=====================  ======================================================
test                   what it covers
=====================  ======================================================
commit_next_vsync      a set committed at pixel 1,024 applies at the next
                       vsync, with COMMIT_STATUS, STATUS, IRQ_RAW, ``irq``,
                       the frame counters and LAST_FRAME
commit_vsync_cycle     the COMMIT access completing in each of 21 clk cycles
                       around the arrival of vsync, random display phase:
                       each commit applies at exactly one vsync and the
                       change from this vsync to the next happens once
commit_replace         a second commit before vsync replaces the first, whose
                       buffers are never read
commit_rejected        20 invalid sets covering rules 1 to 7 and eight that
                       break two rules (the first in order is reported), sets
                       ending exactly at the top of the address space
                       accepted, a pending set kept through a rejection, and
                       every frame unchanged
commit_due_set         a set pending at the vsync of a late frame runs next,
                       and a set committed during the drain runs after it; a
                       commit during a drain with nothing pending waits for
                       the following vsync
late_frame_inflight    vsync with all 32 reads outstanding: the cut frame,
                       FRAMES_LATE, LATE_FRAME, LAST_FRAME, the byte counters,
                       and a beat-by-beat stream check that nothing of the old
                       frame follows the new TUSER
vsync_before_first     vsync V2 at each of 16 display edges around the one
_pixel                 before the first pixel of V1's frame, 250 MHz
                       ``display_clk``, the other set committed between
                       them: V1's frame cut short from its TUSER or never
                       shown, V2's whole under the new set, a TUSER beat
                       first after every vsync, one late frame
=====================  ======================================================

Read errors (the model predicts every poisoned pixel from the error
addresses):

=====================  ======================================================
test                   what it covers
=====================  ======================================================
line_error             SLVERR and DECERR on six source lines, one in the last
                       row the frame reads and one failing on a later beat
                       only; the line log, READ_ERRORS, the READ_ERROR
                       interrupt, write-one-to-clear, the log and counter
                       clears
mesh_error             errors on mesh bursts of the first, a middle and the
                       last mesh row; the mesh log, MESH_ERRORS, MESH_ERROR
errors_two_frames      errors, a clean frame, errors with a new error colour,
                       then a cleared log: logs hold the first failure until
                       cleared, counters accumulate, no poison carries over
error_mixed            line and mesh errors in one frame with R and B apart
                       from G, lines poisoned through R alone and B alone
=====================  ======================================================

Abort and resets:

=====================  ======================================================
test                   what it covers
=====================  ======================================================
abort_idle             abort with a set pending and no frame running
abort_in_flight        abort with every read outstanding and lines still
                       needed: no AR after the abort, ABORT_DONE and its
                       interrupt never while a read is outstanding, byte
                       counters, then a whole frame after ENABLE
soft_reset_traffic     soft reset in the same traffic with a pending set and
                       a logged error: sets kept, logs and counters cleared,
                       the pending set applied; an idle soft reset after an
                       abort
reset_clk_alone        ``rst_n`` of 4, 8 and 40 cycles mid-frame with the
                       output FIFO full: ports idle at every edge in reset
                       and RREADY low at the first after, beats of the cut
                       frame loaded only up to step B of the reset
                       handshake and the one shown at B+1 completed, APB in
                       the first cycle after, reset values, a whole frame
                       after
reset_display_alone    ``display_rst_n`` of 4 and 40 display cycles, with and
                       without a vsync at release, which comes before G and
                       is ignored: no TVALID from the first edge in reset up
                       to the third display edge after G, the clk-side frame
                       cut and counted, the next frame at the following
                       vsync with TUSER on its first beat
reset_both             both resets, released in either order
reset_pulse_clk_slow,  one clk cycle of ``rst_n``, twice, with frames
_equal, _fast          streaming, reads outstanding and the output FIFO
                       holding pixels, ``display_clk`` at 222.75, 425 and
                       500 MHz: ports idle at the reset edge and RREADY low
                       at the next, no beat loaded after step B and the one
                       shown at B+1 completed, APB in the first cycle after,
                       a vsync at E+1, no AR until a frame under a new
                       commit starts, two whole frames after
reset_pulse_stall      the same pulses with ``TREADY`` held low from before
_slow, _equal, _fast   the pulse until 16 display edges after step B: the
                       beat shown at B+1 stays with its payload at every
                       edge until ``TREADY`` takes it, nothing follows it,
                       two whole frames after
reset_pulse_display    one display cycle of ``display_rst_n``, twice, in the
_slow, _equal, _fast   same traffic and clocks: no TVALID from the reset
                       edge up to the third display edge after G, an APB
                       access and an R beat at the first clk edge after
                       step E, a vsync at G that starts the next frame, or
                       one at the edge before G that is ignored, the cut
                       frame counted, two whole frames after
reset_display_toggle   one display cycle of ``display_rst_n`` with the clk
_slow, _equal, _fast   side idle and a set pending, after one vsync since the
                       last reset (vsync toggle at 1) and after two: the set
                       stays pending, STATUS, COMMIT_STATUS, IRQ_RAW, the
                       frame counters and LAST_FRAME are unchanged, no AR
                       and no TVALID until a real vsync, then whole frames
                       under the set
reset_display_vsync    the same reset with one vsync, in turn at each display
_slow, _equal, _fast   edge from the one before A up to G+2: ignored from A
                       up to the edge before G and taken from G, and before
                       A passed on if its clk-side pulse comes at B or
                       earlier; a vsync taken applies the set and an ignored
                       one leaves it pending until a real vsync, no AR
                       before E+1, no TVALID up to the third display edge
                       after G, every frame whole and none late
reset_clk_vsync        one clk cycle of ``rst_n`` with ``display_clk`` at
                       10 MHz, so a set is committed and ENABLE written
                       before step E: a vsync at E is lost and the set stays
                       pending until a real vsync, and one at E+1 is taken
                       and starts the set's frame
reset_display_pending  a vsync at the display edge before a two-cycle
_vsync                 ``display_rst_n`` in a frame streaming to a consumer
                       ready one cycle in five, with and without a set
                       pending, and again in the drain of a cut with reads
                       held past step B: the set applied and the cut
                       counted, no AR and no beat for 3,000 cycles after G,
                       then a whole frame at the next vsync
reset_pulse_in_drain   one clk cycle of ``rst_n`` 0, 1 and 20 cycles after a
                       SOFT_RESET or an ABORT write, with six or more of
                       the 800-cycle reads in flight: no assertion, the
                       ports of any one-cycle ``rst_n``, reset values, a
                       whole frame after a new commit
=====================  ======================================================

Control sequences at their edges (one vsync at a time, placed by the test, and
every frame after checked against the model):

==========================  =================================================
test                        what it covers
==========================  =================================================
vsync_enable_low            a vsync with ENABLE 0 after reset and again after
                            an abort: the pending set applied with
                            COMMIT_APPLIED, no AR, no beat, STATE idle and
                            FRAMES_DONE unchanged, then a whole frame at the
                            vsync after ENABLE
abort_frame_start,          the CTRL write completing 0 to 12 clk edges after
soft_reset_frame_start      the display edge that takes vsync, across the
                            frame start: the sequence completes with no read
                            outstanding, ENABLE 0, no AR after it, any begun
                            frame only with TUSER and matching the model,
                            then a whole frame after ENABLE
abort_in_cut_drain,         the write while a cut frame drains with every read
soft_reset_in_cut_drain     slot taken and a set due: performed when the drain
                            ends, the due set applied and no frame started,
                            no line fill after the cut, exactly one done
                            event, the usual registers, then a whole frame
                            under the new set
ctrl_in_abort_drain         ABORT and then SOFT_RESET written during an
                            abort's drain: both ignored, one ABORT_DONE, no
                            SOFT_RESET_DONE, byte counters kept
soft_reset_then_abort,      on an idle block, a second CTRL write 2 to 16
soft_reset_then_soft_reset  cycles after a SOFT_RESET write, against the last
                            cycle in which CTRL reads SOFT_RESET 1 at that
                            distance: ignored up to that cycle and performed
                            as a new sequence after it, ENABLE 0 throughout
vsync_in_cut_drain          a second vsync during a cut's drain with A due and
                            B committed: B replaces A in the due set, the
                            next frame runs under B and never reads A's
                            buffers, COMMIT_STATUS applied, at most one mesh
                            burst and no line fill in the drain
vsync_in_abort_drain        a vsync during an abort's drain: the due set
                            applied when the drain ends, no frame, then a
                            whole frame under it after ENABLE
abort_mesh_row,             reads held from points swept across the frame so
cut_mesh_row                that the scan stops just before or after the
                            first cell row boundary, with the next mesh row
                            wanted, and an abort or a vsync at two delays:
                            at most one mesh burst and no line fill after
                            it, every read home before the done event or the
                            next frame, which is whole
==========================  =================================================

Stream, clocks and targets:

=====================  ======================================================
test                   what it covers
=====================  ======================================================
backpressure           random ``TREADY`` high one cycle in three
backpressure_line      ``TREADY`` low for 1, 3 and 20 line times at a frame
                       start, inside a line, on a TLAST beat and late
backpressure_vsync     the stream stalled across vsync: the cut, the discard
                       to start of frame, the next frame whole
clock_slow             ``display_clk`` at 222.75 MHz with random ``TREADY``
clock_equal            ``display_clk`` at 425 MHz, random phase
clock_fast             ``display_clk`` at 500 MHz
panel_small            a 320x180 panel at 222.75 MHz, two frames with no
                       underrun
target_throughput      the target profile at 1920x1080, 160-cycle reads,
                       ``display_clk`` at 425 MHz: at least 0.85 pixel per
                       clk, source bytes at most 1.25 times the frame (AR
                       bursts and SOURCE_BYTES), first pixel within 4,000
                       cycles of vsync
target_panel_1080p90   two frames at 1080p 90 Hz panel timing with no
                       active-video cycle that finds the stream empty
target_mesh_latency    first mesh read within 64 cycles of the vsync that
                       applies a new mesh base or spacing
envelope_throughput    a 1920x1080 frame with R and B the largest vertical
                       distance apart that fits the cache window, measured as
                       target_throughput: at least 0.85 pixel per clk, and
                       every source line read exactly once (also on 8 and 32
                       cached rows)
=====================  ======================================================

Parameter range:

=====================  ======================================================
test                   what it covers
=====================  ======================================================
lens_throughput        the target profile at 1920x1080 on each build but the
                       default, its throughput beside the specification's
                       bounds, and its line reads against a walk of the
                       directory
high_addresses         buffers ending at the top of a 32-bit and a 64-bit
                       address space, and one line past it rejected
r8_twelve_miss         at 8 reads, a first pixel that misses 12 lines with
                       no slot collision
r8_free_entries        at 8 reads, pixels whose misses outnumber the free
                       fill entries
=====================  ======================================================

The test list (``LDC_TESTS`` in ``dv/ldc/tb/tests.mk`` and the group lists
beside it) also runs smoke, grid_16, split_offsets, edges, the error tests
and the abort on the builds with 64-bit and 256-bit data, 8 and 64
outstanding bursts and 8 and 32 cached rows, and lens_throughput on every
value of each parameter but the default: data width 64 and 256, 8, 24 and
64 bursts, 8 and 32 rows, and address width 32 and 64 (high_addresses). An
entry on ``LDC_KNOWN_FAILURES`` still runs and is reported, and does not
fail the list.

Cache unit testbench
--------------------

``make ldc-unit-cache`` drives ``atw_ldc_cache`` alone on six builds of
``CACHE_ROWS``, ``MAX_READ_BURSTS`` and ``AXI_DATA_WIDTH``, three seeds
each. A stand-in for fetch answers fill requests with random latency, beats
interleaved across IDs and errors by line, and a consumer takes texel
entries with random ready. Each entry is checked against the bench's own
implementation of the edge rule: texels, fractions, inside flags, poison,
and the channel sets of a pixel's entries. The bench also runs the nine
counterexamples of the fill-protocol models as directed scenarios (listed
in the lens corrector fill protocol) and measures the row-sweep throughput,
which must reach 0.9 pixel per clock.

Model checks
------------

- ``make ldc-model-selftest`` checks the model against facts worked out
  independently: the identity mesh, mesh points, a pixel worked by hand,
  the rounding at halves, the edge rule, the record layout, each validation
  rule and the spread of line and mesh poison.
- ``make ldc-model-scipy`` runs the SciPy comparison on model frames, which
  must pass, and on a corrupted frame and a case without a frame, which
  must fail with their own messages.

Bound checkers
--------------

Every unit has a checker (``rtl/ldc_chk.f``) with concurrent assertions on
its handshakes, FIFOs and invariants. Among them: the cache's fill
bookkeeping (every fill entry allocated is freed exactly once, by its
commit or under a drain by its done), the fetch's AXI rules and its one done
per fill request, the asynchronous FIFO's Gray pointers, the register
unit's commit and set rules, and at the top the video stream, the AXI read
channels, APB, and every read address inside the configured source buffer
or mesh array.

Cover points
------------

Some corners of the corrector happen inside the block, where neither the
ports nor the model show them. Each is a ``cover property`` in a checker
bound into the module that holds its signals, and ``make coverage`` counts
its hits over the test list:

- ``atw_ldc_cache_cover_chk`` is bound into ``atw_ldc_cache``,
- ``atw_ldc_fetch_cover_chk`` into ``atw_ldc_fetch``,
- ``atw_ldc_control_cover_chk`` into ``atw_ldc_top``, from where it reaches
  the register unit and the frame sequencer by hierarchical name.

Every point must be reached by the test list, and the coverage report takes
the names from the two tables of this section. The last column names the
entries that reach each point in the current list.

=====================================  ===============================  ==========================
cover point                            property                         reached by
=====================================  ===============================  ==========================
pixel issued as two entries            ``c_pixel_in_two_entries``       split_offsets, late_frame,
                                                                        lens_throughput on c8
pixel issued as three entries          ``c_pixel_in_three_entries``     split_offsets on c8,
                                                                        r8_free_entries,
                                                                        abort_in_flight
entry split for a slot collision       ``c_split_for_collision``        split_offsets, late_frame
entry split for a short fill buffer    ``c_split_for_free_entries``     r8_twelve_miss,
                                                                        r8_free_entries,
                                                                        envelope_throughput
no free fill entry                     ``c_fill_entries_all_busy``      split_offsets, late_frame,
                                                                        lens_throughput and most
                                                                        1920x1080 frames
request queue full                     ``c_request_queue_full``         nearly every test
MAX_READ_BURSTS reads in flight        ``c_reads_at_limit``             split_offsets, late_frame,
                                                                        late_frame_inflight,
                                                                        abort_in_flight,
                                                                        lens_throughput
read data of different IDs             ``c_read_data_interleaved``      nearly every test
interleaved beat by beat
line read error, SLVERR                ``c_line_error_slverr``          line_error,
                                                                        errors_two_frames,
                                                                        error_mixed
line read error, DECERR                ``c_line_error_decerr``          line_error,
                                                                        errors_two_frames,
                                                                        error_mixed,
                                                                        soft_reset_traffic
line burst failing on a later beat     ``c_line_error_on_later_beat``   line_error, error_mixed
only
mesh read error, SLVERR                ``c_mesh_error_slverr``          mesh_error,
                                                                        errors_two_frames,
                                                                        soft_reset_traffic
mesh read error, DECERR                ``c_mesh_error_decerr``          mesh_error,
                                                                        errors_two_frames,
                                                                        error_mixed
commit rejected by validation          ``c_commit_rejected``            commit_rejected,
                                                                        high_addresses
line fill cancelled by a drain         ``c_fill_cancelled``             abort_in_flight,
                                                                        soft_reset_traffic,
                                                                        late_frame
cancel waiting behind a fill's last    ``c_cancel_behind_fill_done``    late_frame
beat
mesh request taken during a drain      ``c_mesh_request_in_drain``      abort_frame_start,
                                                                        abort_mesh_row, cut_mesh_row,
                                                                        soft_reset_frame_start
commit completing in the vsync cycle   ``c_commit_in_vsync_cycle``      commit_vsync_cycle
commit completing in the cycle before  ``c_commit_before_vsync_cycle``  commit_vsync_cycle
vsync
vsync while a due set waits            ``c_vsync_with_set_due``         reset_display_pending_vsync,
                                                                        vsync_in_cut_drain
frame cut with every read in flight    ``c_cut_with_all_reads``         late_frame_inflight
abort with every read in flight        ``c_abort_with_all_reads``       abort_in_flight
soft reset with every read in flight   ``c_soft_reset_with_all_reads``  soft_reset_traffic
abort written, sequencer idle          ``c_abort_in_idle``              abort_idle,
                                                                        soft_reset_traffic
abort written in the apply cycle       ``c_abort_in_apply``             abort_frame_start
abort written, frame running           ``c_abort_in_run``               abort_in_flight
abort written, sequencer draining      ``c_abort_in_drain``             abort_in_cut_drain,
                                                                        ctrl_in_abort_drain,
                                                                        soft_reset_then_abort
abort written in the soft reset cycle  ``c_abort_in_reset``             soft_reset_then_abort
soft reset written, sequencer idle     ``c_soft_reset_in_idle``         soft_reset_traffic
soft reset written in the apply cycle  ``c_soft_reset_in_apply``        soft_reset_frame_start
soft reset written, frame running      ``c_soft_reset_in_run``          soft_reset_traffic
soft reset written, sequencer          ``c_soft_reset_in_drain``        ctrl_in_abort_drain,
draining                                                                soft_reset_in_cut_drain,
                                                                        soft_reset_then_soft_reset
soft reset written in the soft reset   ``c_soft_reset_in_reset``        soft_reset_then_soft_reset
cycle
=====================================  ===============================  ==========================

The points are counted as follows:

- Entries are counted as they enter the request queue. A pixel in two or
  three entries is the last entry of a pixel after one or two others. An
  entry splits for a collision when the cache front issues a pixel's
  channels in more than one entry, and for a short fill buffer when the tag
  stage issues the first channel alone.
- Reads are counted at the AXI ports, from the AR handshake to the last R
  beat, mesh bursts included. The abort, soft reset and cut count in the
  cycle in which the request or the cut reaches the sequencer with
  MAX_READ_BURSTS reads in flight.
- Read data interleaves when an R beat follows a beat of another ID whose
  burst is still open. A burst fails on a later beat only when its first
  error comes after a beat without one.
- A cancel is a fill request that a drain removes before AR. It waits
  behind a fill's last beat when both would report a done in one cycle.
- The commit counts in the cycle in which a valid ``COMMIT`` access
  completes, against the cycle of the synchronized vsync.
- ``CTRL`` writes count in the cycle the access completes, by the state of
  the frame sequencer in that cycle: idle, the apply cycle after a vsync,
  a frame running, a drain (of a cut, an abort or a soft reset) and the one
  cycle of soft reset. A write of ABORT and SOFT_RESET together counts as a
  soft reset. In a drain of an abort or soft reset, and in the soft reset
  cycle, the write must be ignored.

The unit checkers hold covers of their own, which the same run counts:

=====================================  ======================================  ==========================
cover point                            property                                reached by
=====================================  ======================================  ==========================
output FIFO full with a pixel waiting  ``c_full``                              backpressure, panel_small,
                                                                               target_panel_1080p90
output FIFO emptied by the display     ``c_empty_after_traffic``               every test with a frame
side
display side discarding after vsync    ``c_entry_discarded``                   backpressure_vsync
vsync with a beat held on the stream   ``c_vsync_with_beat_held``              backpressure_vsync
beat held on the stream while the      ``c_beat_held_in_fifo_reset``           reset_pulse_stall
FIFO's display end is in reset
write pointer of the output FIFO       ``c_write_pointer_jump``                reset_clk_alone,
moved to zero by a reset                                                       reset_display_alone,
                                                                               reset_both, reset_pulse_clk
read pointer of the output FIFO        ``c_read_pointer_jump``                 reset_clk_alone,
moved to zero by a reset                                                       reset_display_alone,
                                                                               reset_both, reset_pulse_clk
pixel dropped at the output under a    ``c_pixel_dropped_in_flush``            backpressure_vsync
drain
frame cut by vsync                     ``c_cut_by_vsync``                      late_frame,
                                                                               late_frame_inflight,
                                                                               backpressure_vsync,
                                                                               commit_due_set
frame cut by the display reset         ``c_cut_by_display_reset``              reset_display_alone,
                                                                               reset_pulse_display
vsync during a drain                   ``c_vsync_in_drain``                    reset_pulse_display
soft reset cycle                       ``c_soft_reset``                        soft_reset_traffic
vsync pulse in clk                     ``c_pulse``                             every test with a frame
clk end of the crossings held in       ``c_clk_end_frozen_with_entries``       reset_clk_alone,
reset with entries written                                                     reset_both, reset_pulse_clk
display end held in reset with a       ``c_display_end_frozen_with_toggle``    reset_display_alone,
vsync toggle pending                                                           reset_display_vsync,
                                                                               reset_both
display vsync while the clk side is    ``c_vsync_while_clk_in_reset``          reset_pulse_clk,
in reset                                                                       reset_pulse_stall
=====================================  ======================================  ==========================
