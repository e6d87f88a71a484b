Lens corrector specification
============================

The lens corrector sits in the scanout path of one panel. It reads one eye's
display-space frame from memory, in the pitch-linear RGBA8 layout that the
engine writes, and resamples R, G and B each through its own source
coordinate, taken from a distortion mesh. The result cancels the lens's
geometric distortion and its lateral chromatic aberration. Pixels leave in
raster order as an AXI4-Stream on the panel's clock. The block is usable
alone: it shares the engine's house style and primitives (FIFO, skid buffer,
RAM wrappers, synchronizer) but not its top level, and it builds, tests and
synthesizes from its own file lists.

What is seen at the ports and registers is specified in the lens corrector
interface. This document fixes the behaviour and the arithmetic, so that a
model written from it matches the RTL on every pixel.

Clocks and resets
-----------------

- ``clk`` (425 MHz, 2,353 ps) runs APB, the AXI read master, the scan, the
  mesh, the cache and the filter.
- ``display_clk`` is the panel's pixel clock, up to 250 MHz and unrelated to
  ``clk``. At 1920x1080 and 90 Hz with 2200 x 1125 total it is 222.75 MHz.
  It clocks ``display_vsync`` and the video stream.

Two things cross between the clocks. ``display_vsync`` enters ``clk``
through a toggle crossing, and pixels leave through an asynchronous FIFO of
64 entries with Gray-coded pointers. Every synchronizer is an ``atw_sync``
chain of two flops. A vsync taken at a display edge raises the one-cycle
vsync pulse on the clk side at the third clk edge after it.

``rst_n`` and ``display_rst_n`` are synchronous and active low. Either can
be asserted alone in traffic, for any number of cycles, one included, and
both are asserted at power-up, in either order.

Each reset reaches the other clock through ``atw_ldc_reset_bridge`` as a
request, which the other side answers with an acknowledge, each through its
own synchronizer. The side whose reset is asserted holds its ends of the
output FIFO and of the vsync crossing in reset until its request has been
acknowledged, its reset has ended and the acknowledge has fallen again. The
other side holds its ends in reset for as long as it sees the request. Both
ends of every crossing are therefore in reset together after any reset, and
neither leaves reset before both sides have seen it and both resets are
released.

An acknowledge counts only for the request it answers, whatever the power-up
state and the clock ratio. Its synchronizer is cleared at the edge where the
request rises and while the request is up in reset. A request synchronizer
is cleared at every edge of the receiving side with that side's reset low.
The receiving side sends two flags back, each through its own synchronizer:
whether it cleared the chain at its last edge, and whether it did so at any
of its last two edges. A side whose request has fallen takes a low
acknowledge as gone when neither clear is seen with it, or when a clear at
the last edge is seen in a sample that its synchronizer took after the
request fell, because the chain then holds nothing sent before the fall.
The second case ends a return while the other side is held in reset, so
with both resets low every register of the bridge reaches one state from
any power-up state, within a few cycles of each clock. A reset that comes
while the acknowledge of an earlier request is still high starts a new
handshake as soon as it is gone.

An end in reset takes no transfer and holds its synchronizers cleared, but
it keeps what it sends across (its Gray pointer, and on the display side the
vsync toggle) until the far end is in reset too. The jump to zero is not a
Gray step, and a far end that still samples could see part of it or take
the toggle's fall for a vsync. The side whose reset is asserted clears them
once its request is acknowledged, and the other side as soon as it sees the
request. Every end therefore leaves reset with its pointer at zero, the
display end with its toggle at zero too, and the far end never samples the
jump.

For a reset asserted while both sides are out of reset and no handshake is
under way, the handshake takes the steps below. "Own" edges belong to the
clock of the asserted reset and "other" edges to the other clock. The n-th
edge after an edge counts only later edges, since an edge of one clock that
falls at the same time as an edge of the other samples the value from before
it.

====  ==========================================  ==============================
step  edge                                        event
====  ==========================================  ==============================
A     first own edge with the reset low           own ends in reset with their
                                                  pointer and toggle kept,
                                                  request rises
B     second other edge after A                   request seen, other ends in
                                                  reset from the next other
                                                  edge, which clears their
                                                  pointer and toggle
C     second own edge after B, or the second      acknowledge seen, own pointer
      own edge with the reset high if that is     and toggle cleared at the
      later                                       next own edge
D     own edge after C                            request falls
E     second other edge after D                   request gone, other ends out
                                                  of reset from the next other
                                                  edge
F     second own edge after E                     acknowledge gone
G     second own edge after F                     own ends out of reset from
                                                  this edge
====  ==========================================  ==============================

For a one-cycle reset C is always the second own edge after B, because that
edge is never earlier than the second own edge with the reset high.

Only the ends of the output FIFO and of the vsync crossing follow these
steps, each on its own side. The stream's output register (``TVALID`` and
its payload) and the discard to start of frame follow ``display_rst_n``
alone, and the registers, the sequencer and the other units follow
``rst_n`` alone. The ports behave as follows around each reset:

==================  =========================================================
``rst_n``           own clock ``clk``, other clock ``display_clk``
==================  =========================================================
``PREADY``          low at every clk edge with ``rst_n`` low. An access set
                    up in the first cycle with ``rst_n`` high completes in
                    its first access cycle.
``ARVALID``         low at every clk edge with ``rst_n`` low, and no AR is
                    sent until a frame starts under a set committed after
                    the reset.
``RREADY``          low at every clk edge with ``rst_n`` low and at the
                    first edge with it high.
``TVALID``          beats that were in the FIFO at A may still be loaded, in
                    order, at display edges up to and including B. No beat
                    is loaded after B until a frame that starts after the
                    reset presents its first pixel. A beat shown at B+1
                    stays high with its payload until ``TREADY`` takes it,
                    because the consumer is not in reset.
``display_vsync``   lost at every display edge from A up to and including E,
                    and so is an earlier vsync whose pulse the clk side has
                    not raised before A. Taken from E+1. Its pulse comes at
                    the third clk edge after it, but not before the second
                    clk edge after G.
==================  =========================================================

==================  =========================================================
``display_rst_n``   own clock ``display_clk``, other clock ``clk``
==================  =========================================================
``TVALID``          low at every display edge with ``display_rst_n`` low,
                    whatever ``TREADY`` does, since the consumer is reset
                    with it. It stays low until a frame that starts after the
                    reset presents its first pixel, which is loaded at the
                    third display edge after G at the earliest, so it can be
                    taken at the fourth.
``display_vsync``   ignored at every display edge from A up to and including
                    the one before G, and taken from G. A vsync taken before
                    A is passed on if the clk side raises its pulse at B or
                    earlier, and is lost otherwise.
APB and AXI         not held. Reads in flight complete and are drained.
==================  =========================================================

- ``display_rst_n`` alone cuts the frame in flight on the clk side, as a late
  vsync does. The clk end of the crossings is in reset from B+1 to E. A
  running frame is cut and drained then, what the FIFO holds is dropped,
  and no frame starts. A vsync whose pulse reaches the clk side at B or
  earlier still applies its set, but its frame is cut with the one in
  flight and does not start later. No frame starts before the first vsync
  taken from G, and the stream resumes with that frame.
- ``rst_n`` alone resets the whole clk side, configuration sets included.
  The stream completes the beat it shows at B+1 and then stays idle until a
  frame starts after the reset. Data of a read outstanding at ``rst_n``
  would reach a master that no longer expects it, so ``rst_n`` is asserted
  in traffic only together with the reset of the memory, or after an abort.
- A reset asserted while a handshake is under way lengthens it or adds
  another one. The steps above then give no exact edges, but both ends of
  every crossing are still in reset together, a pointer or toggle is cleared
  only while the far end is in reset, and no port takes a transfer while the
  logic behind it is in reset.

Units and data flow
-------------------

=================  =========================================================
unit               job
=================  =========================================================
atw_ldc_regs       APB4 slave, shadow, pending, due and active sets,
                   validation, commit at vsync, status, error logs,
                   counters, interrupts
atw_ldc_frame      configuration switch, frame start, raster scan, late-frame
                   cut, abort and soft-reset drain
atw_ldc_mesh       mesh-row requests, three-row mesh ring, bilinear mesh
                   interpolation, the three channel coordinates, mesh poison
atw_ldc_cache      line directory with three lookups per clock, miss
                   allocation, request queue, fill buffer, in-order fill
                   commit, three channel planes of four banks, poison, split
                   entries
atw_ldc_fetch      AXI4 read master for mesh bursts and line fills
atw_ldc_filter     three single-channel bilinear blends, split entries
                   joined, error colour
atw_ldc_out        asynchronous output FIFO, video stream master, discard to
                   start of frame at ``display_vsync``
=================  =========================================================

The vsync crossing (``atw_ldc_vsync_sync``) and the reset crossing
(``atw_ldc_reset_bridge``) are small modules of their own in the top level.

Work flows in one order. The frame sequencer scans output pixels in raster
order, at most one per clock, and every unit keeps that order. The only
reordering is AXI read data across IDs, which the fill buffer absorbs. Units
talk through valid/ready handshakes in which valid never depends on ready.
Because a frame never overlaps the next (a cut frame drains first), pixels
carry no frame number.

Configuration and commit
------------------------

The register unit holds four copies of the configuration:

- the shadow set, written by software at any time;
- the pending set, a valid commit waiting for vsync;
- the due set, taken from the pending set at vsync and waiting for the
  frame in flight to end;
- the active set, which drives the units.

A write to ``COMMIT`` validates the shadow set against the interface's rules
in order, holding the APB access until the result is known. A valid set is
copied into the pending set, replacing any earlier one. An invalid set is
rejected whole, with the number of the first failing rule, and the pending,
due and active sets are untouched.

In the cycle the synchronized vsync arrives, a pending set moves to the due
set. A commit whose access completes in that cycle or later goes to the
pending set and waits for the following vsync. The due set becomes active
when the previous frame has ended, which is at once in normal operation and
after the drain of a cut frame otherwise. The new frame starts under it.
Every frame therefore runs under exactly one configuration. The sets
survive a soft reset, and ``rst_n`` clears them. No frame starts before a
set has been applied after ``rst_n``.

Frame sequencing
----------------

A frame starts three cycles after the synchronized vsync, once any due set
has become active, when ``CTRL.ENABLE`` is set, a set has been applied since
``rst_n`` and the clk end of the crossings is out of reset and has not been
reset since that vsync. The display end may still be in reset (after
``display_rst_n``, up to G of its handshake). The frame then fills the
output FIFO, and its pixels leave once the display end is out of reset. The
sequencer clears the cache directory (the source
buffer may change between frames) and signals the start to the mesh unit,
which fetches mesh rows 0 and 1, and then scans the output pixels in raster
order. Each scanned pixel carries start of frame
on ``(0, 0)``, end of line on ``x = W - 1`` and end of frame on the last
pixel. The scan is held by back-pressure from the pipeline and the output
FIFO, so in normal operation the block runs a few hundred pixels ahead of
the panel and the frame ends in the vertical front porch. The frame is done
when its last pixel has been written into the output FIFO (FRAME_DONE).

Late frame
~~~~~~~~~~

If vsync arrives while a frame is in flight, that frame is cut. The scan
stops, the pipeline drains (below), FRAMES_LATE counts it, LATE_FRAME is
raised and LAST_FRAME shows LATE. The next frame starts when the drain ends,
after the configuration switch.

On the display side every ``display_vsync`` taken with ``display_rst_n``
high makes ``atw_ldc_out`` discard FIFO entries until it reaches one with
start of frame, which it presents.
A beat already presented on ``TVALID`` completes first, as the stream's
rules require. The stream therefore carries whole frames, or frames cut
short, each beginning with ``TUSER``. In normal operation the FIFO is empty
at vsync and nothing is discarded.

The drain
~~~~~~~~~

A cut frame, an abort and a soft reset all drain the pipeline the same
way, so that the next frame starts from empty queues:

- the scan stops;
- the mesh unit stops requesting mesh rows, drops scanned pixels and counts
  its outstanding bursts home;
- fetch cancels every line fill it has not yet put on AR, and reports each
  as done;
- R data of outstanding reads is accepted and dropped, and each fill entry
  is freed by its fill done, which comes at or after its last beat or at
  its cancel (an entry whose done came before the drain is freed when the
  drain starts);
- the request queue pops its entries without waiting for fills or
  committing them;
- the filter drops what it holds, and the output unit drops every pixel it
  takes.

The drain ends when the mesh, cache, fetch and filter units report
themselves idle at once, which includes no read outstanding on AXI and an
empty queue and fill buffer. It does not wait for the output unit, which
writes each pixel into the FIFO, or drops it under flush, in the cycle it
takes it, so it holds nothing on the clk side. Pixels already in the output
FIFO stay there until the display side discards them at the next vsync.

Abort and soft reset
~~~~~~~~~~~~~~~~~~~~

- Abort (``CTRL.ABORT``): the drain, then ENABLE clears, ``ABORT_DONE``
  rises and STATE returns to idle. The rest of the frame is never sent.
- Soft reset (``CTRL.SOFT_RESET``): the drain, then one cycle of reset for
  the mesh, cache, fetch and filter units. The register unit clears ENABLE,
  the counters, the error logs, LAST_FRAME and IRQ_RAW, and raises
  SOFT_RESET_DONE. The configuration sets, IRQ_ENABLE and the APB interface
  are kept. The output FIFO's pointers are left alone, and the display
  side's discard to start of frame clears stale pixels. The bit
  self-clears.
- A vsync during either drain is taken when the drain ends: its due set
  becomes active, and no frame starts because ENABLE is then 0.

Mesh and coordinates
--------------------

The mesh maps every ``S``-th output pixel, ``S`` being the grid spacing of
16, 32 or 64 (``S = 2^s``). For an output of ``W x H`` pixels it holds
``NX = ceil(W / S) + 1`` points per row and ``NY = ceil(H / S) + 1`` rows,
so the last row and column lie on or beyond the output's edge. Each point
holds the G source coordinate ``(GX, GY)`` and the offsets of R and B from
it, all in units of 1/256 texel.

Interpolation
~~~~~~~~~~~~~

For output pixel ``(X, Y)`` the cell is ``i = X >> s``, ``j = Y >> s`` and
the position in it ``fx = X & (S - 1)``, ``fy = Y & (S - 1)``. Each of the
six fields ``F`` (GX, GY, RX, RY, BX, BY) is interpolated from the cell's
corner points ``F00 = F(i, j)``, ``F10 = F(i + 1, j)``,
``F01 = F(i, j + 1)`` and ``F11 = F(i + 1, j + 1)`` exactly in integers and
rounded once:

.. code-block:: text

   num = (S - fy) ((S - fx) F00 + fx F10) + fy ((S - fx) F01 + fx F11)
   f   = (num + 2^(2s-1)) >> 2s                   arithmetic shift

The source coordinates of the three channels, signed with 8 fraction bits
(25 bits), are then:

.. code-block:: text

   (U_G, V_G) = (gx, gy)
   (U_R, V_R) = (gx + rx, gy + ry)
   (U_B, V_B) = (gx + bx, gy + by)

The hardware keeps three mesh rows in a ring: the two that bound the current
output line and the next, which is fetched while the current cell row is
scanned. For each output line it reads every mesh column ``i`` once and
forms, for each field, the column value

.. code-block:: text

   C(i) = (S - fy) F(i, j) + fy F(i, j + 1) + S / 2

ahead of the pixels that use it. A cell carries the column values ``C0`` and
``C1`` of its left and right columns, and each pixel then takes only the
horizontal step

.. code-block:: text

   S C0 + fx (C1 - C0) = num + 2^(2s-1)

which is shifted right by ``2s``. The result therefore equals the formula
above exactly.

Mesh poison
~~~~~~~~~~~

A mesh row is read in 64-byte bursts of four points. A burst whose ``RRESP``
is SLVERR or DECERR on any beat poisons its four points. A pixel is
mesh-poisoned when any of its cell's four corner points is poisoned,
whatever the point's weight, and it takes the error colour.

Source sampling
---------------

Edge rule
~~~~~~~~~

A channel is inside when ``0 <= U <= 256 (W_src - 1)`` and
``0 <= V <= 256 (H_src - 1)``. A channel outside reads 0 and fetches
nothing, as SciPy's ``map_coordinates`` does with mode ``'constant'``.

For an inside channel, ``x0 = U >> 8``, ``fx = U & 255``, ``y0 = V >> 8``
and ``fy = V & 255``. The second texel is clamped to the source,
``x1 = min(x0 + 1, W_src - 1)`` and ``y1 = min(y0 + 1, H_src - 1)``, so no
read leaves the source buffer. The quad is ``t00 = T(x0, y0)``,
``t10 = T(x1, y0)``, ``t01 = T(x0, y1)`` and ``t11 = T(x1, y1)`` of the
channel's own byte of the RGBA8 texels.

Blend
~~~~~

Each inside channel is blended with one rounding:

.. code-block:: text

   top = t00 (256 - fx) + t10 fx
   bot = t01 (256 - fx) + t11 fx
   out = (top (256 - fy) + bot fy + 2^15) >> 16

A pixel is poisoned when it is mesh-poisoned, or when any texel that one of
its inside channels reads (whatever its weight, a clamped texel included)
lies in a source line whose burst returned an error. A poisoned pixel's
R, G and B are those of ``ERROR_COLOUR``. Otherwise each channel is its
blend, or 0 outside.

Accuracy
~~~~~~~~

The only rounding before the blend is that of the mesh interpolation. G is
within 1/512 texel of the exact bilinear value of the mesh, and R and B,
the sums of two rounded values, within 1/256. The blend adds
at most 0.5 LSB. On a ramp of at most 8 LSB per texel the result is
therefore within 1 LSB of an exact bilinear sample at the exactly
interpolated coordinate. The result steps at the edge of the source, where
no finite precision matches, so the SciPy comparison leaves out (and counts)
the pixels whose exact coordinate lies within 1/256 texel of 0,
``W_src - 1`` or ``H_src - 1``. The RTL still matches the C++ model on every
pixel.

Texel cache
-----------

Lines, directory and banks
~~~~~~~~~~~~~~~~~~~~~~~~~~

A cache line is 16 texels of one source row, 64 bytes: line ``(r, c)``,
``c = x >> 4``, is filled by one burst at ``SRC_BASE + r SRC_PITCH + 64 c``.
The directory is shared by the three channels and direct-mapped on
``(r mod CACHE_ROWS, c mod 128)``, so for every 16-texel column it holds
``CACHE_ROWS`` rows, across up to 2,048 texels of width. The tag is
``r / CACHE_ROWS``, with a valid bit, in flops. The directory is split into
four banks by ``(r[0], c[0])``, so the up to four lines of one quad lie in
four different banks, and each bank takes three lookups per clock, one per
channel.

The data side has three channel planes, R, G and B (alpha is not stored),
each of four banks matching the directory's. A bank word is one line of one
channel, 16 texels of 8 bits. Each clock every plane reads one word from
each of its banks, which is its whole quad. A fill commit writes the line's
three words into the three planes in one cycle, and that cycle is taken
from the read side.

Fill protocol
~~~~~~~~~~~~~

The cache is non-blocking, as the engine's is:

#. The tag stage looks up the lines of each inside channel's quad and
   updates the directory at once. A miss takes a free fill entry, sends a
   fill request to fetch and overwrites the tag. Lookups in flight see
   earlier updates through a bypass.
#. The entry goes into the request queue (256 entries) with its bank
   addresses, texel offsets, fractions, flags and the fill entry of each
   line it missed.
#. Fill data returns in any order by ``ARID`` into the fill buffer.
#. The data side takes the head entry, waits until each of its fills is
   complete, writes each filled line into the three planes (one cycle a
   line) with the line's poison bit, frees the fill entry, and then reads
   its texels.

Because fills commit in queue order, a line is overwritten only after every
earlier entry that read its old contents has gone, so every fill is
consumed exactly once. The tag stage stalls when no fill entry is free or
the queue is full. The directory is cleared at every frame start, so no
line is shared between frames and a change of source buffer needs no
flush.

A poison bit per line slot, written at commit and read with the texels,
gives every reader of an errored line the error colour until the slot is
refilled. Tests inject read errors by address, so the model predicts every
poisoned pixel without modelling the cache.

Split entries
~~~~~~~~~~~~~

A pixel is issued as two or three entries, each carrying some of its
channels, in order, when two lines that it needs (across its three quads)
fall in one directory slot with different tags, or when its misses
outnumber the free fill entries. In the second case it goes channel by
channel. One channel needs at most four lines and the fill buffer has at
least eight entries, so a split entry always gets its fills once the
entries ahead of it commit, and no pixel holds the fill buffer against
itself. The filter joins the entries of a pixel.

The split follows fixed rules, which the fill-protocol model checks:

- An entry starts from the lowest channel left and takes each later channel
  whose lines collide with none already in it.
- If the entry would miss more lines than there are free fill entries, it
  shrinks to its first channel, which waits for enough free entries. The
  tag stage never allocates part of an entry, and a line shared by two
  channels of one entry takes one fill entry.
- The tag update of an entry is forwarded to the lookups behind it,
  including the later entries of the same pixel.

The mesh format bounds R
and B to 8 texels of G, so at ``CACHE_ROWS`` 16 slot collisions happen
only near the largest offsets, where the cache stays correct and is only
slower.

Fetch
-----

Fetch merges mesh requests, which have priority, and line fills. ``ARID``
is the fill entry for a fill and ``MAX_READ_BURSTS`` for a mesh burst, and
``MAX_READ_BURSTS`` bounds all reads in flight together. Mesh bursts share
one ID, so they return in order. Read data may interleave across IDs, so
beat counts are kept per ID. An error on any beat of a burst poisons the
line or the mesh points, logs the first failing address, counts the burst
and raises READ_ERROR or MESH_ERROR. Every AR address is checked by
assertion to lie inside the configured source buffer or mesh array.

Filter and output
-----------------

The filter blends the three channels of one pixel per clock and joins split
entries. ``atw_ldc_out`` writes ``{end of line, start of frame, RGB}`` into
the asynchronous FIFO, and the display side presents its head as the video
stream, one pixel per beat.

Internal interfaces
-------------------

The units meet at valid/ready handshakes, except where a column says the
receiver has no ready. Channel ``c`` of every three-channel bus sits at
bits ``[c W +: W]``, with 0 for R, 1 for G and 2 for B.

=====================  ===============  ====================================
interface              direction        content
=====================  ===============  ====================================
scan                   frame to mesh    ``x``, ``y``, start of frame, end of
                                        line, end of frame
mesh request           mesh to fetch    mesh row and 64-byte burst within it
mesh data              fetch to mesh    one R beat, its error, last beat of
                                        the burst (no ready)
coordinates            mesh to cache    ``U`` and ``V`` of three channels,
                                        25 bits each, flags, mesh poison
fill request           cache to fetch   fill entry, source row, 16-texel
                                        column
fill beat              fetch to cache   fill entry, beat index, R beat (no
                                        ready)
fill done              fetch to cache   fill entry, error (no ready)
texel entry            cache to filter  three quads of four texels,
                                        fractions, carried channels, inside
                                        flags, poison, last entry of the
                                        pixel, flags
pixel                  filter to out    RGB, start of frame, end of line,
                                        end of frame
=====================  ===============  ====================================

- Fetch takes a mesh request only when it can put it on AR, so a mesh
  request is never cancelled, and it keeps taking them during a drain. The
  mesh unit requests a burst only when it can absorb its 64 bytes at one
  beat per clock.
- Fetch reports exactly one fill done per fill request: at or after the
  cycle of its last beat, with the error of any of its beats, or, for a
  request not yet on AR when a drain starts, as a cancel without error. At
  most one is reported per cycle. The cache may reuse the entry after it.
- The entries of one pixel are consecutive, and their channel sets are
  disjoint and cover all three. Only the last carries the end of the pixel.
- During a drain every unit accepts and discards what it is offered and may
  withdraw a valid it has raised, and each reports itself idle once it holds
  nothing.
- The active configuration changes only while every unit is idle, in the
  cycle before a frame starts.

Read reach
----------

The corrector does not synchronize with the engine, so the engine's band
schedule must finish every source row before the corrector reads it. Two
terms set how far ahead of the panel a row is read:

- the mesh's reach ``D``, the largest ``y1 - Y`` over every output pixel
  ``(X, Y)`` and every inside channel, where ``y1`` is the channel's lower
  source row (the C++ model computes it for a given mesh);
- the run-ahead of the scan, at most 352 pixels (the request queue's 256
  entries, the output FIFO's 64 and 32 in the pipeline), which is
  ``ceil(352 / W)`` lines.

While the panel shows output line ``Y``, the corrector may read source rows
up to ``Y + D + ceil(352 / W)``. At vsync the block fills its pipeline, so
the first 352 pixels of a frame read their rows during the vertical
blanking.

Memories
--------

Every array over 4,096 bits sits behind a RAM wrapper that maps it onto
ASAP7 macros, with the macro output registered before any logic. The cache
data and the request queue change size with the build, so each has a row
for every build that differs. An array takes the first of its rows that
matches the build, and synthesis fails on a build for which an array has no
row.

=============  ===============================  =================================  =====  =======================
array          build                            size                               ports  macros
=============  ===============================  =================================  =====  =======================
cache data     CACHE_ROWS 8                     3 planes x 4 banks x 256 x 128 b   one    12 x fakeram_256x128
cache data     CACHE_ROWS 16                    3 planes x 4 banks x 512 x 128 b   one    24 x fakeram_256x128
cache data     CACHE_ROWS 32                    3 planes x 4 banks x 1024 x 128 b  one    48 x fakeram_256x128
mesh ring      every build                      512 x 128 b                        one    2 x fakeram_256x128
request queue  CACHE_ROWS 8, MAX_READ_BURSTS 8  256 x 256 b (251 used)             1R1W   8 x fakeregfile_128x64
request queue  every other build                256 x 320 b (263 to 311 used)      1R1W   10 x fakeregfile_128x64
fill buffer    every build                      MAX_READ_BURSTS x 512 b            1R1W   8 x fakeregfile_64x64
=============  ===============================  =================================  =====  =======================

A queue entry holds 119 bits plus 12 bits per bit of the fill entry number
and of the directory index, which is 287 bits at the default build. The
fill buffer is at most 64 entries deep, so one macro depth serves every
``MAX_READ_BURSTS``.

The directory (4 banks x 512 entries of 8 bits at ``CACHE_ROWS`` 16), the
poison bits, the output FIFO (64 x 26 bits) and the configuration sets are
flops, each array at most 4,096 bits.

Targets
-------

The target lens profile is an output of 1920x1080 from a 1920x1080 source,
a mesh every 16 pixels, radial about the centre with
``r_src = r (1 + 0.10 r^2 + 0.02 r^4)`` for G, ``r`` normalized to the half
diagonal, and R and B displaced 0.6% further out and 0.6% further in than
G (about 7 texels at the corners).

#. Bit-exact with the C++ model on every pixel, and within 2 LSB per
   channel of SciPy's ``map_coordinates`` (order 1, mode ``'constant'``)
   at the exactly interpolated mesh coordinates, on ramp images of at most
   8 LSB per texel, with the edge rule of the accuracy section.
#. At least 0.85 pixels per clock written into the output FIFO over a whole
   frame of the target profile, with 160-cycle read latency and the stream
   always ready. ``display_clk`` runs at 425 MHz for this measurement only,
   above its 250 MHz rating, so that the stream does not set the pace.
#. At 1080p 90 Hz timing (222.75 MHz, 2200 x 1125 total, one pixel taken per
   display clock in active video) with 160-cycle reads, two frames of the
   target profile with no active-video cycle that finds the stream empty.
#. At most 1.25 times the source frame (8.3 MB) read per frame of the target
   profile.
#. The first pixel of a frame in the output FIFO within 4,000 cycles of
   vsync, and the mesh requests of a changed configuration within 64 cycles
   of vsync.
#. 425 MHz ``clk`` and 250 MHz ``display_clk`` on ASAP7 at both corners.

Budgets
-------

- Scan, mesh interpolation, lookups, data read and filter each run at one
  pixel per clock. The real-time need is 222.75 / 425 = 0.524 pixel per
  clock during active lines.
- At the target each source line is fetched about once per frame, about
  130,000 lines of 64 bytes, 4.6 bytes per clock at one pixel per clock
  against 16 on the bus.
- The queue and the output FIFO put the lookups over 300 pixels ahead of
  the panel, about 600 cycles at the real-time rate, against 160 cycles of
  read latency. A fill entry is held about 170 cycles, so 32 entries serve
  up to about 0.19 fills per clock.
- Fill commits take one read cycle each, about 0.07 per pixel at the
  target.
- One 16x16 multiply or one 32-bit add per stage at the slow corner, and
  every SRAM output registered before logic.

Cache window
~~~~~~~~~~~~

A pixel reads rows ``y0`` and ``y0 + 1`` of each inside channel, so its
lines span ``(V_max >> 8) - (V_min >> 8) + 2`` rows, where ``V_max`` and
``V_min`` are the largest and smallest ``V`` of its inside channels. The
directory holds ``CACHE_ROWS`` rows of each column, so the lines fit it at
every sub-texel phase when ``V_max - V_min`` is at most ``CACHE_ROWS - 2``
texels. For a lens G lies between R and B, and this is the vertical distance
from R to B.

Inside this envelope no pixel splits for a slot collision, and a line is
fetched again only where a bowed source row moves a column's window down and
back within one output line. The row that moved in then evicts a row that a
later pixel of the same line needs. The fill commits bound the throughput at
``1 / (1 + f)`` pixel per clock, ``f`` being the fills per pixel. At a scale
of one with every line fetched once, ``f`` is 1/16 and the bound is 0.94.
The 0.85 pixel per clock of the targets must hold up to the edge of the
envelope.

==========  ===================================  ========  =============================
CACHE_ROWS  largest vertical distance, R to B    required  measured at that distance
==========  ===================================  ========  =============================
8           6 texels                             0.85      0.94
16          14 texels                            0.85      0.94
32          15.996 texels, the limit of the      0.85      0.94
            offset fields (30 would fit)
==========  ===================================  ========  =============================

The measured figures are pixels into the output FIFO per clk over a
1920x1080 frame at that distance, on a mesh whose source rows are straight,
so every source line is read once (``make ldc-test``, envelope_throughput on
each build).

Beyond the envelope some pixels split, and their entries evict lines that
the next pixels read again. The throughput then falls far below the target,
to about 29 clk cycles a pixel with R and B 16 rows apart at ``CACHE_ROWS``
16 (``make ldc-test``, split_offsets).
