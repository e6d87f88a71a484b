Code coverage
=============

We measure line and branch coverage of the RTL in ``rtl/`` with Verilator,
because the simulator that runs ``make test`` counts neither. Macro models and
bound checkers are left out. The target is 90% of lines and 90% of branches
over the whole RTL.

Measurement
-----------

``make coverage`` runs in its own build folder (``build/coverage``):

- The harness is built with ``COVERAGE=1``, which verilates it with Verilator
  itself, with line and user coverage and without toggle coverage. Toggle
  coverage is not reported, and its counters make the build far longer.
- Every entry of the test list (``COVERAGE_TESTS``, by default ``TESTS``)
  runs on that build and writes its data through ``+coverage``.
- The unit testbenches (``unit_setup_math``, ``unit_warp``, ``unit_filter``
  and ``unit_tcache``) are built with the same options through their own
  ``*_VERILATE`` variables. They never write coverage themselves, so a small
  module, bound into the unit under test, writes the data from its ``final``
  block through DPI.
- Only the data of passing runs is kept. A failing run is listed and fails
  the target, since its figures would be incomplete.
- The data is merged with ``verilator_coverage``, and
  ``dv/coverage/report.py`` sums it per file and per unit.

A point counts once per source location, whatever the instance, parameter set
or testbench that reached it. A source line is covered when every block that
spans it ran. A branch is one arm of an ``if``, a ``case`` or a ``?:``. The
list of uncovered lines and branches is written to
``build/coverage/uncovered.txt``.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line, as
``FILE:LINE[-LINE] line|branch|both REASON``. An entry without a reason fails
the target. There are none.

Results
-------

``make coverage`` as part of ``make check`` on a clean clone ran every entry
of the test list (81, on all parameter sets) and the unit testbenches of
setup math, warp, filter and the texel cache (three cache configurations,
16-8-64, 32-32-128 and 64-64-256). Every run passed and no exclusion was
applied.

============  ==================  ==================
unit          line                branch
============  ==================  ==================
fetch         100.0% (47/47)      100.0% (52/52)
filter        100.0% (12/12)      100.0% (10/10)
primitives    100.0% (32/32)      100.0% (32/32)
regs          99.0% (196/198)     98.5% (128/130)
sched         100.0% (58/58)      97.6% (41/42)
setup         99.8% (634/635)     99.5% (195/196)
tcache        100.0% (146/146)    100.0% (100/100)
warp          98.4% (371/377)     100.0% (82/82)
wr            99.0% (96/97)       99.2% (117/118)
other         100.0% (10/10)      100.0% (16/16)
total         99.4% (1602/1612)   99.4% (773/778)
============  ==================  ==================

``atw_top.v`` holds only instances and continuous assignments, which carry no
line points.

These lines and branches were not reached:

- ``atw_project.v``, the body of the function that sizes the leading-zero
  tree. It runs at elaboration only, so simulation never counts it.
- ``atw_regs.v``, the saturation of an event counter, which needs 2^32
  events.
- ``atw_regs.v``, a soft reset requested while an abort drains or flushes
  (both branches of that request).
- ``atw_sched_pose.v``, the pose age held at its maximum, which needs a pose
  older than the age counter can count.
- ``atw_setup_plane.v``, a plane-record slot held full by the grid stage,
  which the tests never cause.
- ``atw_setup_grid.v`` and ``atw_wr_axi.v``, the ``default`` arms of state
  cases, which cannot be reached.
- ``atw_wr_axi.v``, the last tile of a row narrower than 32 pixels, which
  needs an output width that is not a multiple of 32.

Cover points
------------

The cover points of the test plan have no SVA ``cover`` properties and no
counters in the RTL. Each is reached by a scenario that its test checks with
the model before the run, so a passing test has hit its point.

The tests below passed in the coverage run, except where noted.

=========================================  ======================  =========
cover point                                test                    status
=========================================  ======================  =========
32x32 descriptor, every tile fits          frame_small,            hit
                                           throughput
16x16 sub-tiles                            split_16, w_crossing    hit
8x8 sub-tiles                              split_8, w_crossing     hit
transparent 32x32 tile                     transparent             hit
cell with mixed front corners              w_crossing              hit
pixel behind the render camera             w_crossing              hit
partial band                               edge_1440               hit
row of records with padding                edge_1440               hit
output and eye-buffer pitch with padding   every test              hit
buffers above 4 GB                         every test              hit
poisoned line, whole burst                 read_error_line         hit
poisoned line, one beat                    read_error_line         hit
read error in the band's last tile         read_error_line         hit
poisoned plane-record burst                read_error_plane        hit
write error on the band's last burst       write_error             hit
band with no pose since reset              frame_stale             hit
stale pose by age                          frame_stale             hit
second frame re-armed at vsync             frame_small             hit
band done at or past its deadline line     frame_late              hit
ENABLE cleared with bands unstarted        frame_1080_band         hit
64 and 256-bit data, 8 and 64 bursts,      frame_small on the      not run
16 and 64 KB cache                         other builds
=========================================  ======================  =========

The last point was not run at the top level. At the unit level,
``unit_tcache`` covered 16 and 64 KB, 8 and 64 fill entries and 64 and 256-bit
data in its three configurations.
