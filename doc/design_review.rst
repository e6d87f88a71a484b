Design review
=============

The plan of the block was reviewed before design work by reviewers who had
only the requirements and the plan, and a second review of the plan followed
later. Each review worked concrete cases through the plan and reported only
faults it could show. The table keeps each case, its severity, what the
design does about it, and the test or run that covers it. Test names are
those of the test plan, and ``@`` marks a seed or a parameter set.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - Left and right eyes of one display band latch their poses about 51k
       cycles apart, so the same lines are warped with two poses, and the
       right eye's latch runs ahead of its own setup.
     - high
     - A band is both eyes of a 32-line row and latches one pose, used by
       both eyes. The latch happens when setup holds no earlier tile.
     - pose_between_eyes, pose_in_latch_cycle, pose_freshness
   * - DR2
     - Entries that hit a line whose fill returned SLVERR read the slot after
       the fill entry was freed and output garbage.
     - high
     - A poison bit per line slot, written at fill commit and read with the
       texels.
     - read_error_shared_line, read_error_line, unit_tcache (poison on a
       hit), the fill protocol model tcache_fill
   * - DR3
     - A 1440-wide output has 45 tiles per row, and a 64-byte record burst
       reads past the array or crosses 4 KB.
     - high
     - Plane-record base 64-byte aligned (validation rule 7) and record rows
       padded to a multiple of four.
     - edge_1440, commit_rules (rule 7)
   * - DR4
     - A band in flight at vsync delays the configuration switch, yet band 0
       of the new frame could start under the old set, in the vsync cycle, or
       before vsync when ``display_line`` wraps.
     - high
     - Frames are armed by vsync, no band starts in a vsync cycle or while a
       set is due, and each band carries its frame's epoch for the late flag.
     - overrun, band_lead_32, frame_late
   * - DR5
     - Pixels whose exact coordinate lies within the coordinate error of the
       buffer edge or of w = 0 differ from SciPy by up to 200 LSB.
     - medium
     - The specification states the error bound, and the SciPy comparison
       leaves out and counts only those pixels.
     - accuracy (with the SciPy comparison script), model_selftest
   * - DR6
     - Eight outstanding bursts cannot hide 160 cycles of latency at the
       real-time rate, and a 64-bit bus caps writes at 1.0 pixel per clock.
     - medium
     - The targets apply to the default build; the other builds report their
       throughput beside the bound that limits them.
     - throughput, params_throughput
   * - DR7
     - Band 0 may start only after vsync, so with a short back porch it misses
       its deadline at the target rate.
     - medium
     - The specification states the back porch band 0 needs (about 25 lines),
       and a test runs standard 1080p timing.
     - timing_1080p
   * - DR8
     - Fill bursts and plane-record bursts together could exceed
       MAX_READ_BURSTS, and at 64 the reserved plane ID needs a seventh bit.
     - low
     - MAX_READ_BURSTS bounds all reads, and IDs are
       ``clog2(MAX_READ_BURSTS) + 1`` bits.
     - read_ids@r8, read_ids@r64, the bound checker of the AXI master
   * - DR9
     - A soft reset that cleared the pending set would lose a commit that had
       passed validation.
     - low
     - The configuration sets survive a soft reset.
     - soft_reset_traffic, first_access_after_reset

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A commit made while the switch waits for a band in flight overwrites
       the only pending set and runs in the current frame.
     - high
     - A vsync moves the pending set into a separate due set. The delayed
       switch loads only the due set, and later commits wait for the next
       vsync.
     - commit_delayed_switch
   * - R2
     - A COMMIT access that completes just before vsync is still being
       validated at vsync and misses it.
     - high
     - ``PREADY`` is held low on COMMIT until validation and the copy into
       the pending set are done, so the completion cycle decides.
     - commit_in_vsync_cycle
   * - R3
     - Display timing that does not come from the engine clock is sampled
       without a crossing, and a multi-bit ``display_line`` can be read
       wrong.
     - high
     - The display timing gets its own clock and reset (``display_clk``,
       ``display_rst_n``) and enters the engine through one four-phase
       handshake with the line number held stable, so the engine never sees a
       mix of two lines.
     - unit_display_sync, display_unrelated_clocks, display_reset_alone,
       display_line_511_512
   * - R4
     - ENABLE set again after an abort resumes a frame that is already late.
     - medium
     - An abort or a cleared ENABLE disarms the frame. Only a vsync that
       comes with ENABLE set arms one.
     - enable_after_abort
   * - R5
     - ``rst_n`` in the middle of a write burst leaves the slave waiting for
       beats, and the next frame's beats complete the old burst.
     - medium
     - The specification allows ``rst_n`` only together with the AXI side's
       reset, or after an abort or soft reset has drained the engine.
     - rst_n_traffic

Protocol model
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - M1
     - An abort while a fill request waits in the read master: the request
       keeps its fill entry with no owner, so a drain that waits for free
       entries never ends.
     - medium
     - The drain waits only for AXI, and the engine reset that ends it
       discards held requests and frees every fill entry.
     - tcache_fill model, abort_32_in_flight
   * - M2
     - A lookup directly behind a clear of the valid bits hits a line of the
       previous eye.
     - high
     - The bypass forwards the clear as a write to every slot.
     - tcache_pipe model, unit_tcache (lookup behind a clear)

Lens corrector review
---------------------

The lens corrector's plan was reviewed once before its design work, in the
same way, by a reviewer who had only the requirements and that plan. The
fixes are in the lens corrector specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - LR1
     - Abort with 20 fill bursts in flight, 6 fill requests not yet issued
       and 200 entries queued. No new AR goes out and returning data is
       dropped, so 26 fill entries never complete, the data side waits on
       its head entry, ABORT_DONE rises on an idle AXI side with the queue
       stuck, and the next frame never produces a pixel. Soft reset and the
       late-frame cut drain the same way.
     - high
     - Fetch cancels unissued requests, a fill entry frees at its last beat
       or at its cancel, the queue pops without committing, and ABORT_DONE
       also waits for an empty queue and fill buffer. The cut and soft
       reset use the same drain.
     - abort_in_flight (@r8, @r64), soft_reset_traffic,
       late_frame_inflight, the fill protocol model ldc_fill, ldc-unit-cache
       (flushes in traffic)
   * - LR2
     - ``display_rst_n`` for 4 display clocks with 40 pixels in the output
       FIFO: the read side restarts at 0 against a write pointer of 104,
       replays stale slots with wrong TUSER and TLAST, the full test stops
       working, and the vsync toggle's reset looks like a vsync edge.
     - high
     - Each reset is synchronized into the other domain, and both ends of
       the FIFO and of the vsync crossing stay in reset until both resets
       are released. A display-side reset cuts the clk-side frame, and a
       clk-side reset leaves the stream idle until the next frame. No port
       accepts a transfer in reset.
     - reset_display_alone, reset_clk_alone, reset_both, the checkers of
       the asynchronous FIFO and the video stream
   * - LR3
     - At MAX_READ_BURSTS 8 the first pixel after the directory clear needs
       12 distinct lines with no slot collision. The tag stage holds all 8
       fill entries and waits for 4 more that only this pixel's own commit
       could free.
     - medium
     - A pixel whose misses outnumber the free fill entries goes channel by
       channel, at most 4 lines each, and the fill buffer has at least 8
       entries.
     - r8_twelve_miss@r8, r8_free_entries@r8, ldc-unit-cache (r8 builds),
       the tag pipeline model ldc_pipe
   * - LR4
     - Target 2 asks for 0.85 pixel per clock with the stream always ready,
       but the stream carries one pixel per ``display_clk`` of at most
       250 MHz, 0.588 pixel per clock, so the FIFO throttles the scan below
       the target.
     - medium
     - The target is measured as pixels written into the output FIFO per
       clock, with ``display_clk`` at 425 MHz in that test.
     - target_throughput, lens_throughput on each build
   * - LR5
     - Frame N is late. Set A has been pending since before its vsync, and
       a commit of set B during the cut replaces it, so A never runs, while
       a commit completing at the vsync waits a whole frame more.
     - medium
     - At vsync the pending set moves to a due set, which becomes active
       when the frame ends. A commit in the vsync cycle or later stays
       pending for the following vsync.
     - commit_due_set, commit_vsync_cycle
   * - LR6
     - The memory table gave 48 KB for the cache data, against 96 KB for
       3 planes x 4 banks x 512 x 128 bits, and at CACHE_ROWS 32 the
       directory is 7,168 bits per bank, above the 4,096-bit array limit.
     - low
     - The table says 96 KB, and at 32 rows the directory's tags are kept
       in two parts.
     - ``make ldc-synth LDC_CACHE_ROWS=32`` (largest flop array 3,840 bits,
       48 cache data macros), ``make ldc-lint`` and ``ldc-elab`` at
       CACHE_ROWS 32, lens_throughput@c32

Later findings on the lens corrector
------------------------------------

Five faults were found in the corrector after its design was complete,
one by a probe in simulation, one by its throughput tests, one by a formal
proof of the reset crossing, one by the reset from X of its netlist and one
in a case of a display reset with a vsync pending (LR11). The
fix of LR7 changed the reset crossing, so its plan was reviewed again in the
same way as the first plan, and that review's findings follow in the next
table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - LR7
     - A one-cycle ``rst_n`` pulse in traffic. The synchronized copy of the
       reset never reached the display side, so the FIFO's read end kept
       its pointer and the stream sent a stale pixel without ``TUSER``. The
       specification asked a reset to last four cycles of the other clock,
       which the requirements do not allow.
     - high
     - Each reset crosses as a request that the other side acknowledges,
       and both ends of every crossing stay in reset until the handshake
       has finished and both resets are released. A pulse of any length
       resets both ends.
     - reset_pulse_clk and reset_pulse_display at slow, equal and fast
       display clocks, reset_clk_alone, reset_display_alone, reset_both,
       ``make ldc-gate-reset``
   * - LR8
     - R and B source rows 16 apart at CACHE_ROWS 16. The three channels'
       lines fall in one directory slot and evict each other, and the
       pixels run at about 29 clk cycles each. The budgets gave no limit
       for this.
     - medium
     - The budgets state the cache window's envelope, an R-to-B distance of
       at most CACHE_ROWS - 2 texels, inside which no pixel splits for a
       slot collision and the fill commits bound the throughput. A line is
       fetched again there only where a bowed source row moves a column's
       window down and back within one output line. Beyond it the figure
       is a known issue.
     - envelope_throughput on the 8-, 16- and 32-row builds, split_offsets
   * - LR9
     - The output FIFO driven through the reset bridge from free power-up
       states, and back-to-back resets with a slow display clock. An
       acknowledge left high in its synchronizer at power-up, or still on
       its way from an earlier handshake, was taken for the answer to a
       new request, and the write end cleared its pointer while the read
       end ran.
     - high
     - An acknowledge chain is cleared when its request rises, and a
       return ends only on a low acknowledge that a clear of the request
       chain cannot explain.
     - the formal tasks ldc_fifo bridge and bridge_warm, the reset tests
   * - LR10
     - Both resets held from an unknown start. A side whose request has
       fallen waited for the other side's request to be gone, which that
       side keeps up for as long as its reset lasts, so the bridge settled
       only after a release and its registers stayed X in a four-state
       netlist simulation, with ``TVALID``, ``TUSER`` and ``TLAST``.
     - high
     - A request chain is cleared by the receiving side's reset, which
       sends back whether it cleared the chain at its last edge and within
       the synchronizer's depth. A return also ends on a low acknowledge
       when the chain was seen cleared in a sample taken after the fall.
     - ``make ldc-gate-reset``, the formal tasks ldc_fifo bridge and
       bridge_warm, the reset tests
   * - LR11
     - A vsync at the display edge before a two-cycle ``display_rst_n``
       while a frame streams with 300-cycle reads. The vsync cut the frame
       and stayed pending through the cut's drain, which ended after E of
       the reset handshake, so a frame started with no vsync after the
       reset.
     - high
     - The sequencer holds every start from a display reset until the next
       vsync pulse taken after it. The pending vsync still applies its set.
     - reset_display_pending_vsync, ``a_start_after_display_reset`` in the
       frame checker

Reset crossing review
---------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - RR1
     - ``display_rst_n`` clears the vsync toggle, and ``rst_n`` clears the
       FIFO's Gray write pointer in one multi-bit step, at the same edge as
       the request rises. Each crosses on its own synchronizer, which can
       resolve one edge before the request's, so the far side takes a
       false vsync or presents an old pixel.
     - high
     - An end in reset keeps its outgoing pointer and toggle until its
       request is acknowledged, when the far end is already held, and
       clears them only then.
     - reset_display_toggle, reset_pulse_clk, reset_pulse_display, the
       checker's freeze assertions, the asynchronous FIFO proof
   * - RR2
     - ``rst_n`` for one cycle while ``TVALID`` is high and ``TREADY`` low.
       The display side's held reset dropped the beat without a handshake
       while the consumer was not in reset.
     - medium
     - The stream's output register follows ``display_rst_n`` alone, so a
       beat already shown completes at ``TREADY``.
     - reset_pulse_stall at slow, equal and fast display clocks
   * - RR3
     - The interface forbade any reset with a read outstanding, while the
       specification let reads complete across ``display_rst_n``.
     - low
     - The rule applies to ``rst_n`` only.
     - reset_pulse_display (reads in flight)
   * - RR4
     - A vsync taken just before a display reset let a frame start while
       the display end was still in reset, which the frame sequencing text
       did not allow.
     - low
     - A vsync in the display reset's handshake is ignored, and a frame
       whose vsync reached the clk side before it is cut. No frame starts
       before the first vsync taken from step G.
     - reset_display_vsync (a vsync at every edge from A - 1 to G + 2),
       reset_clk_vsync

Review of the settling reset crossing
-------------------------------------

The change of LR10 altered the crossing's handshake, so its plan (the lens
corrector specification, Clocks and resets) was reviewed again by a
reviewer who had only the requirements, that text and the earlier rows of
this table. The reviewer worked
single, overlapping and back-to-back resets, power-up from random states
with both resets held, and clock ratios from 0.3 to 5 through a model of
the plan, and found no case with a consequence at the ports, a pointer
jump sampled by the far side or a deadlock. Two findings remain open.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - RR5
     - Equal clocks with edges inside the synchronizers' window, a
       one-cycle ``display_rst_n`` while the clk side's acknowledge is
       high, then a one-cycle ``rst_n``. The acknowledge and the two clear
       flags cross on separate synchronizers, and one sample can take the
       new acknowledge with the old flags. The clk side then takes a low
       acknowledge as gone while its chain still holds a sample from before
       the fall, and its next request counts that sample. In every trace
       the far side had already seen the new request, so no stale pixel,
       false vsync or pointer jump followed, but the rule that an
       acknowledge counts only for the request it answers does not hold.
     - medium
     - Not fixed. A fix would take "neither clear seen" only when it is
       seen at two consecutive own edges, or carry the acknowledge and the
       flags as one coded value. Listed in the known issues.
     - none; the bridge proofs model a synchronizer without a skew between
       separate chains
   * - RR6
     - The text leaves four points to the designer: when the remembered
       reset is set and cleared, whether an acknowledge seen with the own
       reset low again ends the request, whether the sample taken at the
       edge where the request falls counts as after the fall, and whether
       the clear flags' synchronizers are cleared with the acknowledge
       chain.
     - low
     - Not fixed in the text yet. Listed in the known issues.
     - none
