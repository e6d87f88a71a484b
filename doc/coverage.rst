Code coverage
=============

We measure line and branch coverage of the RTL in ``rtl/`` with Verilator,
because the simulator that runs ``make test`` counts neither. Each block is
measured on its own test list and reported on its own data: the engine on
its list and unit testbenches, the lens corrector on its list. The
primitives that both blocks use (FIFO, skid buffer, RAM wrappers and
synchronizer) are therefore counted once in each block, from that block's
runs. Macro models and bound checkers are left out. The target is 90% of
lines and 90% of branches over each block.

The same runs count the RTL cover points of the two test plans. These are
``cover property`` statements in checkers bound into the design, one for each
corner that only the RTL can show, and every one of them must be reached.

Measurement
-----------

``make coverage`` runs ``coverage-engine`` and then ``coverage-ldc``, each in
a folder of its own under ``build/coverage`` (``engine`` and ``ldc``), and
fails if either fails. ``coverage-report`` reports both again from the data
already there.

- The harnesses are built with ``COVERAGE=1``, which verilates them with
  Verilator itself, with line and user coverage and without toggle coverage.
  Toggle coverage is not reported, and its counters make the build far
  longer.
- Every entry of the engine's list (``COVERAGE_TESTS``, by default
  ``TESTS``) runs on its build and writes its data through ``+coverage``.
- The engine's unit testbenches (``unit_setup_math``, ``unit_warp``,
  ``unit_filter`` and ``unit_tcache``) are built with the same options
  through their own ``*_VERILATE`` variables. They never write coverage
  themselves, so a small module, bound into the unit under test, writes the
  data from its ``final`` block through DPI.
- The corrector's list is ``LDC_COVERAGE_TESTS``, by default ``LDC_TESTS``.
  The target first names the parameter sets that the list needs and builds
  each of them once, one at a time and timed, and then runs the list on those
  builds with ``LDC_COVERAGE_JOBS`` runs at once (by default
  ``LDC_TEST_JOBS``). The case checks of the list run too, so a run counts
  only as it would in ``make ldc-test``. The cache unit testbench is not run,
  because the list reaches every line of the cache.
- The corrector's harness clears its counts when the power-on reset is
  released. Before that, the logic runs from the random initial state and
  can reach points that no behaviour reaches, such as the ``default`` arm of
  a state case.
- The corrector's builds also keep each always block whole (Verilator's
  ``-fno-split``). Split, a combinational block leaves the count of its
  lines outside any branch in a part of its own, which runs only in the
  settle at time zero. Such a line would read as run once in every test,
  and as never run once the counts are cleared.
- The engine's harness keeps the counts from before its first reset, and its
  builds are split, so the engine's figures below are measured as they were
  for its release.
- Only the data of passing runs is kept. A failing run, or an entry of the
  list without a result, is listed and fails the target, since its figures
  would be incomplete.
- The corrector's target sums its RTL, checkers and file lists before the
  builds and after the runs, and fails if the sums differ. Points are kept
  by file and line, so data from two versions of a file does not merge into
  a true figure.
- The data of each block is merged with ``verilator_coverage``, and
  ``dv/coverage/report.py`` sums it per file and per unit of that block.
- User coverage counts the cycles in which each ``cover property`` matched.
  The report lists every cover of the block's checkers in ``rtl/chk/`` with
  its count.

Verilator counts a block of statements as one line point that spans its
source lines, and a source line is covered when every block that spans it
ran. It records the two arms of an ``if`` without an ``else if`` and the two
results of a ``?:`` as branch points. The arms of a ``case`` and of an
``else if`` chain are line points, so an arm that never ran shows in the line
figure. A point counts once per source location, whatever the instance,
parameter set or testbench that reached it. The uncovered lines and branches
of each block are written to ``uncovered.txt`` in its folder.

Exclusions are listed one a line, as ``FILE:LINE[-LINE] line|branch|both
REASON``, in ``dv/coverage/exclusions.txt`` for the engine and
``dv/coverage/ldc_exclusions.txt`` for the corrector. An entry without a
reason fails the target, and so does an entry that matches no point of its
kind, which is how an exclusion left behind by an edit of the RTL shows.
The report prints every exclusion with its reason.

The report reads the names of the RTL cover points from the Cover points
section of the block's test plan. The target fails when:

- a cover of the block's checkers has a count of zero,
- a name listed in the test plan has no point in the data,
- a checker holds a cover that the test plan does not list, or two checkers
  use one name,
- a line of the merged data does not parse.

Cover points have no exclusions. A cover that one parameter set cannot reach
(32 reads in flight on the 8-read build) counts through the builds that can,
because points merge by name across builds.

We checked these failures on a copy of the corrector's merged data in which
every cover had a count. The report passed on the copy, and failed with the
fault named when one planned cover was removed from it, when a cover that
the test plan does not list was added, and when an unparsed line was
appended. An exclusion of a line without a point failed it too. A build of
the corrector whose fetch checker had lost ``c_reads_at_limit`` and gained a
cover that the plan does not list failed the report on both.

Engine results
--------------

``make coverage-engine`` ran every entry of the engine's list (93, on all
parameter sets) and the unit testbenches of setup math, warp, filter and the
texel cache (three cache configurations, 16-8-64, 32-32-128 and 64-64-256).
Every run passed and no exclusion was applied. The engine's figures and
cover counts below are those of the current test list.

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
wr            99.0% (96/97)       100.0% (118/118)
other         100.0% (10/10)      100.0% (16/16)
total         99.4% (1631/1641)   99.5% (780/784)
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

Engine cover points
-------------------

The same run reached all 16 RTL cover points of the test plan. A count is the
number of cycles in which the property matched, summed over every run and
parameter set. The test plan names the tests that reach each point.

====================================  ======================  ==========
property                              checker                 count
====================================  ======================  ==========
``c_fill_entries_all_busy``           atw_tcache_cover_chk     1,925,379
``c_read_bursts_at_limit``            atw_fetch_cover_chk        309,547
``c_request_queue_full``              atw_tcache_cover_chk       380,322
``c_pair_split_by_span``              atw_tcache_cover_chk         5,144
``c_pair_split_by_bank``              atw_tcache_cover_chk       117,555
``c_hit_on_fill_in_flight``           atw_tcache_cover_chk     3,299,682
``c_read_data_interleaved``           atw_fetch_cover_chk        561,997
``c_poisoned_slot_read_by_pair``      atw_tcache_cover_chk           490
``c_eye_clear_with_fills_in_flight``  atw_tcache_cover_chk           399
``c_pose_in_latch_cycle``             atw_control_cover_chk            2
``c_commit_in_vsync_cycle``           atw_control_cover_chk            1
``c_abort_with_32_reads``             atw_control_cover_chk            3
``c_tile_buffers_full_w_stalled``     atw_wr_cover_chk            70,510
``c_last_b_after_next_aw``            atw_wr_cover_chk                 81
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

Lens corrector results
----------------------

``make coverage-ldc`` ran the corrector's list without the whole-frame
figure tests (see the cost section below), 107 entries on nine parameter
sets, and every run passed. The figures come from one run in
which the RTL did not change, reported with the exclusions at the lines of
the current RTL. Five exclusions were applied:

- ``atw_ldc_regs.v``, the saturation of an event counter, which needs 2^32
  events of one counter.
- ``atw_ldc_regs_config.v``, the ``default`` arm of the shadow write case.
  The case runs only when the address hits a configuration register, and
  every such address has an arm of its own.
- ``atw_ldc_frame.v``, the ``default`` arm of the sequencer's state case,
  which no state reaches after reset.
- ``atw_ldc_frame.v``, a drain request in the soft reset cycle. The register
  unit ignores ABORT and SOFT_RESET while a soft reset runs, and the soft
  reset runs until that cycle, so the request never comes.
- ``atw_ldc_mesh_rows.v``, a select on ``AXI_DATA_WIDTH``. The builds of 64
  and 128 bits fold it to its ``else`` arm as a constant, which Verilator
  never counts, and the 256-bit build takes only the other arm.

============  ==================  ==================
unit          line                branch
============  ==================  ==================
cache         100.0% (294/294)    100.0% (166/166)
fetch         100.0% (44/44)      100.0% (64/64)
filter        100.0% (18/18)      100.0% (22/22)
frame         100.0% (69/69)      100.0% (22/22)
mesh          100.0% (208/208)    100.0% (100/100)
out           100.0% (14/14)      100.0% (20/20)
primitives    100.0% (33/33)      100.0% (34/34)
regs          100.0% (276/276)    100.0% (86/86)
top           100.0% (13/13)      100.0% (14/14)
total         100.0% (969/969)    100.0% (528/528)
============  ==================  ==================

The top unit holds the vsync crossing and the reset bridge.
``atw_ldc_top.v`` holds only instances and continuous assignments, which
carry no line points, and ``atw_ldc_mesh_lerp.v`` only arithmetic, so it has
no branch points.

Every line and branch outside the exclusions is reached.

Some points are reached by one entry alone, so the list holds them only
while that entry stays in it: the soft reset path by soft_reset_traffic, the
three-way slot collision by split_offsets on 8 cached rows, and the 32-bit
address path of fetch by high_addresses on 32-bit addresses.

Lens corrector cover points
---------------------------

The same run reached every one of the 49 cover points of the corrector's test
plan. A count is the number of cycles in which the property matched, summed
over every run and parameter set.

=====================================  ===========================  ==========
property                               checker                      count
=====================================  ===========================  ==========
``c_empty_after_traffic``              atw_ldc_async_fifo_chk          510,035
``c_full``                             atw_ldc_async_fifo_chk        2,253,845
``c_fill_entries_all_busy``            atw_ldc_cache_cover_chk       1,387,392
``c_pixel_in_three_entries``           atw_ldc_cache_cover_chk          12,864
``c_pixel_in_two_entries``             atw_ldc_cache_cover_chk          12,050
``c_request_queue_full``               atw_ldc_cache_cover_chk       2,327,715
``c_split_for_collision``              atw_ldc_cache_cover_chk          21,490
``c_split_for_free_entries``           atw_ldc_cache_cover_chk          16,300
``c_abort_in_apply``                   atw_ldc_control_cover_chk             2
``c_abort_in_drain``                   atw_ldc_control_cover_chk             6
``c_abort_in_idle``                    atw_ldc_control_cover_chk            20
``c_abort_in_reset``                   atw_ldc_control_cover_chk             1
``c_abort_in_run``                     atw_ldc_control_cover_chk            73
``c_abort_with_all_reads``             atw_ldc_control_cover_chk            52
``c_commit_before_vsync_cycle``        atw_ldc_control_cover_chk             2
``c_commit_in_vsync_cycle``            atw_ldc_control_cover_chk             2
``c_commit_rejected``                  atw_ldc_control_cover_chk            33
``c_cut_with_all_reads``               atw_ldc_control_cover_chk            52
``c_soft_reset_in_apply``              atw_ldc_control_cover_chk             1
``c_soft_reset_in_drain``              atw_ldc_control_cover_chk             5
``c_soft_reset_in_idle``               atw_ldc_control_cover_chk           103
``c_soft_reset_in_reset``              atw_ldc_control_cover_chk             1
``c_soft_reset_in_run``                atw_ldc_control_cover_chk             14
``c_soft_reset_with_all_reads``        atw_ldc_control_cover_chk             2
``c_vsync_with_set_due``               atw_ldc_control_cover_chk             4
``c_cancel_behind_fill_done``          atw_ldc_fetch_cover_chk               6
``c_fill_cancelled``                   atw_ldc_fetch_cover_chk             124
``c_line_error_decerr``                atw_ldc_fetch_cover_chk              80
``c_line_error_on_later_beat``         atw_ldc_fetch_cover_chk               5
``c_line_error_slverr``                atw_ldc_fetch_cover_chk              65
``c_mesh_error_decerr``                atw_ldc_fetch_cover_chk              20
``c_mesh_error_slverr``                atw_ldc_fetch_cover_chk              24
``c_mesh_request_in_drain``            atw_ldc_fetch_cover_chk              25
``c_read_data_interleaved``            atw_ldc_fetch_cover_chk         445,870
``c_reads_at_limit``                   atw_ldc_fetch_cover_chk         730,092
``c_cut_by_display_reset``             atw_ldc_frame_chk                    20
``c_cut_by_vsync``                     atw_ldc_frame_chk                    93
``c_soft_reset``                       atw_ldc_frame_chk                   112
``c_vsync_in_drain``                   atw_ldc_frame_chk                    16
``c_beat_held_in_fifo_reset``          atw_ldc_out_chk                      22
``c_entry_discarded``                  atw_ldc_out_chk                     507
``c_pixel_dropped_in_flush``           atw_ldc_out_chk                       38
``c_read_pointer_jump``                atw_ldc_out_chk                      54
``c_vsync_with_beat_held``             atw_ldc_out_chk                       12
``c_write_pointer_jump``               atw_ldc_out_chk                      80
``c_clk_end_frozen_with_entries``      atw_ldc_top_links_chk                126
``c_display_end_frozen_with_toggle``   atw_ldc_top_links_chk                110
``c_pulse``                            atw_ldc_vsync_sync_chk              811
``c_vsync_while_clk_in_reset``         atw_ldc_vsync_sync_chk               26
=====================================  ===========================  ==========

The counts of one or two come from the tests that aim at them, such as
commit_vsync_cycle for the commit points, late_frame_inflight for the cut
with every read in flight and the control sequence tests for ABORT and
SOFT_RESET in each sequencer state.

Cost of the corrector's run
---------------------------

The corrector's list runs every entry of its test list but the six tests
that simulate a whole 1920x1080 frame for a figure (identity_1080,
lens_profile, target_throughput, target_panel_1080p90, and
lens_throughput and envelope_throughput on each build). On a run of the
whole list they took 12.2 of its 18.2 minutes of processor time, and no
line, branch or cover point was reached by them alone: the figures merged
without their data were the same as with it. ``make test`` still runs them,
and ``LDC_COVERAGE_TESTS`` can name any list.
