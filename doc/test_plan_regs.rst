Register periphery tests
========================

These tests drive the APB slave, the pose port and the display timing of the
whole block and read back every register through the register header. Expected
values come from the Itaipu-ATW interface document and, for validation rules,
from the model's ``validate()``. The sections named below are those of the
interface document, except Clock and reset and Abort and soft reset, which are
in the Itaipu-ATW specification. Frames use a small two-eye configuration (64
output pixels wide, two or three bands) with 200-cycle lines, so that each
scenario runs for a few thousand cycles.

An APB monitor follows the pins in every test. It counts the cycles with
``PREADY`` low in each access phase and keeps the ``irq`` level of every
cycle. At the end of each test, every access must have completed in its first
access cycle, except a ``COMMIT`` write, which may take up to 8 wait states.

Tests
-----

==========================  ==================================================  ======================
test                        covers                                              section
==========================  ==================================================  ======================
regs_reset_values           Every register reads its reset value after          Registers, APB4 slave
                            ``rst_n``, ID included. Every unmapped word of
                            0x000 to 0xFFC gives ``PSLVERR`` and 0 on a read
                            and ``PSLVERR`` on a write. Writes of all ones to
                            read-only registers give ``PSLVERR``, reads of
                            write-only registers give ``PSLVERR``, and the map
                            reads its reset values afterwards.
regs_access                 Every read-write field under all ones and all       APB4 slave, Registers
                            zeros with each of the 16 ``PSTRB`` values, a bit
                            walked through all bytes under each ``PSTRB`` on a
                            sample, and a single walked bit everywhere.
                            Reserved bits read 0. ``PPROT`` cycles through all
                            8 values. ``paddr[1:0]`` is ignored. ``PSTRB`` on
                            W1C ``IRQ_RAW``, on ``COMMIT`` and on
                            ``COUNTER_CLEAR``.
regs_header                 Header offsets and field masks against the          Registers, Validation
                            document, shifts against masks, distinct values in  rules
                            every read-write register (two names on one offset
                            show), all ones read back as the header's fields,
                            both eyes programmed differently through
                            ``ATW_REG_EYE``. Each validated field is broken
                            through the header and ``COMMIT_STATUS`` must name
                            the model's rule and eye.
irq_sources                 All 11 sources caused at the ports, once disabled   Interrupts
                            and once enabled: ``IRQ_RAW`` sets, ``IRQ_STATUS``
                            is ``IRQ_RAW`` and ``IRQ_ENABLE``, ``irq`` equals
                            ``IRQ_STATUS != 0`` in the cycle of each read, and
                            W1C clears exactly the bits written.
irq_clear_same_cycle        The W1C of ``POSE_ERROR`` swept from 4 cycles       Interrupts, Meeting
                            before to 8 cycles after a short packet's           requests
                            acceptance. The ``irq`` rise shows the cycle of
                            the event, so each trial is classed as event
                            after, in or before the clear's cycle. The same-
                            cycle case must occur once and leave the bit set,
                            and no event may be lost.
counters                    Eight counters from one frame with a stale, late    Control and status
                            and dropped band, failed reads and writes, and
                            good and malformed poses. Band status is checked
                            against the scenario first. ``COUNTER_CLEAR`` bit
                            k clears counter k alone. A clear swept around a
                            pose event gives 1 or 0, in order, and never loses
                            the clear.
status_registers            ``STATUS.STATE`` idle, running, aborting and soft   Control and status,
                            reset, ``ARMED``, ``SET_DUE`` with a band in        Abort and soft reset
                            flight at vsync, ``ABORT_DONE`` and its clear,
                            ``COMMIT_STATUS`` none, rejected (rule and eye),
                            pending and applied, ``LAST_BAND`` and
                            ``LAST_TIMESTAMP`` per band, both error logs and
                            ``ERROR_LOG_CLEAR``, and what a soft reset keeps
                            and clears.
first_access_after_reset    An access whose setup phase is the first cycle      Clock and reset, Abort
                            with ``rst_n`` high (a read of ID, and a write).    and soft reset
                            After a soft reset and an abort, back-to-back
                            reads started at six phases put each of three
                            registers in the first cycle after the end, in
                            both APB phases. ``PREADY`` stays low during
                            ``rst_n``.
==========================  ==================================================  ======================

Scenarios
---------

- Stale bands come from running with no pose since ``rst_n``.
- Late bands come from a ``BAND_LEAD`` of 2 lines, which leaves a band 400
  cycles against at least 2,048 cycles of filtering.
- Dropped bands come from frames shorter than the start line of band 1 or 2.
- Read errors are SLVERR or DECERR on plane-record bursts, and write errors on
  output rows, so their count per band is known.
- ``SET_DUE`` is seen with 12-line frames, in which band 0 is still in flight
  at the next vsync.

Limits
------

- Counter saturation at all ones is not reached in a short run.
- The cycle in which a counter counts is not visible at the ports. The
  counter sweep therefore shows only that the outcomes are legal and ordered.
  In the default build, ``POSES_DROPPED`` changes outcome at the same offset
  as the ``POSE_ERROR`` raw bit.
- The tests assume that ``SRC_PITCH``, ``OUT_PITCH``, the address words and
  ``STALE_LIMIT`` hold all 32 bits, because the document gives no narrower
  field.
