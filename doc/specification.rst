Itaipu-ATW specification
========================

Itaipu-ATW warps each eye's rendered image into display space one 32-line band
at a time, just before the panel scans that band out. A band is one 32-line row
of 32x32 output tiles, both eyes. Each band latches the newest head pose once,
and each tile warps through its own planar homography, built from that pose and
a plane record that the binner writes per tile. The engine filters bilinearly
at two pixels per clock and moves all its data through one AXI4 master.

What is seen at the ports and registers (signals, register map, packet and
memory layouts) is specified in the Itaipu-ATW interface document. This
document fixes the behaviour and the arithmetic, so that a model written from
it matches the RTL bit for bit.

Clock and reset
---------------

The engine runs from one clock (``clk``, 425 MHz, 2,353 ps) with one
synchronous, active-low reset (``rst_n``), and its APB, pose stream and AXI
ports are synchronous to it. The display timing inputs come from the display
controller's own pixel clock (``display_clk``, with ``display_rst_n``) and
enter the engine through one handshake crossing, described in `Display timing
crossing`_. Every other unit sees only the crossing's outputs.

``rst_n`` resets the whole block, configuration sets included. No port accepts
a transfer while ``rst_n`` is low: ``s_apb_pready`` and ``s_axis_pose_tready``
are gated by the reset itself, so they are low from the first reset cycle, and
no AXI valid is asserted after it. ``rst_n`` may only be asserted together
with the reset of the AXI interconnect and memory the block is connected to, or
after an abort or soft reset has drained the engine (see `Abort and soft
reset`_), because a reset in the middle of an AXI burst leaves the slave waiting
for beats that never come.

Display timing crossing
-----------------------

The display controller runs from its own pixel clock (``display_clk``), which
is unrelated to ``clk``. At 90 Hz and 1,125 lines a line lasts 4,197.5 clk
cycles, so the panel timing is not made of whole engine cycles. Sampling
``display_line`` directly in ``clk`` could read a mix of two lines (511 to
512 read as 1023 would start a band 36 lines early). We therefore bring
``display_vsync`` and ``display_line`` into ``clk`` through one four-phase
handshake in ``atw_display_sync``, and the rest of the block sees only its
outputs ``line_vsync`` and ``line_number``.

Ports
~~~~~

==================  ====  =============  ==========================================
signal              dir   clock          meaning
==================  ====  =============  ==========================================
``display_clk``     in                   display controller's pixel clock
``display_rst_n``   in    display_clk    synchronous, active low
``display_vsync``   in    display_clk    one-cycle pulse at frame start
``display_line``    in    display_clk    line being scanned, 0 in the vsync cycle
``clk``             in                   engine clock
``rst_n``           in    clk            synchronous, active low
``line_vsync``      out   clk            one-cycle pulse, the frame start
``line_number``     out   clk            newest line number delivered
==================  ====  =============  ==========================================

Operation
~~~~~~~~~

In the display domain every vsync and every change of ``display_line`` is a
line event, and so is the first cycle after ``display_rst_n``. When the
handshake is idle, an event loads ``{vsync, line}`` into a holding register
and raises the request. The request crosses into ``clk`` through an
``atw_sync`` chain. The engine side takes the holding register in the cycle it
first sees the request, updates ``line_number``, pulses ``line_vsync`` in the
same cycle when the event carried a vsync, and raises the acknowledge, which
crosses back through a second ``atw_sync``. The request drops when the
acknowledge is seen, the acknowledge drops when the request is seen low, and
the next event may load the holding register only once the display side sees
the acknowledge low. The holding register therefore never changes while the
engine side can read it, and all its bits are read in one clk cycle (bundled
data).

``line_number`` holds its value between events and reads 0 after ``rst_n``
until the first event arrives. The synchronizers are two flops by default
(``SYNC_STAGES``), and ``atw_sync`` is the only place where a signal crosses,
so that the implementation can swap in the library's synchronizer cell.

Events behind a busy handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line lasts thousands of clk cycles and a handshake about twenty, so in normal
operation every line is delivered. If events still arrive while a handshake is
in flight (unrealistic clocks, or a reset holding the handshake up), only the
newest line is kept, but a vsync is never dropped. A pending vsync is sent
with the next handshake, together with the newest line number, so in that case
``line_number`` at the ``line_vsync`` pulse can be a line after 0.

Latency
~~~~~~~

The new line is sampled on the first ``display_clk`` edge after the controller
launches it. Each crossing takes more than ``SYNC_STAGES`` and at most
``SYNC_STAGES + 2`` cycles of the receiving clock (the extra cycle beyond the
chain length covers a first flop that resolves late). With two stages:

========================================  =========================================
case                                      launch edge to ``line_number`` update
========================================  =========================================
handshake idle (normal operation)         1 display_clk cycle, then over 2 and at
                                          most 4 clk cycles
behind a busy handshake                   at most 12 clk cycles plus 10 display_clk
                                          cycles
========================================  =========================================

The second bound covers the rest of the handshake in flight (three crossings
into ``clk``, two into ``display_clk``) and the display cycle in which the
pending event starts. After ``rst_n`` alone the same bound runs from the end
of the reset.

Resets
~~~~~~

The two resets may be asserted alone, with the other domain running.

- ``display_rst_n`` clears the request, any pending event and the line
  history. The holding register keeps its contents, because the engine side
  may still take a request that was up when the reset came. Such an event is
  delivered once, or not at all. Pending events are lost, and no event is made
  up, so the engine side sees no false vsync. The first cycle after the reset
  is an event with the current line.
- ``rst_n`` clears ``line_number``, ``line_vsync`` and the acknowledge. A
  request still up is taken again after the reset, and a request already
  dropped completes when the display side sees the acknowledge low. Every
  event from the end of the reset on is delivered. The event taken just before
  the reset can be delivered a second time, as the first event after it.

A reset of one domain alone must last at least ``SYNC_STAGES + 3`` cycles (5
with two stages) of the other domain's clock, so that the other side has seen
the handshake drop before the reset ends. The checker asserts this.

Constraints
~~~~~~~~~~~

``display_clk`` is timed at 250 MHz (4,000 ps), the fastest display clock
the engine supports. A 1920x1080 panel at 90 Hz, with 2,200 pixels a line and
1,125 lines a frame, runs its pixel clock at 222.75 MHz.

The crossing paths are bounded by ``set_max_delay`` in both directions rather
than cut by ``set_clock_groups -asynchronous``. The timer gives a clock group
exception priority over ``set_max_delay``, so with clock groups the holding
register's path into ``clk`` would not be timed at all. The holding register
must reach the engine side within one clk period, well before the request
that follows it has passed the synchronizer. The synchronizer inputs get the
same bound, one period of the receiving clock. Hold checks between the two
clocks mean nothing and are removed.

.. code-block:: tcl

   # DISPLAY CLOCK
   # 250 MHz, the fastest pixel clock supported, unrelated to clk
   set display_clock_period 4000
   create_clock -name display_clk -period $display_clock_period [get_ports display_clk]

   # CROSSINGS
   # Data, request and acknowledge paths reach the other domain within one
   # period of the receiving clock. This stands in for set_clock_groups
   # -asynchronous, which would override these limits.
   set_max_delay $clock_period -from [get_clocks display_clk] -to [get_clocks clk]
   set_max_delay $display_clock_period -from [get_clocks clk] -to [get_clocks display_clk]
   set_false_path -hold -from [get_clocks display_clk] -to [get_clocks clk]
   set_false_path -hold -from [get_clocks clk] -to [get_clocks display_clk]

   # DISPLAY PORTS
   set display_inputs [get_ports {display_rst_n display_vsync display_line[*]}]
   set_input_delay -clock display_clk -max [expr {0.30 * $display_clock_period}] $display_inputs
   set_input_delay -clock display_clk -min $port_min_delay $display_inputs

The display ports must also be taken out of the list of inputs that are
timed against ``clk``.

Units
-----

==========  ===================================================================
unit        job
==========  ===================================================================
atw_regs    APB4 slave, shadow, pending, due and active configuration sets,
            validation, commit, status, logs, counters, interrupts, abort and
            soft reset sequencing
atw_sched   pose stream receiver, newest pose, frame arming at vsync, band
            start and deadline, pose latch, tile commands, band-done status
atw_setup   plane-record prefetch, band constants, per-tile homography, grid
            mapping, footprint, split into sub-tiles, descriptors
atw_warp    incremental projective evaluation at two pixels per clock,
            reciprocals, texel coordinates and fractions
atw_tcache  tags, fill buffer, request queue, in-order fill commit, eight
            data banks, poison bits
atw_fetch   AXI4 read master for plane records and line fills
atw_filter  bilinear blend of two pixels per clock
atw_wr      tile assembly in two tile buffers, AXI4 write master, in-order
            band retirement
==========  ===================================================================

Work flows in one order from the scheduler to the write unit, and every unit
keeps it. The only reordering is AXI read data across IDs, which the fill
buffer absorbs. Units talk through valid/ready handshakes in which valid never
depends on ready.

Configuration and commit
------------------------

atw_regs holds four copies of the configuration: shadow, pending, due and
active. Only the active set drives the engine.

- Software writes the shadow set over APB at any time.
- A write of 1 to ``COMMIT`` validates the shadow set. The access is held with
  ``PREADY`` low until validation is finished and, for a valid set, the set is
  copied into the pending set. The cycle in which the access completes decides
  which vsync applies the set. An invalid set is rejected whole, the pending,
  due and active sets are untouched, and the first failing rule is reported.
- A second valid commit before the next vsync replaces the pending set.
- In the cycle of ``display_vsync``, a pending set moves into the due set. A
  commit whose access completes in the vsync cycle itself stays pending and is
  moved at the following vsync.
- The due set is copied into the active set as soon as no band is in flight,
  which in normal operation is the cycle after vsync. While a set is due, no
  band starts. Commits made while a set is due stay pending, so a set never
  takes effect earlier than the first vsync after its commit. If a set is
  still due at the next vsync and another is pending, the pending set
  replaces the due one, which is never applied.

Because the copy waits for an idle pipeline, every band runs under exactly one
configuration. The configuration sets survive a soft reset. The validation
rules are listed with the registers in the interface document.

Band scheduling and the late latch
----------------------------------

Tiles per row are ``TX = ceil(OUT_WIDTH / 32)`` and bands per frame are
``TB = ceil(OUT_HEIGHT / 32)``. Band ``b`` has its deadline at line
``ACTIVE_START + 32 b`` and may start at line
``max(0, ACTIVE_START + 32 b - BAND_LEAD)``.

A frame is armed by a ``display_vsync`` that arrives while ``ENABLE`` is set.
Clearing ``ENABLE`` or an abort disarms the frame and drops its unstarted bands
without counting them. Band ``b`` of an armed frame starts in the first cycle
in which all of these hold:

- the frame is armed and bands ``0`` to ``b-1`` of it have started,
- ``display_line`` is at least the band's start line,
- ``ENABLE`` is set, no abort or soft reset is in progress, no configuration
  set is due, and this is not a vsync cycle,
- atw_setup holds no earlier tile, so it can begin the band at once.

That cycle is the band's latch cycle, and the band's first tile command goes
to atw_setup in it.

In the latch cycle the band copies the newest pose, and both eyes of the band
use it. A pose packet whose last beat is accepted in the latch cycle itself is
not yet the newest pose, so it belongs to the next band. The scheduler then
issues the band's tile commands: left eye tiles ``0`` to ``TX-1``, then right
eye tiles ``0`` to ``TX-1``.

At a vsync, the unstarted bands of the old frame are dropped and counted as
overrun. Bands in flight complete normally. Each band carries the frame epoch
(a counter of vsyncs) and its deadline line. A band is flagged late when its
done comes while ``display_line`` is at or past its deadline line in the same
epoch, or after a later vsync, or in a vsync cycle. A stale or late band is
still completed.

Band 0 has ``min(ACTIVE_START, BAND_LEAD)`` lines before its deadline. At 1.2
pixels per clock a two-eye 1920-wide band takes 102,400 cycles, about 24.4
lines of 4,198 cycles, so band 0 meets its deadline at 1.2 pixels per clock
only when ``ACTIVE_START`` and ``BAND_LEAD`` are both at least 25.

Pose stream
-----------

A pose is a two-beat packet (layout in the interface document). ``TREADY`` is
high except in reset. A packet is complete when its second beat carries
``TLAST``. A packet with ``TLAST`` on its first beat, or without ``TLAST`` on
its second beat, is dropped and reported. After a drop the receiver discards
beats up to and including the next beat with ``TLAST``, then expects a first
beat again. A drop found on a beat that carries ``TLAST`` ends there, so the
next beat is a first beat.

The newest-pose register updates only when a packet completes. The age is 0
in the cycle after the edge that accepts the packet's last beat and grows by
one a cycle, saturating at all ones. At the latch cycle the band is
flagged stale when no packet has completed since reset, or when the age is
greater than ``STALE_LIMIT``. Without any pose the band uses the identity pose
(quaternion (32767, 0, 0, 0), zero translation). The timestamp of the latched
pose is logged for software.

Arithmetic
----------

Every step below is an integer procedure. ``floor`` is rounding toward minus
infinity, ``>>>`` an arithmetic right shift (which is floor division by a power
of two), and ``x[a:b]`` a bit field of a non-negative integer.

Setup float
~~~~~~~~~~~

atw_setup computes in a setup float (SF): a value ``m * 2^e`` with a signed
32-bit mantissa ``m`` and a signed 12-bit exponent ``e``. A non-zero value is
normalized: ``2^30 <= m < 2^31`` or ``-2^31 <= m < -2^30``. Zero is ``m = 0,
e = 0``.

``norm(x, e)`` turns an integer ``x`` of any width and an exponent into an SF:

- if ``x = 0`` the result is zero,
- otherwise let ``n`` be the smallest width with ``-2^(n-1) <= x < 2^(n-1)``,
  and ``s = n - 32``. For ``s > 0`` the result is ``(x >>> s, e + s)``, and for
  ``s <= 0`` it is ``(x * 2^-s, e + s)``.

The operations are:

- ``MUL(a, b) = norm(ma * mb, ea + eb)``, zero if either operand is zero.
- ``ADD(a, b)`` and ``SUB(a, b)``: let ``mb' = mb`` for ADD and ``-mb`` for
  SUB. If ``mb = 0`` the result is ``a``. If ``ma = 0`` it is
  ``norm(mb', eb)``. Otherwise, with ``h = max(ea, eb)``,
  ``xa = (ma * 2^32) >>> (h - ea)`` and ``xb = (mb' * 2^32) >>> (h - eb)``,
  and the result is ``norm(xa + xb, h - 32)``. A shift of 64 or more gives 0
  or -1.
- ``NEG(a) = norm(-ma, ea)``.
- ``DOT3(x0, x1, x2; y0, y1, y2) = ADD(ADD(MUL(x0, y0), MUL(x1, y1)),
  MUL(x2, y2))``, evaluated in this order.

Every operation rounds once, by floor, to a 32-bit mantissa. Exponents stay
far inside 12 bits for every validated configuration, so they never wrap.

Inputs
~~~~~~

============  =================================  ===========================
quantity      register or record format          SF
============  =================================  ===========================
A (3x3)       signed 32-bit, 16 fraction bits    ``norm(A_raw, -16)``
B (3x3)       signed 32-bit, 28 fraction bits    ``norm(B_raw, -28)``
q             four signed 16-bit, Q1.15          used as integers
t             three signed 16-bit, 0.1 mm        ``norm(t_raw, 0)``
n             three signed 16-bit, Q1.15         ``norm(n_raw, -15)``
rho           unsigned 32-bit, 2^-40 per 0.1 mm  ``norm(rho_raw, -40)``
============  =================================  ===========================

Matrices are indexed ``[row][column]`` and stored row-major. The units make
``t * rho`` dimensionless: a plane at distance ``d`` has
``rho_raw = 2^40 / (d in units of 0.1 mm)``.

Rotation
~~~~~~~~

R is formed from the quaternion ``(w, x, y, z)`` as exact integers, scaled by
``2^30``, without renormalizing the quaternion:

===  =====================================  =====================================  =====================================
row  column 0                               column 1                               column 2
===  =====================================  =====================================  =====================================
0    ``2^30 - 2(y y + z z)``                ``2(x y - w z)``                       ``2(x z + w y)``
1    ``2(x y + w z)``                       ``2^30 - 2(x x + z z)``                ``2(y z - w x)``
2    ``2(x z - w y)``                       ``2(y z + w x)``                       ``2^30 - 2(x x + y y)``
===  =====================================  =====================================  =====================================

Each entry enters the SF domain as ``norm(R_raw, -30)``.

Band constants
~~~~~~~~~~~~~~

Once per band and eye, with that eye's A and B:

- ``M[r][c] = DOT3(A[r][0], A[r][1], A[r][2]; R[0][c], R[1][c], R[2][c])``
- ``P[r][c] = DOT3(M[r][0], M[r][1], M[r][2]; B[0][c], B[1][c], B[2][c])``
- ``a[r] = DOT3(A[r][0], A[r][1], A[r][2]; t[0], t[1], t[2])``

Tile homography
~~~~~~~~~~~~~~~

For tile column ``tx`` of band ``b`` with plane record ``(n, rho)``:

- ``nb[c] = DOT3(n[0], n[1], n[2]; B[0][c], B[1][c], B[2][c])``
- ``k[c] = MUL(rho, nb[c])``
- ``H[r][c] = SUB(P[r][c], MUL(a[r], k[c]))``

This is ``H = A (R - t n^T rho) B``. H maps render pixels to display pixels,
and the engine samples through its adjugate ``C``, each entry formed as
``SUB(MUL(p, q), MUL(r, s))``:

=====  ===========================  =====  ===========================
entry  ``p q - r s``                entry  ``p q - r s``
=====  ===========================  =====  ===========================
C00    H11 H22 - H12 H21            C12    H02 H10 - H00 H12
C01    H02 H21 - H01 H22            C20    H10 H21 - H11 H20
C02    H01 H12 - H02 H11            C21    H01 H20 - H00 H21
C10    H12 H20 - H10 H22            C22    H00 H11 - H01 H10
C11    H00 H22 - H02 H20
=====  ===========================  =====  ===========================

``det = ADD(ADD(MUL(H00, C00), MUL(H01, C10)), MUL(H02, C20))``. G is ``C``
when the mantissa of ``det`` is not negative and ``NEG`` of every entry of
``C`` otherwise. G is the inverse of H up to a positive factor. The third
component of G applied to a display pixel is the depth of the plane point in
the render camera divided by its depth in the display camera, up to that
factor, so it is positive when the point lies in front of both cameras.

Tile origin and normalization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``X0 = norm(32 tx, 0)`` and ``Y0 = norm(32 b, 0)``, the tile-local matrix
is ``Gt[r][0] = G[r][0]``, ``Gt[r][1] = G[r][1]`` and
``Gt[r][2] = ADD(ADD(MUL(G[r][0], X0), MUL(G[r][1], Y0)), G[r][2])``.

Gt is turned into integers with one power-of-two scale. Let ``emax`` be the
largest exponent among the non-zero entries (0 if every entry is zero). Each
entry becomes the signed 41-bit integer ``Gi = m * 2^sh`` for
``sh = e - emax + 9 >= 0``, and ``Gi = (m + 2^(k-1)) >>> k`` with ``k = -sh``
otherwise (round half up, 0 for ``k >= 32``). Zero entries stay 0, and
``-2^40 <= Gi < 2^40``.

Pixel evaluation
~~~~~~~~~~~~~~~~

The pixel at tile-local position ``(i, j)`` (display pixel ``(32 tx + i,
32 b + j)``) has the signed 48-bit values

- ``U = Gi[0][0] i + Gi[0][1] j + Gi[0][2]``
- ``V = Gi[1][0] i + Gi[1][1] j + Gi[1][2]``
- ``W = Gi[2][0] i + Gi[2][1] j + Gi[2][2]``

For ``0 <= i, j <= 32`` every value fits in 48 bits, so incremental
evaluation by adding columns is exact and equals this formula.

Projection
~~~~~~~~~~

``project(U, V, W)`` gives the flag ``front = (W > 0)`` and, when it is set,
the source coordinates ``uq`` and ``vq`` in texels with 8 fraction bits. When
``front`` is clear, ``uq = vq = 0``.

#. ``z`` is the shift that puts the leading one of ``W`` at bit 46:
   ``Wn = W * 2^z`` with ``2^46 <= Wn < 2^47``.
#. ``d = Wn >>> 23`` (24 bits, ``2^23 <= d < 2^24``) and
   ``index = d[22:15]``.
#. The seed is ``r0 = T[index]`` with
   ``T[i] = floor((2^26 + 513 + 2 i) / (1026 + 4 i))``, the 16-bit rounding of
   ``2^25 / (513 + 2 i)``.
#. Newton step with a second-order term: ``p = d r0``, ``e1 = 2^40 - p``,
   ``e2 = e1 >>> 16``, ``f = e2 - 2^23`` (signed), ``e3 = e2 + ((f f) >> 23)``
   and ``rc = (r0 e3) >>> 15``. ``e2`` is ``2^23 (1 + e)`` for the seed's
   relative error ``e``, so ``e3`` is ``2^23 (1 + e + e^2)``. Over every ``d``,
   ``f`` lies in ``[-16320, 16384]`` and ``rc`` in ``[2^23, 2^24)``, so ``rc``
   is kept in 24 bits.
#. ``uq = sat24(((U rc) >>> (61 - z) + 1) >>> 1)`` and
   ``vq = sat24(((V rc) >>> (61 - z) + 1) >>> 1)``, which round to the nearest
   1/256 texel with halves rounded up, where ``sat24`` clamps to
   ``[-2^23, 2^23 - 1]``.

Over every ``d`` the reciprocal ``rc * 2^(z - 70)`` lies within a relative
``2^-21`` of ``1 / W`` (an exhaustive check in the model's self-test), mostly
below it because of the truncations. When ``U / W`` is an integer ``k`` with
``|k| < 2048``, ``U rc`` is off by less than 1/1000 texel before the final
rounding, so ``uq = 256 k`` and the fraction is zero. A zero pose with display
and render intrinsics that cancel therefore copies the source texel for texel.

Sampling
~~~~~~~~

A pixel is inside when ``front`` is set, ``0 <= uq <= 256 (SRC_WIDTH - 1)``
and ``0 <= vq <= 256 (SRC_HEIGHT - 1)``. Texel centres lie at integer
coordinates, as in SciPy's ``ndimage.map_coordinates`` with mode
``'constant'``. For an inside pixel:

- ``x0 = uq >>> 8``, ``fx = uq[7:0]``, ``y0 = vq >>> 8``, ``fy = vq[7:0]``,
- ``x1 = min(x0 + 1, SRC_WIDTH - 1)`` and ``y1 = min(y0 + 1, SRC_HEIGHT - 1)``,
- the four texels are ``t00 = (x0, y0)``, ``t10 = (x1, y0)``,
  ``t01 = (x0, y1)`` and ``t11 = (x1, y1)``.

Each of the four 8-bit channels is blended with one rounding:

.. code-block:: text

   top = t00 (256 - fx) + t10 fx
   bot = t01 (256 - fx) + t11 fx
   out = (top (256 - fy) + bot fy + 2^15) >> 16

A pixel that is not inside, lies in a transparent sub-tile, belongs to a tile
whose plane record failed, or reads a poisoned line is written as 0 (RGBA
transparent black). A pixel reads a poisoned line when any of its four
texels lies in one, whatever that texel's weight, and a clamped texel counts
as read.

Coordinate error bound
~~~~~~~~~~~~~~~~~~~~~~

Against the exact homography of the decoded inputs, ``uq / 256`` and
``vq / 256`` lie within 1/32 texel of the exact source coordinates for every
front pixel with ``|u|, |v| < 2048``. The reciprocal contributes at most
``2^-21 * 2048 = 1/1024`` texel, the rounding to 8 fraction bits 1/512, and the SF
chain and the rounding of Gi together stay below 1/256 for the pose range of
the targets. The comparison against a double-precision reference therefore
leaves out, and counts, the front pixels whose exact ``u`` lies within 1/32
texel of ``0`` or ``SRC_WIDTH - 1``, or whose exact ``v`` lies within 1/32
texel of ``0`` or ``SRC_HEIGHT - 1``, and the pixels whose
exact ``w`` is within ``2^-20`` of zero relative to
``|g20 X| + |g21 Y| + |g22|``. The RTL still matches the model on every pixel.

Setup
-----

Grid and cells
~~~~~~~~~~~~~~

For every tile, setup evaluates ``(U, V, W)`` on the 5x5 grid
``i, j in {0, 8, 16, 24, 32}`` and projects each point as above. With
``xf = uq >>> 8`` and ``yf = vq >>> 8``, each of the 16 cells of 8x8 pixels is
bounded by its four corner points:

- A cell whose display position lies outside the output frame
  (``32 tx + 8 ci >= OUT_WIDTH`` or ``32 b + 8 cj >= OUT_HEIGHT``) is
  transparent.
- A cell with no front corner is transparent.
- A cell with four front corners has the box ``[min xf - 1, max xf + 2]`` by
  ``[min yf - 1, max yf + 2]``. If the box lies entirely left of 0, above 0,
  right of ``SRC_WIDTH - 1`` or below ``SRC_HEIGHT - 1``, the cell is
  transparent. Otherwise the box is clamped to the eye buffer.
- A cell with mixed corners has the whole eye buffer as its box.

The box of a sub-tile is the union of the boxes of its cells that are not
transparent. A sub-tile whose cells are all transparent is transparent.

Split
~~~~~

The cache window is ``WIN_X`` by ``WIN_Y`` lines: 16 by 16 at 16 KB, 32 by 16
at 32 KB and 32 by 32 at 64 KB. A box ``[x0, x1]`` by ``[y0, y1]`` fits when
``(x1 >> 2) - (x0 >> 2) < WIN_X`` and ``(y1 >> 2) - (y0 >> 2) < WIN_Y``.

- A transparent tile, or one whose box fits, is one 32x32 descriptor.
- Otherwise it splits into four 16x16 sub-tiles in raster order. Each is one
  descriptor if it is transparent or fits, and otherwise four 8x8 descriptors
  in raster order.
- An 8x8 sub-tile that does not fit runs anyway, because the cache stays
  correct under thrashing.
- A tile whose plane record returned an error is one 32x32 descriptor marked
  poisoned. Its pixels are not evaluated.

Splitting changes only the order in which pixels are processed, never their
values.

Plane records
~~~~~~~~~~~~~

The plane-record array of an eye has one row per band, and each row is padded
to a multiple of four records, so a row has ``4 ceil(TX / 4)`` records of 16
bytes. Record ``tx`` of band ``b`` is at
``PLANE_BASE + 64 b ceil(TX / 4) + 16 tx``. Setup reads records in aligned
64-byte bursts of four, up to eight records ahead of the tile it works on.

Budget
~~~~~~

Setup takes at most 400 cycles per tile at steady state, against 512 cycles
in which warp emits a 32x32 tile. The band constants of an eye are computed
once, when its first tile arrives.

Warp and filter
---------------

Warp walks each descriptor in raster order, two horizontally adjacent pixels
per clock, and evaluates U, V and W by adding Gi's columns. It emits for each
pixel its kind (sample, transparent, poisoned or off-frame), and for a sample
pixel ``x0``, ``y0``, the clamp flags ``x1 = x0`` and ``y1 = y0``, and
``fx``, ``fy``. Off-frame pixels (beyond ``OUT_WIDTH`` or ``OUT_HEIGHT``) are
carried for the pair structure but never written. atw_filter blends two
pixels per clock.

Texel cache
-----------

Lines and banks
~~~~~~~~~~~~~~~

A cache line is one 64-byte quadrant of 4x4 texels, filled by exactly one
64-byte AXI burst. Line coordinates are ``lx = x >> 2`` and ``ly = y >> 2``.
The tag bank is ``(lx[0], ly[0])``, and the set within a bank is
``{ly[SY:1], lx[SX:1]}``, with ``SX = log2(WIN_X) - 1`` and
``SY = log2(WIN_Y) - 1``. The tag holds the remaining high bits of ``lx`` and
``ly``. Tags and valid bits are flops. A slot is (tag bank, set).

The data side has eight banks selected by ``(x[1:0], y[0])``. A bank word is
64 bits and holds the texels ``(x, y)`` (bits 31:0) and ``(x, y + 2)`` (bits
63:32) of one line, with ``y[1] = 0``. A bank is addressed by slot. A 2x2 quad
touches four different banks.

Lookup
~~~~~~

Each cycle the tag stage takes one pixel pair. The pair is issued as one
entry when the texels of both pixels lie within a 2x2 group of lines and, in
every data bank, all its texels come from one line. Otherwise the two pixels
are issued as two entries, left pixel first. A pixel that is not a sample
needs no line.

For each line of an entry, a hit uses the slot as it is. A miss takes a free
fill-buffer entry, sends a fill request, and overwrites the slot's tag and
valid bit at once. Lookups in flight see these updates through a bypass. The
tag stage stalls while no fill entry is free or the request queue is full.
Every valid bit is cleared at the first pair of each eye of each band, in the
tag stage's order, so no line is shared between bands or eyes.

Commit and read
~~~~~~~~~~~~~~~

Fill data returns in any order by ARID into the fill buffer. The data side
takes the request queue's head entry, waits until each of its fills is
complete, writes those lines into the eight banks (one cycle per line), writes
each line slot's poison bit from the fill's response, frees the fill entries,
and then reads the entry's texels with their poison bits. Fills are committed
in queue order, so a slot is overwritten only after every earlier entry that
read its old contents has left, and every fill is consumed exactly once. A
pixel that reads a poisoned slot is written as 0 and flags its band with a
read error, whether it missed the line or hit it.

Fill protocol rules
~~~~~~~~~~~~~~~~~~~

These rules were fixed by the protocol models described in the Itaipu-ATW
texel cache fill protocol notes.

- The tag stage allocates every fill an entry needs in the cycle the entry
  leaves the update stage, or stalls without changing anything. An entry uses
  at most four lines, so ``MAX_READ_BURSTS`` of 8 or more never deadlocks.
- The bypass forwards the update stage's tag writes, and the valid-bit clear
  of a new eye, to the lookup behind it.
- A fill's error is the OR of the responses of all its beats. It is cleared
  when the fill entry is allocated and copied into the slot's poison bit at
  commit.
- A fill entry is freed in the cycle its line is written into the banks. Fill
  entries and queue space freed by the data side are seen by the tag stage in
  the next cycle.
- A valid-bit clear does not wait for the queue. Entries ahead of it still
  read the previous eye's lines, because commits are in order.
- An R beat for an ID with no read in flight is a protocol violation of the
  slave and is asserted against.

Fetch
-----

atw_fetch merges plane-record requests (higher priority) and line fills. A fill
of line ``(lx, ly)`` of eye ``e`` reads 64 bytes at
``SRC_BASE + (ly >> 1) SRC_PITCH + (lx >> 1) 256 + ly[0] 128 + lx[0] 64``.
ARID is the fill-buffer index for fills and ``MAX_READ_BURSTS`` for plane
records, so IDs are ``clog2(MAX_READ_BURSTS) + 1`` bits wide.
``MAX_READ_BURSTS`` bounds the reads in flight, fills and plane records
together. Read data may interleave across IDs, and beats are counted per ID.
A burst with any beat answered SLVERR or DECERR is poisoned.

Write path and retirement
-------------------------

atw_wr gathers filtered pixels four at a time into 128-bit words and writes
them into one of two 4 KB tile buffers. A tile is complete when its last
pixel has arrived. Complete tiles are written in order, one INCR burst per
tile row, clipped to the output frame: row ``r`` of tile ``tx`` of band ``b``
goes to ``OUT_BASE + (32 b + r) OUT_PITCH + 128 tx`` with
``4 min(32, OUT_WIDTH - 32 tx)`` bytes, for ``32 b + r < OUT_HEIGHT``. All
writes use AWID 0, so responses return in order. A band retires after the
write response of its last burst, in band order, and its done status carries
the stale, late, read-error and write-error flags.

At most 16 bursts are generated without their write response, and at most
four bands hold a slot of the band table between their first tile and their
retirement. A further burst or band waits for a response or a retirement.

Errors, abort and soft reset
----------------------------

- A read error on a line poisons the pixels that read that slot before it is
  refilled, and marks the band read-error. The first failing address is
  logged.
- A read error on a plane record poisons the four tiles of its burst that
  are used, and marks their bands read-error.
- A write error marks the band write-error. Tiles are not rewritten.

Abort and soft reset
~~~~~~~~~~~~~~~~~~~~

Both drain the engine in the same way. No new band starts, no new AR or AW is
presented from the fourth cycle after the CTRL write that starts the sequence
(an AR or AW already presented stays until it is accepted), R data of outstanding reads is accepted and dropped, W data is sent
for every AW already issued, and every B response is collected. When nothing
is outstanding on AXI, every engine unit is reset for two cycles, which
flushes the queues and forgets the newest pose.

- Abort then clears ``ENABLE``, disarms the frame and sets ``ABORT_DONE``.
  CTRL and STATUS show the end of the sequence from the cycle after the
  ABORT_DONE or SOFT_RESET_DONE interrupt bit is set.
  The engine restarts at the first vsync after software sets ``ENABLE``.
- Soft reset also clears ENABLE, COMMIT_STATUS, LAST_BAND, LAST_TIMESTAMP,
  the error logs, the counters and IRQ_RAW. It keeps the APB interface, the
  four configuration sets and IRQ_ENABLE, so that SOFT_RESET_DONE can raise
  ``irq``. ``SOFT_RESET`` then self-clears. The pose port holds ``TREADY``
  low while its logic is in reset.

Memories
--------

Every array over 4,096 bits sits behind a RAM wrapper that maps it onto ASAP7
macros. The wrappers have a read latency of two cycles, because the macro
output is registered before any logic.

================  ===========================  ========  =========================
array             size at the default build    ports     macros
================  ===========================  ========  =========================
cache data        8 banks x 512 x 64 b         one       16 x fakeram_256x64
tile buffers      2 x 256 x 128 b              one each  2 x fakeram_256x128
fill buffer       MAX_READ_BURSTS x 512 b      1R1W      8 x fakeregfile_64x64
request queue     256 x 192 b                  1R1W      6 x fakeregfile_128x64
================  ===========================  ========  =========================

Tags, valid and poison bits, the plane-record buffer, the descriptor FIFO and
the configuration sets are flops, each under 4,096 bits.

Budgets
-------

- Warp, cache read, filter and write each run at two pixels per clock. A
  two-eye 1920-wide band is 122,880 pixels, at most 102,400 cycles at the
  1.2 target. The real-time need is 0.915 pixel per clock.
- A 32x32 tile at moderate warp reads about 80 new lines (5 KB) and writes
  4 KB, 256 beats at 128 bits, 512 cycles at 50% WREADY.
- 160 cycles of read latency need about 16 fill entries in steady state and
  24 when misses bunch. The default build has 32, and 256 queue entries.

Internal interfaces
-------------------

Every unit drives its outputs, ready included, from flops, so no
combinational path runs through two units. A valid never depends on the ready
it waits for. Units in ``drain_request`` stop issuing new work toward AXI but
keep every handshake alive. ``engine_rst_n`` is ``rst_n`` with the flush
cycle of an abort or soft reset added, and resets every unit but atw_regs.

Packed fields
~~~~~~~~~~~~~

- Per-eye configuration buses hold eye ``e`` at ``[e*W +: W]``. Matrices hold
  entry ``k = 3 row + column`` of eye ``e`` at ``[(9 e + k)*32 +: 32]``.
- Per-lane pair fields hold lane ``l`` (0 left, 1 right) at ``[l*W +: W]``.
- The pose bus holds beat-0 bits 111:0 of the pose packet.
- The descriptor matrix holds ``Gi[r][c]`` at ``[(3 r + c)*41 +: 41]``.
- Texel data holds, for lane ``l``, ``t00``, ``t10``, ``t01`` and ``t11`` at
  ``[l*128 + 0 +: 32]``, ``+32``, ``+64`` and ``+96``.
- Pixel kinds: 0 sample, 1 transparent, 2 poisoned, 3 off-frame.
- Sub-tile size: 0 for 8x8, 1 for 16x16, 2 for 32x32. ``sub_x`` and
  ``sub_y`` are the sub-tile origin in units of 8 pixels.

Streams
~~~~~~~

==============  ==============  ===================================================
stream          from, to        one transfer
==============  ==============  ===================================================
tile            sched, setup    one tile command: eye, band, tile column, last of
                                eye, last of band, the band's pose
plane           setup, fetch    one 64-byte plane-record burst address and its band
record          fetch, setup    one 16-byte record, in request order, with an error
                                flag for the whole burst
desc            setup, warp     one sub-tile descriptor with the tile's Gi
pair            warp, tcache    two horizontally adjacent pixels; ``px`` is even
fill            tcache, fetch   one line fill request: fill index, eye, band,
                                line coordinates
beat            fetch, tcache   one R beat of a fill (no ready): fill index, beat
                                index in the burst, data, error, last
texel           tcache, filter  one queue entry: one or two lanes with their four
                                texels, fractions, kind and poison
pixel           filter, wr      one or two filtered pixels with their position
retire          wr, sched       one band retired, with read and write error flags
==============  ==============  ===================================================

``first_of_eye`` marks the first descriptor and pair of each eye of each band,
where the cache clears its valid bits. ``last_of_tile`` marks the last
descriptor of a tile, and the pair or entry that carries the tile's last
pixel. ``last_of_band`` marks the same for the band's last tile.

A pair transfer carries ``px`` and ``py`` of its left pixel inside the tile.
When the cache splits a pair, the first entry has only lane 0 valid and the
second only lane 1, both with the pair's position, and ``last_of_tile`` and
``last_of_band`` go with the second.
