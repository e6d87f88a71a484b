RTL mutation campaign
=====================

We measure how well the tests see faults by planting one-line faults in a copy
of the RTL and running, for each, the one test that should catch it. The faults
are deliberate test bugs. They live in the table ``dv/mutants/mutants.tsv`` and
are applied to a copy of ``rtl/`` under the build folder, never to the product,
which has no switch for them.

Drawing the lines
-----------------

The candidates are the statement lines of the RTL files of ``rtl/atw.f``. The
primitives of ``rtl/prims.f`` (FIFO, skid buffer and RAM wrappers), the macro
models and the two constant tables (reciprocal seeds and the setup
microprogram) are left out. A statement line is a continuous or procedural
assignment, or an ``if`` or ``case`` condition. Comments, declarations
(initialised wires included), port lists, instance connections and reset
conditions (``if (!rst_n)``) are not candidates. Inverting a reset condition
holds the block in reset, which every test sees at once.

Each line is classified as control or data by ``dv/mutants/draw.py``:

- An assignment is control when its target is a control name, or when the
  register is stepped by one or inverted from itself (a counter or a toggle).
- A condition is control when it reads a control name.
- A control name has, after ``_reg`` and ``_next`` are removed, a word that is
  a state, handshake, counter or flag word (``state``, ``valid``, ``ready``,
  ``count``, ``done``, ``busy``, ``pending``, ``last``, ``first``, ``credit``,
  ``error``, ``stale``, ``irq``, ``commit``, ``abort`` and the other words of
  the list in the script), or a word that ends in ``valid``, ``ready`` or
  ``last`` (``bready``, for example).
- Every other line is data.

The script lists the candidates of each class in file order and shuffles each
list once with ``shuf --random-source=<(yes 425control)`` and ``425data``. It
walks each order from the top and takes the first 15 lines to which an
operator applies. A line with no operator is skipped, which is the
deterministic redraw. A later draw continues down the same order, only adds
rows and numbers them after the last one.

Operators
---------

Each line gets the first operator of this list that applies, at its first
place in the line outside comments.

==============  ==========================================================
operator        change
==============  ==========================================================
eq_to_ne        ``==`` becomes ``!=``
ne_to_eq        ``!=`` becomes ``==``
lt_to_le        a comparison ``<`` becomes ``<=``
ge_to_gt        ``>=`` becomes ``>``
and_to_or       ``&&`` becomes ``||``
or_to_and       ``||`` becomes ``&&``
plus1_to_plus2  ``+ 1`` becomes ``+ 2`` (``1'b1`` becomes ``2'd2``, and a
                sized one keeps its width)
minus_to_plus   a binary ``-`` outside an index becomes ``+``, unless both
                operands are parameters or numbers
one_to_zero     ``1'b1`` becomes ``1'b0``
zero_to_one     ``1'b0`` becomes ``1'b1``
not_removed     a ``!`` or ``~`` is removed
bit_index       a constant bit index ``[n]`` becomes ``[n-1]`` (``[0]``
                becomes ``[1]``)
==============  ==========================================================

Running
-------

``make mutants`` first runs every test named in the table on the unchanged
RTL. A test that does not pass there leaves its rows unjudged, and the target
fails. Then ``dv/mutants/run.sh`` takes each row: it copies ``rtl/`` to
``build/mutants/<id>/``, links the rest of the tree, checks the old text at its
line, replaces that line and builds and runs the named test there. A line that
moved with an edit above it is taken where its text occurs nearest to the
drawn line number. The rows run four at a time (``MUTANT_JOBS``).

A unit testbench is named by its make target. For ``unit_tcache`` the runs
use three of its configurations (16-8-64, 32-32-128 and 64-64-256) to keep a
row near two minutes. A top-level test is named ``NAME@SEED`` or
``NAME@SEED@BUILD``.

===========  ================================================================
result       meaning
===========  ================================================================
KILLED       the test failed with a verdict: a ``FAIL`` line, a failed
             assertion or the cycle watchdog
SURVIVED     the test passed
NOT_BUILT    the copy did not build, so the row leaves the table
TIMEOUT      the run passed ``MUTANT_TIMEOUT`` (300 s) of wall-clock time,
             which is not a kill
NO_VERDICT   the run ended without a verdict, a crash for example
GONE         the old text is no longer in the file, so the row leaves the
             table
===========  ================================================================

The target prints ``N killed, N survived, N not built`` and fails on a
survivor without a waiver, on any other result than KILLED or SURVIVED, and
on more than two waivers. A waiver is the reason written in the last column of
its row.

Results
-------

The table was drawn at the commit before it, with 15 control and 15 data
lines. Every row built. Five lines of ``atw_setup_grid.v`` and one of
``atw_regs.v`` had moved by the time of the run and were taken at their new
place. The first run named ``frame_small@1`` for most top-level lines, and
the rows it missed were then run against the test that exercises them, on the
same mutated build.

The first run gave 17 killed, 12 survived and 0 not built. Row m10 was
reported gone by a stricter line check, which now takes the nearest
occurrence. The test of each row below is the one in the table now.

====  ===================  ========  ==============  =====================  ===========
id    file                 class     operator        test                   result
====  ===================  ========  ==============  =====================  ===========
m01   atw_regs_check.v     control   zero_to_one     commit_rules@1         killed
m02   atw_setup_grid.v     control   eq_to_ne        transparent@1          killed
m03   atw_wr_retire.v      control   one_to_zero     write_error@1          killed
m04   atw_regs_config.v    control   eq_to_ne        frame_small@1          killed
m05   atw_setup_math.v     control   eq_to_ne        unit_setup_math        killed
m06   atw_tcache_data.v    control   zero_to_one     unit_tcache            killed
m07   atw_fetch.v          control   and_to_or       frame_small@1          killed
m08   atw_setup_grid.v     control   zero_to_one     frame_small@1          survived
m09   atw_tcache_data.v    control   zero_to_one     unit_tcache            killed
m10   atw_regs.v           control   zero_to_one     frame_small@1          survived
m11   atw_regs.v           control   zero_to_one     frame_stale@1          killed
m12   atw_setup_math.v     control   zero_to_one     unit_setup_math        killed
m13   atw_setup_grid.v     control   eq_to_ne        frame_small@1          killed
m14   atw_regs_config.v    control   zero_to_one     regs_reset_values@1    killed
m15   atw_regs.v           control   not_removed     regs_access@1          killed
m16   atw_setup_plane.v    data      zero_to_one     frame_small@1          survived
m17   atw_regs.v           data      one_to_zero     frame_small@1          killed
m18   atw_regs_config.v    data      zero_to_one     frame_small@1          survived
m19   atw_fetch.v          data      zero_to_one     frame_small@1          killed
m20   atw_setup_grid.v     data      lt_to_le        frame_small@1          survived
m21   atw_regs_check.v     data      bit_index       frame_small@1          waived
m22   atw_setup_grid.v     data      not_removed     split_16@1             killed
m23   atw_regs.v           data      zero_to_one     regs_reset_values@1    killed
m24   atw_wr_assemble.v    data      and_to_or       frame_small@1          killed
m25   atw_regs.v           data      or_to_and       smoke@1                waived
m26   atw_setup_math.v     data      bit_index       unit_setup_math        killed
m27   atw_wr_retire.v      data      eq_to_ne        read_error_line@1      killed
m28   atw_tcache_tag.v     data      eq_to_ne        unit_tcache            killed
m29   atw_wr_assemble.v    data      or_to_and       read_error_line@1      killed
m30   atw_sched.v          data      one_to_zero     frame_small@1          killed
====  ===================  ========  ==============  =====================  ===========

That is 23 killed, 5 survived and 2 waived. Control rows were killed 13 of
15 times and data rows 10 of 15 times. Every kill came from a ``FAIL``
verdict or a bound assertion. Two of the verdicts (m13 and m17) were the
testbench's cycle limit on band dones.

Survivors
---------

Six first-run survivors were killed by an existing test that exercises
their line: m01 by ``commit_rules`` (a refused timing rule reads as a pass),
m02 by ``transparent`` (the fit starts after the first cell, so a tile is
drawn from the transparency of the tile before), m14 and m23 by
``regs_reset_values`` (IRQ_RAW and READ_ERROR_INFO after reset), m15 by
``regs_access`` (a write with ``PSTRB`` 0 clears IRQ_ENABLE) and m22 by
``split_16`` (the ``desc_area_partial`` assertion).

Two rows are waived, with the reason in the table:

- m21 moves the out-width rule one stage earlier in its delay chain. The
  shadow cannot be written while COMMIT is held with PREADY low, so both
  stages hold the same value when it is sampled.
- m25 changes PRDATA only in writes and refused accesses, which the interface
  document leaves open.

Four survivors are equivalent by inspection. Their eqy proofs did not finish,
because eqy splits these modules into more than a thousand single-bit
partitions, and each takes about a quarter of a second.

- m08 and m16 change a reset value that is overwritten before it is read.
  ``emit_first_reg`` is set in the idle state, which every tile passes
  through, and ``burst_reg`` is read only while the plane fetch is active and
  is cleared when it starts.
- m18 changes the default of the shadow read, which no address within the
  configuration pages selects.
- m20 replaces ``<`` with ``<=`` where equal values write the value the
  register already holds.

m10 clears ``LAST_BAND`` VALID on a soft reset. It needs a test that retires
a band, soft-resets the engine and expects ``LAST_BAND`` to read 0 (VALID
clear). ``soft_reset_traffic`` would reach the line, but it fails on the
unchanged RTL today.
