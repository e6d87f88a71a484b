Code coverage
=============

We measure line and branch coverage of the RTL in ``rtl/`` with Verilator,
because the simulator that runs ``make test`` counts neither. Macro models and
bound checkers are left out. The target is 90% of lines and 90% of branches
over the whole RTL.

The same runs count the RTL cover points of the test plan. These are
``cover property`` statements in checkers bound into the design, one for each
corner that only the RTL can show, and every one of them must be reached.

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
- User coverage counts the cycles in which each ``cover property`` matched.
  The report lists every cover of the checkers in ``rtl/chk/`` with its count.

A point counts once per source location, whatever the instance, parameter set
or testbench that reached it. A source line is covered when every block that
spans it ran. A branch is one arm of an ``if``, a ``case`` or a ``?:``. The
list of uncovered lines and branches is written to
``build/coverage/uncovered.txt``.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line, as
``FILE:LINE[-LINE] line|branch|both REASON``. An entry without a reason fails
the target. There are none.

The report reads the names of the RTL cover points from the Cover points
section of the test plan. The target fails when:

- a cover of the checkers has a count of zero,
- a name listed in the test plan has no point in the data,
- a checker holds a cover that the test plan does not list, or two checkers
  use one name,
- a line of the merged data does not parse.

Cover points have no exclusions. A cover that one parameter set cannot reach
(32 reads in flight on the 8-read build) counts through the builds that can,
because points merge by name across builds.

Results
-------

``make coverage`` ran every entry of the test list (89, on all parameter sets)
and the unit testbenches of setup math, warp, filter and the texel cache
(three cache configurations, 16-8-64, 32-32-128 and 64-64-256). Every run
passed and no exclusion was applied.

============  ==================  ==================
unit          line                branch
============  ==================  ==================
fetch         100.0% (47/47)      100.0% (52/52)
filter        100.0% (12/12)      100.0% (10/10)
primitives    100.0% (32/32)      100.0% (32/32)
regs          99.0% (196/198)     98.5% (128/130)
sched         100.0% (58/58)      97.6% (41/42)
setup         99.8% (634/635)     99.5% (195/196)
tcache        100.0% (159/159)    100.0% (102/102)
warp          98.5% (387/393)     100.0% (86/86)
wr            99.0% (96/97)       99.2% (117/118)
other         100.0% (10/10)      100.0% (16/16)
total         99.4% (1631/1641)   99.4% (779/784)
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

The same run reached all 16 RTL cover points of the test plan. A count is the
number of cycles in which the property matched, summed over every run and
parameter set. The test plan names the tests that reach each point.

====================================  ======================  ==========
property                              checker                 count
====================================  ======================  ==========
``c_fill_entries_all_busy``           atw_tcache_cover_chk     1,767,277
``c_read_bursts_at_limit``            atw_fetch_cover_chk        309,547
``c_request_queue_full``              atw_tcache_cover_chk       110,567
``c_pair_split_by_span``              atw_tcache_cover_chk         5,144
``c_pair_split_by_bank``              atw_tcache_cover_chk       117,363
``c_hit_on_fill_in_flight``           atw_tcache_cover_chk     3,254,260
``c_read_data_interleaved``           atw_fetch_cover_chk        533,128
``c_poisoned_slot_read_by_pair``      atw_tcache_cover_chk           490
``c_eye_clear_with_fills_in_flight``  atw_tcache_cover_chk           319
``c_pose_in_latch_cycle``             atw_control_cover_chk            2
``c_commit_in_vsync_cycle``           atw_control_cover_chk            1
``c_abort_with_32_reads``             atw_control_cover_chk            3
``c_tile_buffers_full_w_stalled``     atw_wr_cover_chk            57,401
``c_last_b_after_next_aw``            atw_wr_cover_chk                 3
``c_sub_tile_8x8``                    atw_setup_cover_chk          1,040
``c_w_crossing_in_cell``              atw_setup_cover_chk             16
====================================  ======================  ==========

The low counts are single events of the tests that aim at them. The pose
point is hit once in ``pose_in_latch_cycle`` and once in
``commit_in_vsync_cycle``, the commit point once in ``commit_in_vsync_cycle``,
the abort point once in ``abort_32_in_flight`` on each of the default, w64 and
r64 builds, and the last-B point at the three band boundaries of
``write_band_overlap``.

The scene points of the test plan have no cover properties. Each is reached by
a scenario that its test checks with the model before the run, so a passing
test has hit its point. Every test below passed in the coverage run.

=========================================  ======================
cover point                                test
=========================================  ======================
32x32 descriptor, every tile fits          frame_small,
                                           throughput
16x16 sub-tiles                            split_16, w_crossing
8x8 sub-tiles                              split_8, w_crossing
transparent 32x32 tile                     transparent
cell with mixed front corners              w_crossing
pixel behind the render camera             w_crossing
partial band                               edge_1440
row of records with padding                edge_1440
output and eye-buffer pitch with padding   every test
buffers above 4 GB                         every test
poisoned line, whole burst                 read_error_line
poisoned line, one beat                    read_error_line
read error in the band's last tile         read_error_line
poisoned plane-record burst                read_error_plane
write error on the band's last burst       write_error
band with no pose since reset              frame_stale
stale pose by age                          frame_stale
second frame re-armed at vsync             frame_small
band done at or past its deadline line     frame_late
ENABLE cleared with bands unstarted        frame_1080_band
64 and 256-bit data, 8 and 64 bursts,      frame_small on the
16 and 64 KB cache                         other builds
=========================================  ======================
