Errors, abort, resets and parameter range
-----------------------------------------

These tests cover the error paths that the read and write error tests leave
out, the two drain sequences, ``rst_n`` under traffic and the parameter range.
Every band that retires is still checked pixel by pixel against the model.

Tests that abort or reset the engine cannot use the scene, whose checks follow
the AXI order of whole frames. They use a recovery bench that builds the same
kind of configuration, checks one frame at a time and is told of every engine
reset. Its poses are sent outside every latch window, so the newest pose
before a frame's vsync is the one its bands use, and the identity pose with the
stale flag is expected when none was accepted since the last reset. A monitor
follows every AXI handshake at the ports, so the drain checks count
outstanding reads per ID, W bursts per AW and B responses as the slave sees
them.

A drain is watched from the CTRL write to the rise of ``irq``, which the test
enables for ``ABORT_DONE`` or ``SOFT_RESET_DONE`` alone. Meanwhile ``CTRL``
and ``STATUS`` are read in turn. The checks are:

- No AR or AW VALID rises (or stays high after a handshake) later than four
  cycles after the cycle that completes the CTRL write. The specification
  gives no such latency, and we propose this bound for it.
- ``irq`` rises only when no read, W burst or B response is outstanding and
  the memory holds no open burst.
- ``TREADY`` is low in one stretch of exactly two cycles (the flush), after
  the AXI drain and before ``irq`` rises.
- Reads before the end show the sequence running, reads after it show the
  values the specification gives. ``SOFT_RESET`` self-clears after the rest of
  the sequence, and the RTL updates ``CTRL`` and ``STATUS`` one cycle after the
  raw ``ABORT_DONE`` bit, so both may still show the sequence running in the
  first two cycles of ``irq``. The specification gives no bound, and we
  propose this one.

==========================  ================================================  ==========================
test                        coverage                                          specification section
==========================  ================================================  ==========================
read_error_last_tile        a left-eye line that only the band's last tile    Errors, abort and soft
                            reads fails (SLVERR on seed 1, DECERR on the      reset; Commit and read
                            last beat on seed 2); poisoned pixels, band
                            flag, error log and counter; band 1 and the
                            right eye exact
read_error_shared_line      2.5 times magnified view, so the failing line of  Commit and read; Fill
                            each eye feeds dozens of pixels (DR2); every      protocol rules
                            reader poisoned, and exactly one AR for the line
                            per eye and band that reads it, checked where no
                            two lines of an eye and band share a slot
error_isolation             four bands; record bursts fail in band 1 (both    Errors, abort and soft
                            eyes) and write rows in band 2 (both eyes);       reset; interface
                            only those bands flagged, the logs hold the       Registers
                            first failure's address and band, the counters
                            count bursts, and each log clears alone
abort_32_in_flight          abort with 32 fills outstanding and write bursts  Abort and soft reset
                            open; drain checks, ``ABORT_DONE`` in STATUS and
                            IRQ_RAW, ``ENABLE`` cleared, no band done for the
                            cut band; then a commit, ``ENABLE`` and a frame
                            with no pose (the abort forgets it)
soft_reset_traffic          soft reset in mid-band after a frame with a read  Abort and soft reset;
                            and a write error; drain checks, cleared          Configuration and commit
                            registers, kept configuration and IRQ_ENABLE; a
                            pose beat waits through the flush and the next
                            frame uses it without a new commit (DR9)
rst_n_traffic               ``rst_n`` in mid-traffic with the memory reset    Clock and reset
                            beside it, then ``rst_n`` after a drained abort;
                            reset values, quiet ports, full configuration
                            and a frame after each
first_cycle_after_reset     APB read and pose beat presented in the first     Clock and reset; Pose
                            cycle after ``rst_n`` and after the flush of a    stream
                            soft reset and of an abort; the read completes
                            without wait states, the beat is accepted at
                            once, and the next frame uses the packet
read_ids                    record reads use ``ARID = MAX_READ_BURSTS``,      Fetch; interface AXI4
                            fills use every index below it, at most           master
                            ``MAX_READ_BURSTS`` reads in flight; on the
                            default build, r8, r24 and r64
params_throughput           one two-eye 1920-wide band at the target          Budgets
                            conditions on every build; fails below 1.2
                            pixels per clock on the default build only
==========================  ================================================  ==========================

The frame-level tests also run on the other parameter sets:
``frame_small`` on r24, ``read_error_line`` on w64 and w256, ``split_8`` on
c16, ``read_error_shared_line`` on c64 and ``abort_32_in_flight`` on w64, r8
and r64. On r8 the abort comes with every one of the eight fill IDs
outstanding. The scene never keeps more than about 45 fills in flight, so r64
aborts at 32.

Throughput per build
~~~~~~~~~~~~~~~~~~~~

The measurement is that of the throughput test, from the band's first
plane-record read to its done, at full width.

========================  ===============  =====================================
build                     pixels per clock  bound named by the specification
========================  ===============  =====================================
default                   1.66             1.2 target
AXI_DATA_WIDTH 64         0.99             write channel about 1.0 at 50% WREADY
AXI_DATA_WIDTH 256        1.68             none
MAX_READ_BURSTS 8         0.68             latency not hidden below about 13
MAX_READ_BURSTS 24        1.54             none
MAX_READ_BURSTS 64        1.69             none
TCACHE_KB 16              1.66             none
TCACHE_KB 64              1.66             none
========================  ===============  =====================================

At this pose every tile fits even the 16 KB window, so the three cache sizes
fetch the same 7,592 lines and take the same number of cycles.
