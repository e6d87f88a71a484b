RTL mutation campaign
=====================

We measure how well the tests see faults by planting one-line faults in a copy
of the RTL and running, for each, the one test that should catch it. The faults
are deliberate test bugs. They live in two tables, ``dv/mutants/mutants.tsv``
for the engine and ``dv/mutants/ldc_mutants.tsv`` for the lens corrector, and
are applied to a copy of ``rtl/`` under the build folder, never to the product,
which has no switch for them. The engine's table is described first, and the
corrector's in its own section below.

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
RTL. A test that does not pass there leaves its rows unjudged (NOT_JUDGED),
and the target fails. Then ``dv/mutants/run.sh`` takes each row: it copies
``rtl/`` to ``build/mutants/<id>/`` (``build/mutants/ldc/<id>/`` for the
corrector), checks the old text at its line, replaces that line
and builds and runs the named test on the copy. A line that moved with an
edit above it is taken where its text occurs nearest to the drawn line number.
The rows run ``MUTANT_JOBS`` at a time, which defaults to ``TEST_JOBS``.
``make check`` runs the target as its last step.

Each row builds in one of ``MUTANT_JOBS`` work folders under the build folder,
which only one row holds at a time. The folder keeps the compiled testbench
objects from row to row, so a row rebuilds only the RTL model, in a few
seconds. Before each build the folder takes the row's copy of ``rtl/`` and
loses every testbench binary and result of the row before it, so no row can
run a model built from another row's RTL. The first row in each folder pays
for the full build (about 90 s).

A unit testbench is named by its make target. For ``unit_tcache`` the runs
use three of its configurations (16-8-64, 32-32-128 and 64-64-256). A
top-level test is named ``NAME@SEED`` or ``NAME@SEED@BUILD``. A killed row
names the shortest test we found that kills it, which for twelve rows is not
the test named at the draw (see Results).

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

A survivor can instead be proved equivalent to the unchanged RTL, by an eqy
file in ``dv/mutants/eqy/`` or a SymbiYosys miter in ``dv/mutants/miter/``,
named by the row's id. ``make mutants-equivalence`` runs the proofs alone, and
``make mutants`` runs them after the rows. Each proof applies the row to a copy
of ``rtl/`` with ``run.sh --apply`` and compares the module that holds the line
with the unchanged one. A proof passes only when eqy reports every partition
proved, or when SymbiYosys closes the miter by k-induction, within
``MUTANT_PROOF_TIMEOUT`` (600 s).

The target prints, for each table, ``N killed, N survived (N proved
equivalent), N not built, N waived`` and fails on a survivor with neither a
proof nor a waiver, on any other result than KILLED or SURVIVED, and on more
than two waivers in a table. A waiver is the reason written in the last
column of its row. ``MUTANT_BLOCKS`` (``engine ldc`` by default) selects the
tables, whose rows share the work folders.

Results
-------

The table was drawn at the commit before it, with 15 control and 15 data
lines. Every row built. Thirteen lines (in ``atw_setup_grid.v``,
``atw_regs.v``, ``atw_setup_math.v``, ``atw_sched.v`` and the texture cache)
have moved since the draw and are taken at the nearest place of their text.
Note that m08 is the reset value of ``emit_first_reg``, because the other
assignment of 0 to that register differs in its spacing.

The last full run ended with ``24 killed, 6 survived (4 proved equivalent), 0
not built`` and passed. Every kill came from a ``FAIL`` verdict or a bound
assertion.

====  ===================  ========  ==============  ===========================  ==========
id    file                 class     operator        test                         result
====  ===================  ========  ==============  ===========================  ==========
m01   atw_regs_check.v     control   zero_to_one     regs_header@1                killed
m02   atw_setup_grid.v     control   eq_to_ne        transparent@1                killed
m03   atw_wr_retire.v      control   one_to_zero     counters@1                   killed
m04   atw_regs_config.v    control   eq_to_ne        regs_header@1                killed
m05   atw_setup_math.v     control   eq_to_ne        unit_setup_math              killed
m06   atw_tcache_data.v    control   zero_to_one     unit_tcache                  killed
m07   atw_fetch.v          control   and_to_or       smoke@1                      killed
m08   atw_setup_grid.v     control   zero_to_one     frame_small@1                equivalent
m09   atw_tcache_data.v    control   zero_to_one     unit_tcache                  killed
m10   atw_regs.v           control   zero_to_one     soft_reset_traffic@1         killed
m11   atw_regs.v           control   zero_to_one     regs_reset_values@1          killed
m12   atw_setup_math.v     control   zero_to_one     unit_setup_math              killed
m13   atw_setup_grid.v     control   eq_to_ne        counters@1                   killed
m14   atw_regs_config.v    control   zero_to_one     regs_reset_values@1          killed
m15   atw_regs.v           control   not_removed     regs_access@1                killed
m16   atw_setup_plane.v    data      zero_to_one     frame_small@1                equivalent
m17   atw_regs.v           data      one_to_zero     first_access_after_reset@1   killed
m18   atw_regs_config.v    data      zero_to_one     frame_small@1                equivalent
m19   atw_fetch.v          data      zero_to_one     counters@1                   killed
m20   atw_setup_grid.v     data      lt_to_le        frame_small@1                equivalent
m21   atw_regs_check.v     data      bit_index       frame_small@1                waived
m22   atw_setup_grid.v     data      not_removed     split_16@1                   killed
m23   atw_regs.v           data      zero_to_one     regs_reset_values@1          killed
m24   atw_wr_assemble.v    data      and_to_or       counters@1                   killed
m25   atw_regs.v           data      or_to_and       smoke@1                      waived
m26   atw_setup_math.v     data      bit_index       unit_setup_math              killed
m27   atw_wr_retire.v      data      eq_to_ne        counters@1                   killed
m28   atw_tcache_tag.v     data      eq_to_ne        unit_tcache                  killed
m29   atw_wr_assemble.v    data      or_to_and       read_error_last_tile@1       killed
m30   atw_sched.v          data      one_to_zero     counters@1                   killed
====  ===================  ========  ==============  ===========================  ==========

Control rows were killed 14 of 15 times and data rows 10 of 15 times.

We ran the killed top-level rows against the short tests ``smoke``,
``first_access_after_reset``, ``regs_reset_values``, ``regs_header``,
``counters``, ``commit_rules``, ``read_error_last_tile`` and
``transparent``, each on the rows whose own test takes longer. Where one of
them also killed the row, the row now names it. That changed the test of m01
(``commit_rules``), m03 (``write_error``), m04, m07, m13, m17, m19, m24 and m30
(``frame_small``), m11 (``frame_stale``) and m27 and m29
(``read_error_line``). On the unchanged RTL ``frame_small`` takes 24 s,
``counters`` 4 s and the register tests about 1 s.

The whole target, baselines and proofs included, was timed on the shared
8-core machine with the default jobs, with two rows at a time, and held to
two of its cores with ``TEST_JOBS=2 MUTANT_JOBS=2``. Every run started from an
empty build folder, so every work folder paid for its first build. The
results above are those of the run with two rows at a time on 8 cores, which
was the last.

================================  ================================  ===========
cores                             command                           time
================================  ================================  ===========
8, four rows at a time            ``make mutants``                  5 min 15 s
8, two rows at a time             ``make mutants TEST_JOBS=2``      7 min 52 s
2, two rows at a time             ``taskset -c 0,1 make mutants``   10 min 17 s
================================  ================================  ===========

Equivalence proofs
------------------

The first attempts let eqy split each module into a partition per register
bit (more than 5,000 in ``atw_regs_config``), which took 7 to 12 minutes.
Four proofs now finish:

- m20 (``<`` becomes ``<=`` in the y0 minimum of a union) is proved on
  ``atw_setup_grid`` with ``atw_project`` and ``atw_fifo`` as black boxes.
  Every register is matched, so each of the 1,827 partitions is one register
  input, proved by the SAT strategy in under 4 minutes. The same file fails
  on five union registers when ``<`` is made ``>`` instead.
- m16 (reset value of ``burst_reg``) is proved on ``atw_setup_plane`` with
  ``atw_fifo`` as a black box, in under 20 seconds. A changed reset value
  cannot be proved register by register, so only the ports are matched.
  Both sides start from all flops at 0, and PDR proves the ports equal for
  every input sequence, resets included. The same file fails when the value
  loaded at the start of a band is changed instead.
- m08 and m18 are proved by miters, described below.

A miter instantiates the unchanged module and the mutated one, renamed with
the suffix ``_mutant``, on the same inputs, and asserts that every output port
is equal in every cycle. Both copies start from the same state, which is
otherwise free, and reset may come in any cycle or never. A large submodule
that the line does not touch is replaced by a stand-in with free outputs
(``atw_project_cut.sv``, ``atw_regs_check_cut.sv``), the outputs are assumed
equal in the two copies, and the inputs of the two stand-ins are asserted
equal, which is what makes the cut sound. Each miter also asserts, as its
strengthening invariant, that the two copies hold the same value in every
register. Boolector closes both miters by k-induction at depth 2 (base case and
induction step) in 10 to 20 seconds. Yices had not finished the base case of
the m18 miter after 7 minutes.

- m08 sets the reset value of ``emit_first_reg`` to 1. The miter holds the
  whole ``atw_setup_grid`` with its descriptor FIFO and cuts
  ``atw_project``. Its invariant lets ``emit_first_reg`` differ only while the
  sequencer is idle. The register is set to 1 in every idle cycle, which
  follows each reset, and is read only while emitting, so the ports of the
  module never show the reset value.
- m18 sets the default of the shadow read mux to all ones. The miter holds
  ``atw_regs_config`` and cuts ``atw_regs_check``. ``read_data`` is 0 unless
  ``config_hit`` is set, and every address that sets it selects one of the 57
  shadow words (3 shared and 27 per eye), so the default never reaches the
  port. We did not need to go up to ``atw_regs``, because the fault does not
  show at the ports of ``atw_regs_config`` for any input.

Each miter was shown to fail on a planted fault. With the read loop of the
m18 copy stopped one word short, so that the last right-eye word falls to the
default, the miter fails on ``read_data`` in its base case. With the idle
assignment of ``emit_first_reg`` set to 0 in the m08 copy, it fails on the
register invariant at step 1, and with ``emit_first_reg`` left out of the
descriptor it fails on ``m_desc_first_of_eye``.

Waivers
-------

Two rows are waived, with the reason in the table:

- m21 moves the out-width rule one stage earlier in its delay chain. The
  shadow cannot be written while COMMIT is held with PREADY low, so both
  stages hold the same value when it is sampled.
- m25 turns the zero PRDATA of a write or refused access into the read mux.
  A refused read still returns 0, because the mux already gives 0 for
  unmapped and write-only addresses, so ``regs_reset_values`` does not see it
  (it survived that test). Only PRDATA of an accepted write changes, which
  APB ignores and the interface document leaves open.

Lens corrector table
--------------------

The corrector's table was drawn by ``draw.py --block ldc`` from the files of
``rtl/ldc.f``, with the same classifier and operators. The shared
primitives, the macro models, the top level and the two crossings
(``atw_ldc_vsync_sync`` and ``atw_ldc_reset_bridge``) are left out, so every
row falls in one of the seven units (regs, frame, mesh, cache, fetch,
filter and out, where ``atw_ldc_async_fifo`` belongs to out). Each unit's
candidates of each class are shuffled on their own, with the seed 425, the
class and the unit name, and the units take turns in that fixed order, so
each unit has four or five rows, 15 control and 15 data in all. Two more
rules keep every row judgeable. A condition on parameters alone is not a
candidate, because a fault there only selects another build's generate
branch or stops the build. A line in a generate branch that the default
build leaves out names a test on a build that has it (``smoke@1@w64`` for
the 64-bit branch of the mesh row reader).

A corrector row names ``ldc-unit-cache`` or a top-level test as
``ldc:NAME@SEED`` or ``ldc:NAME@SEED@SET``. The cache rows run the cache
testbench on three of its builds (16-32-128, 8-8-64 and 32-8-256 as rows,
bursts and data width), which take every value of each parameter once, and
a kill is read from the seed logs. The top-level rows run the corrector's
testbench of the entry's parameter set. A baseline is named after its test,
with ``@`` and ``:`` replaced (``baseline-ldc-smoke.1.w64``).

===  ====================  =======  ==============  ====================  ==========
id   file                  class    operator        test                  result
===  ====================  =======  ==============  ====================  ==========
l01  atw_ldc_regs.v        control  zero_to_one     abort_idle@1          killed
l02  atw_ldc_frame.v       control  zero_to_one     smoke@1               killed
l03  atw_ldc_mesh.v        control  zero_to_one     smoke@1               killed
l04  atw_ldc_cache_tag.v   control  zero_to_one     ldc-unit-cache        killed
l05  atw_ldc_fetch.v       control  and_to_or       smoke@1               killed
l06  atw_ldc_filter.v      control  zero_to_one     soft_reset_traffic@1  equivalent
l07  atw_ldc_out.v         control  zero_to_one     smoke@1               killed
l08  atw_ldc_regs.v        control  or_to_and       abort_idle@1          killed
l09  atw_ldc_frame.v       control  zero_to_one     smoke@1               killed
l10  atw_ldc_mesh_rows.v   control  plus1_to_plus2  largest_sizes@1       killed
l11  atw_ldc_cache_fill.v  control  not_removed     ldc-unit-cache        killed
l12  atw_ldc_fetch.v       control  zero_to_one     smoke@1               killed
l13  atw_ldc_filter.v      control  zero_to_one     smoke@1               killed
l14  atw_ldc_async_fifo.v  control  eq_to_ne        smoke@1               killed
l15  atw_ldc_regs.v        control  one_to_zero     mesh_error@1          killed
l16  atw_ldc_frame.v       data     eq_to_ne        tiny_sizes@1          killed
l17  atw_ldc_mesh_rows.v   data     zero_to_one     smoke@1@w64           equivalent
l18  atw_ldc_cache_tag.v   data     zero_to_one     ldc-unit-cache        equivalent
l19  atw_ldc_fetch.v       data     eq_to_ne        mesh_error@1          killed
l20  atw_ldc_filter.v      data     zero_to_one     smoke@1               killed
l21  atw_ldc_out.v         data     and_to_or       smoke@1               killed
l22  atw_ldc_regs.v        data     zero_to_one     abort_idle@1          killed
l23  atw_ldc_frame.v       data     eq_to_ne        smoke@1               killed
l24  atw_ldc_mesh_rows.v   data     zero_to_one     smoke@1@w64           killed
l25  atw_ldc_cache_tag.v   data     zero_to_one     ldc-unit-cache        killed
l26  atw_ldc_fetch.v       data     zero_to_one     smoke@1               equivalent
l27  atw_ldc_filter.v      data     zero_to_one     smoke@1               equivalent
l28  atw_ldc_out.v         data     zero_to_one     smoke@1               waived
l29  atw_ldc_regs.v        data     one_to_zero     smoke@1               killed
l30  atw_ldc_frame.v       data     zero_to_one     smoke@1               killed
===  ====================  =======  ==============  ====================  ==========

The test names are those of the corrector's test plan, without the
``ldc:`` prefix. The first run used the drawn tests (``grid_16`` and the
cache testbench) and left eight rows alive. Each killed row then moved to
the cheapest entry of the test list that kills it, mostly ``smoke``. Two
survivors needed new tests, which now kill them: l10 doubles the step of the
mesh row count, which shows only at 129 mesh rows (``largest_sizes``, a
24x2048 output), and l16 puts the end of frame on the first pixel of a
one-line output (``tiny_sizes``).

Five rows are proved equivalent by miters built as the engine's are, each
closed by Boolector at depth 2 in 2 to 12 seconds. Both copies start in the
same free state with reset in any cycle, every output port is asserted
equal, and submodules that the line does not touch are cut
(``atw_fifo_cut.sv``, ``atw_ram_sp_cut.sv``, ``atw_ldc_cache_dir_cut.sv``).
Where equivalence rests on a rule of a neighbouring unit or of AXI, that
rule is an assumption of the miter, and the proof was seen to fail without
it:

- l06 (reset value of the filter's ``running_reg``): no flush in the first
  cycle after the unit's reset, which the register unit cannot request.
- l17 (a default of the second mesh point in the 64-bit branch), at
  AXI_DATA_WIDTH 64: no assumption, the point is never stored in that
  build.
- l18 (a default of the forwarded tag), at CACHE_ROWS 8 and MAX_READ_BURSTS
  8: no assumption, the tag is read only where forwarding is set.
- l26 (the default beat index), at MAX_READ_BURSTS 8: an R beat carries one
  of the IDs that fetch issues (0 to MAX_READ_BURSTS).
- l27 (reset value of the filter's partial pixel): the entries of one pixel
  carry every channel between them, the split-entry rule of the lens
  corrector specification.

One row is waived, with its reason in the table. l28 sets the reset value of
the display side's discard flag, which matters only while the head of the
output FIFO is not a start of frame. After either reset both ends of the
FIFO start empty, and no pixel of a frame cut by the reset is written, so the
first entry is a start of frame that both copies load in the same cycle. A
miter would need that as an assumption about the whole block rather than
about one neighbour, and none was written.
