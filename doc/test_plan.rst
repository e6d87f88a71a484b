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
- Every in-frame pixel of the band was written exactly once since the band
  before it retired.
- The status bits match the scenario: stale from the age of the latched pose
  against ``STALE_LIMIT`` (left out only when the limit falls inside the latch
  window), late from ``display_line`` and the vsync count in the done cycle,
  read error from the model, write error from the write responses of the band.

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
frame_small@w64,    frame_small on ``AXI_DATA_WIDTH`` 64 and 256,
@w256, @r8, @r64,   ``MAX_READ_BURSTS`` 8 and 64, and ``TCACHE_KB`` 16 and 64
@c16, @c64
throughput          one two-eye 1920-wide band at the target conditions; fails
                    below 1.2 pixels per clock
accuracy            ramp scene over the target pose range, one pose per band;
                    the case folder goes to the SciPy comparison, which must
                    pass within 2 LSB
==================  ==========================================================

Cover points
------------

Each cover point is reached by a scenario that the test checks with the model
before the run, so a change of stimulus that loses the point fails the test
instead of passing quietly.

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
