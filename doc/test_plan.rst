Itaipu-ATW top-level test plan
==============================

The top-level tests drive the whole block through its ports and check every
output pixel and every band done against the bit-exact C++ model. The model is
written from the Itaipu-ATW specification, never from the RTL, so a
disagreement is a fault in one of the two and is reported as such.

Testbench
---------

Each test builds a scene in C++ from its seed:

- Both eyes get display intrinsics (A) and inverse render intrinsics (B) from a
  focal length of 1000 pixels and a principal point at the centre of the output
  and of the eye buffer. The right eye's principal point is shifted a few
  pixels, so the eyes differ.
- Eye buffers, plane-record arrays and output images sit at separate aligned
  addresses above 4 GB. The right eye's source and output pitches carry padding
  past the minimum. Padding bytes hold noise, and the output images start as
  noise, so a pixel that is never written is seen.
- Eye buffers hold random texture for bit-exact checks and ramps of at most 8
  LSB per texel for the accuracy run. They are written block-linear by the
  model's writer.
- Plane records are random per band and tile (normal within about 30 degrees
  of the view axis, depth 0.3 m to 10 m), or one plane everywhere.
- The display timing is scaled down where the test allows, with fewer cycles
  per line and only a few blanking lines, while a band keeps more time than it
  needs (frame_late alone takes that margin away).
- The display timing generator runs on ``display_clk``, 6,734 ps unless the
  test or ``+display_period`` sets another period, with a start phase from the
  seed or ``+display_phase``. Tests give the line length in ``clk`` cycles and
  the generator rounds it to whole display cycles, so a line lasts the same
  time under any display clock. ``rst_n`` and ``display_rst_n`` are asserted
  together at the start, and a test can drive each alone.

Display events at the engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine sees ``display_vsync`` and ``display_line`` only through the
crossing. The specification's latency for an idle handshake is one
``display_clk`` cycle from the launch edge to the sampling edge, then more than
2 and at most 4 ``clk`` cycles. The testbench turns this into a window for each
display event: from the first ``clk`` edge more than 2 cycles after the
sampling edge to the last edge at most 4 cycles after it. The window is two or
three cycles wide, and the engine takes the event in one of its cycles.

- A band must not read records before the first cycle of its start line's
  window.
- A band done is late if the engine holds a line at or past the deadline line,
  or a later vsync. In the done cycle the testbench knows the newest event the
  engine must hold and the newest it may hold. Where the two give different
  late flags, either is accepted. Elsewhere the flag is exact.
- A test that waits for a vsync before it acts waits until the last cycle of
  the vsync's window has passed.

Tests that need the exact cycle of an event lock the display clock to ``clk``
(2,353 ps, edges on the ``clk`` edges). Every event then takes the same time
through the crossing, and its window is the fourth and fifth cycle after the
launch cycle.

The block is programmed through APB with the register header only. Every
configuration register is written, read back and compared, then ``COMMIT`` is
written and ``COMMIT_STATUS`` must read pending. ``ENABLE`` is set before the
first vsync, so that vsync applies the set and arms the frame.

Poses are sent one per band. The pose of band ``k`` goes out when band ``k-1``
issues its first plane-record read, which is well before band ``k`` may start
in every test here.

The AXI memory answers with random backpressure on every channel, a random
read latency per burst, and read data interleaved across IDs, except in the
throughput run.

Checks
------

Every band done is checked as it arrives:

- ``band_done_band`` follows the band order of the frame.
- The latched pose is the newest pose accepted before the latch. The latch lies
  between the cycle in which the band may start and its first plane-record read.
  A pose accepted inside that window makes the case ambiguous and fails the
  test, so a scheduling fault of the testbench cannot pass as a result.
- Every in-frame pixel of the band, both eyes, equals the model's
  ``render_band`` with that pose, the memory contents and the injected error
  responses. Pixels of a write burst that was answered with an error are
  skipped, because the memory keeps its old data.
- Every in-frame pixel of the band was written exactly once by the band's own
  write bursts. W beats are matched to their bursts in AW order, because a
  band can write while the same band of the frame before still awaits B.
- The status bits match the scenario: stale from the age of the latched pose
  against ``STALE_LIMIT`` (left out only when the limit falls inside the latch
  window), late from the engine's line and vsync count in the done cycle (see
  above), read error from the model, write error from the write responses of
  the band.

Every AXI transfer is checked as it happens:

- Each AW must be the next tile-row burst of the model's write order (band,
  eye, tile, row), with its address, length and ``AWID = 0``.
- Each W beat has every strobe set and lands inside an output frame.
- Each AR is a 64-byte aligned plane-record burst inside the active record
  arrays with ``ARID = MAX_READ_BURSTS``, or a line of either eye buffer
  inside its width and height with an ID below ``MAX_READ_BURSTS``.
- The memory itself checks the AXI protocol (stable payloads, burst type and
  size, 4 KB crossings, ``WLAST``) and refuses any access outside the
  registered regions.

At the end of a test, ``ENABLE`` is cleared and the engine must stay quiet. We
then read ``STATUS`` (idle), the eight counters, ``LAST_BAND``, both error logs
and ``IRQ_RAW``, and compare each with what the run produced.

Tests
-----

Each test runs on fixed seeds. ``make test`` runs the list in
``dv/tb/tests.mk``; an entry ``NAME@SEED@BUILD`` runs on one of the parameter
sets listed there.

==================  ==========================================================
test                coverage
==================  ==========================================================
frame_small         256x64 output (two bands), two frames, mild poses, random
                    planes and texture; seeds 1 to 3
frame_stale         as frame_small with no pose before band 0 (identity pose,
                    stale) and ``STALE_LIMIT`` of 100 cycles (every band stale)
frame_late          as frame_small with a band lead of 4 lines, so every band
                    retires past its deadline line
frame_1080_band     1920x1080 configuration, bands 0 and 1 of the frame, then
                    ``ENABLE`` cleared so the rest is never armed (not counted
                    as dropped)
split_16            render focal length twice the display's, so every tile
                    splits into 16x16 sub-tiles; the model must show them
split_8             render focal length four times the display's, so every tile
                    splits to 8x8; the model must show them
transparent         9 degrees of yaw over a small eye buffer, so whole tiles
                    map outside it; the model must show transparent and drawn
                    tiles in each band
w_crossing          display camera 1 m behind the render camera and a wall
                    0.1 m beside it, so w changes sign inside tiles; the model
                    must show cells with mixed corners
edge_1440           1440x56 output: 45 tiles per row, record rows padded to 48,
                    and a last band of 24 lines
read_error_line     SLVERR on a line of left tile 3 and DECERR on one beat of a
                    line of the band's last tile; poisoned pixels, band flags,
                    error log and counters, and an exact band 1; seeds 1 and 2
read_error_plane    SLVERR on the left eye's second record burst and DECERR on
                    one beat of the right eye's last, so eight tiles are
                    poisoned
write_error         SLVERR on two tile rows and DECERR on the band's last burst;
                    write-error flag, log and counter, and an exact band 1
late_b              8x288 output (nine bands, one tile per eye) free to start
                    at once, every B 1,000 cycles after its burst's last W
                    beat; then after ``rst_n`` seven back-to-back frames of
                    8x64 with B 1,500 to 3,000 cycles late, so band b of a
                    frame awaits B when band b of the next starts; the ninth
                    band must meet an earlier one awaiting B; also on w64
late_b_random       32x320 output, two frames of ten bands on one pose, random
                    backpressure and B up to 1,800 cycles late from the seed;
                    a band past the eighth must meet an earlier one awaiting
                    B; also on w64
frame_small@w64,    frame_small on ``AXI_DATA_WIDTH`` 64 and 256,
@w256, @r8, @r64,   ``MAX_READ_BURSTS`` 8 and 64, and ``TCACHE_KB`` 16 and 64
@c16, @c64
throughput          one two-eye 1920-wide band at the target conditions; fails
                    below 1.2 pixels per clock
throughput_range    the 24 corners of the target pose range on the top, middle
                    and bottom bands, four corners per entry; fails below 1.2
                    pixels per clock
accuracy            ramp scene over the target pose range, one pose per band;
                    the case folder goes to the SciPy comparison, which must
                    pass within 2 LSB
identity_copy       zero pose, intrinsics that cancel, random texels; every
                    pixel equals its source texel
==================  ==========================================================

Cover points
------------

The points in the first table are scene properties. Each is reached by a
scenario that the test checks with the model before the run, so a change of
stimulus that loses the point fails the test instead of passing quietly.

=========================================  =====================================
cover point                                test
=========================================  =====================================
32x32 descriptor, every tile fits          frame_small, throughput
16x16 sub-tiles                            split_16, w_crossing
8x8 sub-tiles                              split_8, w_crossing
transparent 32x32 tile                     transparent
cell with mixed front corners              w_crossing
pixel behind the render camera             w_crossing
partial band (height not a multiple of     edge_1440
32)
row of records with padding                edge_1440
output pitch and eye-buffer pitch with     every test (right eye)
padding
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
64 and 256-bit data, 8 and 64 bursts,      frame_small on the other builds
16 and 64 KB cache
=========================================  =====================================

RTL cover points
~~~~~~~~~~~~~~~~

The corners below happen inside the engine, where neither the ports nor the
model show them. Each is a ``cover property`` in a checker bound into the
module that holds its signals, and ``make coverage`` counts its hits:

- ``atw_tcache_cover_chk`` is bound into ``atw_tcache``,
- ``atw_fetch_cover_chk`` into ``atw_fetch``,
- ``atw_wr_cover_chk`` into ``atw_wr``,
- ``atw_setup_cover_chk`` into ``atw_setup_grid``,
- ``atw_control_cover_chk`` into ``atw_top``, from where it reaches the
  scheduler and the register block by hierarchical name.

Every point must be reached by the test list, and the coverage report takes
the names from this table.

======================================  ====================================  ==========================
cover point                             property                              reached by
======================================  ====================================  ==========================
every fill entry in use                 ``c_fill_entries_all_busy``           split_8, read_ids and
                                                                              most scene tests
MAX_READ_BURSTS read bursts             ``c_read_bursts_at_limit``            abort_32_in_flight,
outstanding                                                                   read_ids, throughput
request queue full                      ``c_request_queue_full``              params_throughput,
                                                                              throughput, edge_1440
pair split by span                      ``c_pair_split_by_span``              split_8, w_crossing
pair split by bank conflict             ``c_pair_split_by_bank``              split_8, throughput and
                                                                              most scene tests
lookup hitting a line whose fill is     ``c_hit_on_fill_in_flight``           every scene test
in flight (miss under miss)
read data of different IDs              ``c_read_data_interleaved``           every scene test with
interleaved beat by beat                                                      random backpressure
poisoned slot read by a pixel pair      ``c_poisoned_slot_read_by_pair``      read_error_line,
                                                                              read_error_shared_line,
                                                                              read_error_last_tile
invalidation at an eye boundary with    ``c_eye_clear_with_fills_in_flight``  every scene test
fills of the other eye in flight
pose accepted in the band's latch       ``c_pose_in_latch_cycle``             pose_in_latch_cycle,
cycle                                                                         commit_in_vsync_cycle
commit completing in the vsync cycle    ``c_commit_in_vsync_cycle``           commit_in_vsync_cycle
abort while 32 read bursts are in       ``c_abort_with_32_reads``             abort_32_in_flight
flight
both tile buffers full with W stalled   ``c_tile_buffers_full_w_stalled``     write_band_overlap,
                                                                              throughput, frame_small
                                                                              on w64
band's last B after the next band's     ``c_last_b_after_next_aw``            write_band_overlap
first AW
drawn 8x8 sub-tile                      ``c_sub_tile_8x8``                    split_8, w_crossing
w crossing zero inside a cell           ``c_w_crossing_in_cell``              w_crossing
======================================  ====================================  ==========================

The points are counted as follows:

- A fill is in flight from the miss that allocates its entry to its last beat
  at the cache. A hit counts as miss under miss only on the newest fill of
  its line slot.
- Reads are counted at the AXI ports, from the AR handshake to the last R
  beat, plane records included.
- A pair splits by span when its two lanes need lines beyond one 2x2 group,
  and by bank conflict when the lines fit but two texels meet in one data bank
  at different lines. Both lanes must sample.
- Read data interleaves when an R beat follows a beat of another ID whose
  burst is still open.
- The poisoned pair is a texel entry with both lanes valid and at least one
  lane poisoned, as it leaves the cache.
- The pose is a complete packet whose last beat is accepted in the latch
  cycle. The commit is a valid ``COMMIT`` that completes in the cycle in which
  the engine takes vsync. The abort counts in the cycle that completes the
  ``CTRL`` write with 32 or more reads in flight, which the 8-read build never
  has.
- The tile buffers are full when both hold a complete tile.
- The last B belongs to a band whose next burst on AW, already accepted, is
  of a later band.
- The 8x8 sub-tile is a descriptor that is not transparent, and the cell is
  in the frame with corners of both signs of w.

Only ``c_last_b_after_next_aw`` needs a test of its own, because the other
tests in this table space their bands by their display lines.
``write_band_overlap`` runs four bands of 256x128 output on lines of 100
cycles, so each band starts as soon as setup takes it, with ``WREADY`` low 75%
of the time and every band on one pose sent before the first latch window.
Besides the model check of every band, it requires that each band starts
before the band ahead is done and counts, at the ports, the band boundaries
where the last B comes after the next band's first AW. It fails if there are
none. Seeds 1 to 3 gave 3 of 3.

Throughput
----------

The throughput test runs one full two-eye band of 1920 pixels (rows 512 to 543
of a 1080-line display, so the band sees the middle of the view) on the default
build. The pose has 10 degrees of yaw and pitch, 5 degrees of roll and 20 mm
of translation, every tile has its own plane between 0.3 m and 10 m, the read
latency is 160 cycles, ``WREADY`` is low half the time at random, and every
other channel is always ready.

The latch is not visible at the ports, so we take the band's first
plane-record read as its start. This understates the engine by the few cycles
between the latch and that read.

========================  =====================================
measure                   result
========================  =====================================
pixels                    122,880
cycles, start to done     74,067
pixels per clock          1.66 (target 1.2)
========================  =====================================

The target applies to the default build only. The same run on the other
parameter sets gives the figures below, each set differing from the default in
one parameter. At 64-bit data the write channel bounds a band near 1.0 pixel
per clock at 50% ``WREADY``, and 8 read bursts cannot cover 160 cycles of read
latency.

=====================  ================
build                  pixels per clock
=====================  ================
AXI_DATA_WIDTH 64      0.99
AXI_DATA_WIDTH 256     1.68
MAX_READ_BURSTS 8      0.68
MAX_READ_BURSTS 64     1.69
TCACHE_KB 16           1.66
TCACHE_KB 64           1.66
=====================  ================

Throughput over the pose range
------------------------------

The ``throughput_range`` tests repeat the throughput measurement at the eight
corners of the target pose range (yaw and pitch of plus or minus 10 degrees,
roll of plus or minus 5 degrees) on three bands of a 1080-line display. These
are band 0 (rows 0 to 31), band 16 (rows 512 to 543) and band 32 (rows 1024 to
1055). Band 32 is the last full band, because band 33 holds 24 lines. Each
entry runs one band at the four corners of one sign of yaw, so the 24 cases
are split over six entries that run in parallel. Every pixel is checked against
the model, each case prints its figure with the descriptors, line fills and
port activity of its band, and each entry fails when its lowest figure is below
1.2 pixels per clock.

Read latency, ``WREADY`` and plane records are as in the throughput test. The
other settings differ:

- The translation is 20 mm along ``-R e_z``, which moves the display camera
  straight back. A plane point ``X`` of the render camera lies at ``R X - t``
  in the display camera. For a plane facing the render camera at distance
  ``D``, the render area under one display pixel therefore scales by
  ``((D - (R e_z) . t) / D)^2``, which grows fastest in that direction. The
  plane normals of the scene lean about the render axis both ways, so the band
  as a whole follows it. Roll does not change ``R e_z``.
- The eye buffer is 2048 by 2048, the largest that validation allows, so the
  band stays inside the rendered view vertically at every corner. With 1280
  lines the top band at a pitch of -10 degrees maps outside the buffer and
  measures nothing but transparent tiles.
- Frames are 28 lines of 4,198 cycles with one band each, to keep the idle
  time short. Every corner starts from an idle engine, and the test fails if a
  band starts before the one before it is done, or if most of a band's
  descriptors are transparent.

=====================================  ======  ======  ======
yaw, pitch, roll (t in mm)             top     middle  bottom
=====================================  ======  ======  ======
+10, +10, +5 (-3.4, +3.5, -19.4)       1.73    1.66    1.51
+10, +10, -5 (-3.4, +3.5, -19.4)       1.64    1.66    1.54
+10, -10, +5 (-3.4, -3.5, -19.4)       1.51    1.66    1.65
+10, -10, -5 (-3.4, -3.5, -19.4)       1.49    1.64    1.74
-10, +10, +5 (+3.4, +3.5, -19.4)       1.65    1.66    1.53
-10, +10, -5 (+3.4, +3.5, -19.4)       1.74    1.64    1.49
-10, -10, +5 (+3.4, -3.5, -19.4)       1.49    1.65    1.73
-10, -10, -5 (+3.4, -3.5, -19.4)       1.52    1.65    1.65
=====================================  ======  ======  ======

The lowest figure is 1.489 pixels per clock, on the top band at yaw +10, pitch
-10 and roll -5. The slow cases are the edge bands that look further off axis,
where a band fetches up to 10,600 lines against about 7,800 in the middle band.
In those bands at most 2% of the cycles have 32 reads in flight, and the
write channel has no beat to offer in about a quarter of the cycles, so the
misses are not limited by the read bursts outstanding.

Accuracy
--------

The accuracy test renders four bands of a 512x128 output from ramp eye buffers,
each band at one corner of the target pose range, and compares both eyes
against a double-precision homography sampled by SciPy at order 1. Pixels whose
exact coordinate lies within 1/32 texel of the eye-buffer edge, or whose ``w``
is within the bound of zero, are left out and counted, as the specification
allows.

========================  =====================================
measure                   result
========================  =====================================
pixels compared           130,984
pixels left out           88 (eye-buffer edge), 0 (w near 0)
largest difference        1 LSB in R, G and B, 0 in A
========================  =====================================

Identity copy
-------------

With a zero pose and display and render intrinsics that cancel, the
specification's projection lands on integer coordinates, so the block must
copy the eye buffer texel for texel. The ``identity_copy`` test checks this
over a 1920x1080 eye buffer of random texture.

- Both eyes use a focal length of 1024 pixels, so ``1/f`` is exact in B. Before
  the run the test multiplies the raw A and B words and requires an exact row
  shift.
- The output is 1920x64. The left eye shows source rows 0 to 63 and the right
  eye rows 1016 to 1079 through a render principal point 1016 rows lower, so
  source coordinates reach 1919 in x and 1079 in y, where the error of the
  reciprocal counts most.
- Every channel has neighbouring texels 255 LSB apart in the rows shown, so a
  coordinate 1/256 texel off changes the output.
- Plane records are random. They have no effect with zero translation.

Every output pixel is compared with its source texel taken from the image, and
with the model. The model is also compared with the source before the run.

========================  =====================================
measure                   result
========================  =====================================
pixels compared           245,760 (two eyes, two bands)
pixels differing          0
========================  =====================================

Late latch, commit and band scheduling
--------------------------------------

These tests drive the block through its ports only and take every expected
value from the Itaipu-ATW specification and the C++ model. They share a frame
watch in the testbench that loads one or more configurations into the AXI
memory, each with its own eye buffers, plane records and output images, and
follows every band from its first plane-record read to its done.

What the ports show
~~~~~~~~~~~~~~~~~~~

- The pose a band used. When a band retires, we render it in the model with
  every configuration whose record array it read and with every pose sent so
  far (newest first), the identity pose and the poses of malformed packets.
  Both eyes must match every pixel with the same pose and configuration. The
  poses of a test differ by at least half a degree of yaw or pitch, so no two
  of them give the same image.
- The configuration a band ran under, from the same match. Configurations
  differ in their intrinsics and, except where a test needs shared buffers,
  in their addresses.
- The latch cycle itself is internal. For a band whose start line is reached
  while atw_setup is empty, the start rule fixes it: it is the cycle in which
  the crossing delivers the start line (the cycle after the vsync's for start
  line 0), one cycle of the line's window. In these tests the band's first
  plane-record read follows the first cycle of the window by 6 or 7 cycles,
  and we use the read as the start of a band wherever the latch cannot be
  fixed.
- The due set and its copy into the active set are internal. We see them
  through ``STATUS.SET_DUE``, ``COMMIT_STATUS`` and the first plane-record
  read of the new frame.
- The stale flag is seen in ``band_done_status``. The age counter is not, so
  the ages of these tests stay at least 100 cycles from ``STALE_LIMIT``.
- The cycle in which a ``COMMIT`` access completes is the cycle in which
  ``PREADY`` is sampled high, so a test that places that cycle first measures
  the wait states of a valid commit.

Every band is also checked for the late flag against its own frame's epoch
and deadline line, for error flags (none are injected here), for each
in-frame pixel written exactly once, and for write bursts in the model's
order (band, eye, tile, row).

Tests
~~~~~

Sections are those of the Itaipu-ATW specification, or of the Itaipu-ATW
interface where the entry says interface.

========================  ==============================================  ========================================
test                      coverage                                        specification section
========================  ==============================================  ========================================
pose_framing              one-beat and three-beat packets after a good    Pose stream
                          one and right before one; dropped and counted
                          (``POSES_DROPPED``, ``POSE_ERROR``), the band
                          uses the last good pose, the next good packet
                          is taken, ``LAST_TIMESTAMP`` after every latch
pose_in_latch_cycle       display clock locked to ``clk``; last beat of   Band scheduling and the late latch;
                          a new pose accepted from 3 cycles before band   interface, Meeting requests
                          0's window to 3 cycles after it, one frame per
                          offset; there is one latch cycle, inside the
                          window and the same in every frame, the band
                          uses the new pose only when it was accepted
                          before it, and band 1 always uses it
pose_freshness            a pose accepted 300 cycles before each band's   Band scheduling and the late latch
                          setup, behind an older one; every band must
                          use it
pose_between_eyes         new poses every 250 cycles while a 256-pixel    Band scheduling and the late latch
                          band runs, many between the eyes; both eyes
                          use the band's pose and the next band the
                          newest
stale_limit               no pose since reset (identity, stale), ages of  Pose stream
                          500, 1900 and 2100 cycles and a frame against
                          a limit of 2000; ``BANDS_STALE`` and ``STALE``
band_lead_32              ``ACTIVE_START`` 100, ``BAND_LEAD`` 32: no      Band scheduling and the late latch;
                          band reads records before the window of line    Write path and retirement
                          ``68 + 32 b``, each starts within 64 cycles of
                          the window's last cycle, left eye
                          records and output tiles before the right
                          eye's
timing_1080p              1125 lines, ``ACTIVE_START`` 41, ``BAND_LEAD``  Band scheduling and the late latch
                          32, 256 pixels wide with 560 cycles per line
                          (4198 scaled by 256/1920), target memory
                          behaviour; band 0 not late
commit_rules              34 sets, each breaking one part of one rule     Configuration and commit; interface,
                          (rules 1 to 3, rules 4 to 9 for each eye):      Validation rules
                          ``COMMIT_STATUS`` rule and eye from the model,
                          ``COMMIT_REJECTED``, at most 8 wait states;
                          the next frame keeps the old set, and a valid
                          set committed before a rejected one applies
commit_status_newest      ``COMMIT_STATUS`` after a valid commit and a    interface, Control and status
                          later rejected one, once the valid set is
                          active
commit_shadow_any_time    shadow writes while a band runs and no commit;  Configuration and commit
                          two commits before one vsync, the second
                          applies
commit_in_vsync_cycle     display clock locked to ``clk``; a pose         Configuration and commit; interface,
                          accepted in the first cycle of band 1's window  Meeting requests
                          in frame 1 shows which window cycle the
                          crossing takes; ``COMMIT`` completing in the
                          vsync cycle so found applies one vsync later,
                          completing the cycle before applies at that
                          vsync
rearm_64                  display clock locked to ``clk``, so vsync and   Configuration and commit
                          lines cross in the same time; five
                          back-to-back frames with changes of
                          resolution, intrinsics and buffer addresses;
                          every band of every frame retires and matches
                          its frame's set, no drop; re-arm time after
                          each change
overrun                   band 1 of four in flight at vsync with a        Configuration and commit; Band
                          pending set: bands 2 and 3 dropped              scheduling and the late latch
                          (``BANDS_DROPPED``, ``OVERRUN``), ``SET_DUE``
                          while band 1 runs, band 1 late, the new frame
                          starts only after band 1's done
commit_delayed_switch     as overrun, with a second set committed while   Configuration and commit
                          the first is due: frame 2 runs the first,
                          frame 3 the second
enable_after_abort        abort during band 1 of four, commit and         Abort and soft reset; Configuration and
                          ``ENABLE`` before band 2's start line: no band  commit
                          starts before the next vsync, the aborted band
                          never reports done, the next frame runs the
                          new set with the identity pose (stale),
                          nothing counted as dropped
========================  ==============================================  ========================================

Results
~~~~~~~

=====================================  =========================================
measure                                result
=====================================  =========================================
pose switch in the latch-cycle sweep   exactly at the latch cycle (accepted one
                                       cycle before it is used, in it is not),
                                       which is the first cycle of the window
pose accepted 300 cycles before setup  used by every band (target met)
re-arm after a committed change        2 cycles (limit 64), for each of the
                                       three changes
first record read after the start      6 or 7 cycles after the first cycle of
line                                   the window
band 0 under 1080p timing              done at line 28 against a deadline at
                                       line 41
=====================================  =========================================

``commit_status_newest`` fails: once the valid set becomes active,
``COMMIT_STATUS`` reads applied, although the newest commit was rejected.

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

==========================  ====================================================  ==========================
test                        coverage                                              specification section
==========================  ====================================================  ==========================
read_error_last_tile        a left-eye line that only the band's last tile        Errors, abort and soft
                            reads fails (SLVERR on seed 1, DECERR on the          reset; Commit and read
                            last beat on seed 2); poisoned pixels, band
                            flag, error log and counter; band 1 and the
                            right eye exact
read_error_shared_line      2.5 times magnified view, so the failing line of      Commit and read; Fill
                            each eye feeds dozens of pixels (DR2); every          protocol rules
                            reader poisoned, and exactly one AR for the line
                            per eye and band that reads it, checked where no
                            two lines of an eye and band share a slot
error_isolation             four bands; record bursts fail in band 1 (both        Errors, abort and soft
                            eyes) and write rows in band 2 (both eyes);           reset; interface
                            only those bands flagged, the logs hold the           Registers
                            first failure's address and band, the counters
                            count bursts, and each log clears alone
abort_32_in_flight          abort with 32 fills outstanding and write bursts      Abort and soft reset
                            open; drain checks, ``ABORT_DONE`` in STATUS and
                            IRQ_RAW, ``ENABLE`` cleared, no band done for the
                            cut band; then a commit, ``ENABLE`` and a frame
                            with no pose (the abort forgets it)
soft_reset_traffic          soft reset in mid-band after a frame with a read      Abort and soft reset;
                            and a write error; drain checks, cleared              Configuration and commit
                            registers, kept configuration and IRQ_ENABLE; a
                            pose beat waits through the flush and the next
                            frame uses it without a new commit (DR9)
rst_n_traffic               ``rst_n`` in mid-traffic with the memory reset        Clock and reset
                            beside it, then ``rst_n`` after a drained abort;
                            reset values, quiet ports, full configuration
                            and a frame after each
first_cycle_after_reset     APB read and pose beat presented in the first         Clock and reset; Pose
                            cycle after ``rst_n`` and after the flush of a        stream
                            soft reset and of an abort; the read completes
                            without wait states, the beat is accepted at
                            once, and the next frame uses the packet
read_ids                    record reads use ``ARID = MAX_READ_BURSTS``,          Fetch; interface AXI4
                            fills use every index below it, at most               master
                            ``MAX_READ_BURSTS`` reads in flight; on the
                            default build, r8, r24 and r64
params_throughput           one two-eye 1920-wide band at the target              Budgets
                            conditions on every build; fails below 1.2
                            pixels per clock on the default build only
==========================  ====================================================  ==========================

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

========================  ================  =====================================
build                     pixels per clock  bound named by the specification
========================  ================  =====================================
default                   1.66              1.2 target
AXI_DATA_WIDTH 64         0.99              write channel about 1.0 at 50% WREADY
AXI_DATA_WIDTH 256        1.68              none
MAX_READ_BURSTS 8         0.68              latency not hidden below about 13
MAX_READ_BURSTS 24        1.54              none
MAX_READ_BURSTS 64        1.69              none
TCACHE_KB 16              1.66              none
TCACHE_KB 64              1.66              none
========================  ================  =====================================

At this pose every tile fits even the 16 KB window, so the three cache sizes
fetch the same 7,592 lines and take the same number of cycles.

Register periphery tests
------------------------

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
~~~~~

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
~~~~~~~~~

- Stale bands come from running with no pose since ``rst_n``.
- Late bands come from a ``BAND_LEAD`` of 2 lines, which leaves a band 400
  cycles against at least 2,048 cycles of filtering.
- Dropped bands come from frames shorter than the start line of band 1 or 2.
- Read errors are SLVERR or DECERR on plane-record bursts, and write errors on
  output rows, so their count per band is known.
- ``SET_DUE`` is seen with 12-line frames, in which band 0 is still in flight
  at the next vsync.

Limits
~~~~~~

- Counter saturation at all ones is not reached in a short run.
- The cycle in which a counter counts is not visible at the ports. The
  counter sweep therefore shows only that the outcomes are legal and ordered.
  In the default build, ``POSES_DROPPED`` changes outcome at the same offset
  as the ``POSE_ERROR`` raw bit.
- The tests assume that ``SRC_PITCH``, ``OUT_PITCH``, the address words and
  ``STALE_LIMIT`` hold all 32 bits, because the document gives no narrower
  field.

Display timing crossing
-----------------------

The unit testbench drives a display timing generator (lines of N display
cycles, a vsync every M lines) on a clock unrelated to ``clk``, with a
random start phase and edge jitter, and checks on the engine side that:

- every ``line_number`` is a line the display side produced, in order, so no
  value is a mix of two lines,
- no line is skipped unless a newer one replaced it behind a busy handshake
  or a reset,
- every vsync gives exactly one ``line_vsync``, with ``line_number`` 0 where
  lines are longer than a handshake,
- the latency stays within the bounds above,
- after each reset alone (several per run, at random points) there is no
  false vsync and every later event is delivered within the bound.

The bound checker asserts the handshake order in both domains, that the
holding register does not change in the clk cycle before or after a capture
(the limit that the crossing's ``set_max_delay`` gives on silicon), and the minimum
reset length.

Results with seed 1 (clk 2,353 ps, latency in clk cycles from the sampling
edge, ten resets of each domain alone in the ``locked`` run and six in the
others):

=======  ============  =============  =======  ==================  ===========
run      display_clk   line x frame   events   idle latency        worst
=======  ============  =============  =======  ==================  ===========
slower   3,001 ps      24 x 1,125     6,750    1.98 to 3.03        12.0
pixel    6,734 ps      16 x 1,125     5,622    1.99 to 3.02        11.3
faster   1,201 ps      64 x 1,125     6,751    1.98 to 3.03        10.0
locked   2,353 ps      32 x 600       3,599    3.00                12.0
burst    1,009 ps      3 x 700        5,540    (lines replaced)    3.9
=======  ============  =============  =======  ==================  ===========

Values just under 2 come from the edge jitter of the testbench. The
simulation has no metastability, so the idle latency stays below 3 clk
cycles plus jitter.

Display crossing at the top level
---------------------------------

These tests run the whole block with ``display_clk`` unrelated to ``clk`` and
check the crossing through what the engine does with the lines it receives.
Every band is checked against the model as in the scene tests above, and each
band's first plane-record read must fall between the first cycle of its start
line's window and 64 cycles after the last.

==========================  ====================================================  ==========================
test                        coverage                                              specification section
==========================  ====================================================  ==========================
display_unrelated_clocks    128x128 output (four bands), two frames with a        Display timing crossing
                            6,734 ps display clock, then two with 1,901 ps
                            (slower and faster than ``clk``), switched once
                            frame 2's last band is done, with start phases
                            from the seed;
                            seeds 1 and 2
display_reset_alone         ``display_rst_n`` alone for 20 display cycles         Display timing crossing,
                            around the launch of band 2's start line: band 2      Resets; Clock and reset
                            starts after the reset and within the bound behind
                            a busy handshake (12 ``clk`` plus 10 display
                            cycles) plus 64 cycles, no band is dropped or
                            started again, and the next vsync arms frame 2;
                            then ``rst_n`` alone half a frame before a vsync
                            with the lines running, a new commit, and the
                            first vsync after the reset arms a frame whose
                            bands all retire; seeds 1 and 2
display_line_511_512        ``ACTIVE_START`` 36, ``BAND_LEAD`` 32, 32x576         Display timing crossing
                            output (18 bands): band 16 must not read records
                            before the window of line 516, so a line number
                            read as a mix of 511 and 512 would fail it
==========================  ====================================================  ==========================

The tests that waited for a fixed cycle of the display timing now take the
engine's view from the windows above. Those that need one exact cycle
(``pose_in_latch_cycle``, ``commit_in_vsync_cycle`` and ``rearm_64``) run with
the display clock locked to ``clk``. Every other top-level test runs with the
6,734 ps display clock.

Results with seeds 1 and 2, as cycles from the first cycle of the start line's
window to the band's first plane-record read (the window was two cycles wide
in every case):

==========================================  ===============================
measure                                     result
==========================================  ===============================
display_unrelated_clocks, 32 band starts    6 to 8 cycles
display_line_511_512, 18 band starts        6 to 9 cycles (band 16 read
                                            its first record 600 cycles
                                            after line 512 arrived)
band 2 after ``display_rst_n``              34 and 35 cycles (12 and 13
                                            cycles after the reset ended)
first frame after ``rst_n`` alone           6 to 12 cycles
locked clocks, crossing latency             the first cycle of the window,
                                            in ``pose_in_latch_cycle`` and
                                            ``commit_in_vsync_cycle``
==========================================  ===============================
