Lens corrector interface
========================

The lens corrector (``atw_ldc_top``) reads one eye's frame from memory,
resamples R, G and B through a distortion mesh and sends the panel's pixels
as a video stream. This document gives what is seen at its ports: the
signals, the registers, the mesh record, the layouts in memory and the
software sequences. Behaviour and arithmetic are in the lens corrector
specification.

Parameters
----------

=================  =======  ==============================================
parameter          default  range
=================  =======  ==============================================
AXI_DATA_WIDTH     128      64, 128 or 256
AXI_ADDR_WIDTH     40       32 to 64
MAX_READ_BURSTS    32       8 to 64
CACHE_ROWS         16       8, 16 or 32
=================  =======  ==============================================

The read ID is ``IDW = clog2(MAX_READ_BURSTS) + 1`` bits wide. The default
build ships and the targets apply to it.

Ports
-----

APB, AXI and ``irq`` are synchronous to ``clk``. ``display_vsync`` and the
video stream are synchronous to ``display_clk``, which is unrelated to
``clk``.

Clocks, resets, timing and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  ===  =====  ===========================================
signal              dir  width  meaning
==================  ===  =====  ===========================================
clk                 in   1      clock of everything but the output side
rst_n               in   1      synchronous reset of the clk side, active
                                low, of any length, which also resets the
                                display side's ends of the crossings
display_clk         in   1      panel pixel clock, up to 250 MHz
display_rst_n       in   1      synchronous reset of the display side, in
                                display_clk, active low, of any length,
                                shared with the stream's consumer, which
                                also resets the clk side's ends of the
                                crossings and cuts a frame in flight
display_vsync       in   1      one-cycle pulse at frame start, in
                                display_clk
irq                 out  1      interrupt, level, active high, in clk
==================  ===  =====  ===========================================

APB4 slave
~~~~~~~~~~

``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``, ``s_apb_paddr[11:0]``,
``s_apb_pwdata[31:0]``, ``s_apb_pstrb[3:0]`` and ``s_apb_pprot[2:0]`` in;
``s_apb_prdata[31:0]``, ``s_apb_pready`` and ``s_apb_pslverr`` out.

- Every access completes in its first access cycle, except a write to
  ``COMMIT``, which is held with ``PREADY`` low until validation has
  finished (at most 8 wait states).
- ``PSLVERR`` is raised for an unmapped address, a write to a read-only
  register and a read of a write-only register. Such an access changes
  nothing, and a read returns 0.
- ``PSTRB`` selects the bytes written in every writable register,
  write-one-to-clear and write-only registers included. ``PSTRB`` all zero
  changes nothing.
- ``PPROT`` is ignored, and so is ``paddr[1:0]``.
- ``PREADY`` is low while ``rst_n`` is low.

AXI4 read master
~~~~~~~~~~~~~~~~

``m_axi_arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arcache``,
``arprot``, ``arvalid`` out and ``arready`` in; ``m_axi_rid``, ``rdata``,
``rresp``, ``rlast``, ``rvalid`` in and ``rready`` out. There are no write
channels.

- Every read is one aligned 64-byte INCR burst. ``ARSIZE`` is the full data
  width and ``ARLEN = 64 / (AXI_DATA_WIDTH / 8) - 1``. No burst crosses
  4 KB.
- ``ARID`` is the fill-buffer entry (0 to ``MAX_READ_BURSTS - 1``) for
  source lines and ``MAX_READ_BURSTS`` for mesh bursts. At most
  ``MAX_READ_BURSTS`` reads of both kinds are outstanding.
- ``RDATA`` may interleave across IDs. ``RREADY`` is low at every clock
  edge with ``rst_n`` low and in the first cycle after ``rst_n`` or a soft
  reset ends, when no read can be outstanding, and high otherwise.
- ``ARCACHE = 0011`` and ``ARPROT = 000``.
- ``RRESP`` SLVERR (10) or DECERR (11) is an error. EXOKAY is treated as
  OKAY.
- ``ARVALID`` is low at every clock edge with ``rst_n`` low. ``rst_n`` must
  not be asserted while a burst is outstanding unless the memory is reset
  with it. ``display_rst_n`` may come at any time, and reads in flight then
  complete as usual.

Video stream
~~~~~~~~~~~~

=======================  ===  =====  ======================================
signal                   dir  width  meaning
=======================  ===  =====  ======================================
m_axis_video_tvalid      out  1      a pixel is presented
m_axis_video_tready      in   1      the consumer takes it
m_axis_video_tdata       out  24     R in 7:0, G in 15:8, B in 23:16
m_axis_video_tuser       out  1      start of frame, first pixel only
m_axis_video_tlast       out  1      last pixel of a line
=======================  ===  =====  ======================================

One pixel is carried per beat, in raster order. A complete frame is
``OUT_SIZE.HEIGHT`` lines of ``OUT_SIZE.WIDTH`` pixels, the first with
``TUSER``. A frame that was cut short ends early, and the next frame begins
with ``TUSER``. The consumer resynchronizes on ``TUSER``. ``TVALID`` is low
while ``display_rst_n`` is low, which must reset the consumer too. Once
raised, ``TVALID`` stays high with its payload until ``TREADY``, also across
``rst_n``. A beat already presented when ``rst_n`` reaches the display side
completes, and no new beat follows until a frame that starts after the
reset. The lens corrector specification times ``TVALID`` around each reset
under Clocks and resets.

Registers
---------

Offsets are in bytes. Reads of reserved bits return 0 and writes to them are
ignored. The configuration registers at 0x100 and above read back the
shadow set.

Control and status
~~~~~~~~~~~~~~~~~~

======  ====================  ======  ==========  ================================================
offset  name                  access  reset       fields
======  ====================  ======  ==========  ================================================
0x000   ID                    RO      0x4C444301  block identifier and version
0x004   CTRL                  RW      0           0 ENABLE, 1 ABORT, 2 SOFT_RESET
0x008   STATUS                RO      0           1:0 STATE, 2 ABORT_DONE, 3 SET_DUE,
                                                  4 SET_PENDING
0x00C   COMMIT                WO      0           0 GO
0x010   COMMIT_STATUS         RO      0           1:0 RESULT, 15:8 RULE
0x014   LAST_FRAME            RO      0           0 LATE, 1 READ_ERROR, 2 MESH_ERROR,
                                                  31 VALID
0x020   IRQ_RAW               RW1C    0           one bit per source
0x024   IRQ_ENABLE            RW      0           one bit per source
0x028   IRQ_STATUS            RO      0           IRQ_RAW and IRQ_ENABLE
0x030   READ_ERROR_ADDR_LO    RO      0           first failing line address, 31:0
0x034   READ_ERROR_ADDR_HI    RO      0           bits 63:32
0x038   READ_ERROR_INFO       RO      0           31 VALID
0x03C   MESH_ERROR_ADDR_LO    RO      0           first failing mesh address, 31:0
0x040   MESH_ERROR_ADDR_HI    RO      0           bits 63:32
0x044   MESH_ERROR_INFO       RO      0           31 VALID
0x048   ERROR_LOG_CLEAR       WO      0           0 READ, 1 MESH
0x080   FRAMES_DONE           RO      0           counter
0x084   FRAMES_LATE           RO      0           counter (cut frames)
0x088   READ_ERRORS           RO      0           counter (line bursts with an error)
0x08C   MESH_ERRORS           RO      0           counter (mesh bursts with an error)
0x090   SOURCE_BYTES          RO      0           counter (64 per line burst, at its AR handshake)
0x094   MESH_BYTES            RO      0           counter (64 per mesh burst, at its AR handshake)
0x0A0   COUNTER_CLEAR         WO      0           write 1 to bit k clears counter k
======  ====================  ======  ==========  ================================================

- ``CTRL.ENABLE`` lets frames start. ``CTRL.ABORT`` and ``CTRL.SOFT_RESET``
  are written 1 to start the sequence and read 1 while it runs. Writing 0 to
  them has no effect. When both are written 1 together, the soft reset is
  performed. An abort clears ENABLE when it completes.
- ``STATUS.STATE``: 0 idle, 1 running (a frame in flight), 2 draining (a cut
  frame or an abort), 3 soft reset. ``ABORT_DONE`` is set when an abort
  completes and cleared when ENABLE is written 1. ``SET_DUE`` and
  ``SET_PENDING`` show the due and pending sets.
- ``COMMIT_STATUS.RESULT``: 0 none, 1 pending, 2 applied, 3 rejected. It
  describes the newest commit, which is pending while its set is pending or
  due and applied once it is active. RULE is the number of the first
  failing validation rule of a rejected set, and 0 otherwise.
- ``LAST_FRAME`` describes the newest frame that ended, normally or by a
  cut. LATE marks a cut frame. READ_ERROR and MESH_ERROR mark a frame during
  which a line or mesh burst returned an error. A frame ended by an abort or
  soft reset is neither described nor counted.
- Counters are 32 bits, saturate at all ones, and are cleared by
  ``COUNTER_CLEAR`` (bit ``k`` for the counter at ``0x080 + 4 k``). An event
  in the cycle of its clear leaves the counter at that event's increment.
- The error logs keep the first failure after reset or after their clear,
  with the ``ARADDR`` of the failing burst. A burst fails when its last beat
  arrives, so with interleaved data the first failure is the first failing
  burst to end, which the error counters also count. ``ERROR_LOG_CLEAR`` returns the
  address and INFO words to 0.

Interrupts
~~~~~~~~~~

``irq`` is high while any bit of ``IRQ_STATUS`` is set. A source sets its
``IRQ_RAW`` bit whether or not it is enabled. Writing 1 clears a raw bit,
and an event in the same cycle as its clear leaves the bit set.

===  ==================  ==================================================
bit  source              set when
===  ==================  ==================================================
0    FRAME_DONE          the last pixel of a frame is in the output FIFO
1    COMMIT_APPLIED      a set becomes active
2    COMMIT_REJECTED     a commit fails validation
3    ABORT_DONE          an abort completes
4    SOFT_RESET_DONE     a soft reset completes
5    LATE_FRAME          a frame in flight is cut
6    READ_ERROR          a line burst returns an error
7    MESH_ERROR          a mesh burst returns an error
===  ==================  ==================================================

Configuration
~~~~~~~~~~~~~

======  ==============  ======  =====  ==========================================
offset  name            access  reset  fields
======  ==============  ======  =====  ==========================================
0x100   SRC_BASE_LO     RW      0      source frame base, bits 31:0
0x104   SRC_BASE_HI     RW      0      bits 63:32
0x108   SRC_PITCH       RW      0      19:0 bytes between source rows
0x10C   SRC_SIZE        RW      0      11:0 WIDTH, 27:16 HEIGHT (texels)
0x110   OUT_SIZE        RW      0      11:0 WIDTH, 27:16 HEIGHT (pixels)
0x114   MESH_BASE_LO    RW      0      mesh base, bits 31:0
0x118   MESH_BASE_HI    RW      0      bits 63:32
0x11C   MESH_PITCH      RW      0      19:0 bytes between mesh rows
0x120   MESH_GRID       RW      0      6:0 SPACING (pixels)
0x124   ERROR_COLOUR    RW      0      23:0 colour of poisoned pixels, R in 7:0
======  ==============  ======  =====  ==========================================

``CTRL.ENABLE`` and ``IRQ_ENABLE`` are written directly and act at once,
as in the engine. Every other setting goes through the commit.

Validation rules
~~~~~~~~~~~~~~~~

A commit checks the rules in this order and reports the first that fails.
``S`` is the grid spacing, ``NX = ceil(OUT_SIZE.WIDTH / S) + 1`` the points
per mesh row and ``NY = ceil(OUT_SIZE.HEIGHT / S) + 1`` the mesh rows.

====  ======================================================================
rule  condition for a valid set
====  ======================================================================
1     SRC_SIZE.WIDTH and HEIGHT are each from 1 to 2048
2     SRC_BASE and SRC_PITCH are multiples of 64, and SRC_PITCH is at least
      ``64 ceil(SRC_SIZE.WIDTH / 16)``
3     ``SRC_BASE + SRC_PITCH SRC_SIZE.HEIGHT`` is at most 2^AXI_ADDR_WIDTH
4     OUT_SIZE.WIDTH and HEIGHT are each from 1 to 2048
5     MESH_GRID.SPACING is 16, 32 or 64
6     MESH_BASE and MESH_PITCH are multiples of 64, and MESH_PITCH is at
      least ``64 ceil(NX / 4)``
7     ``MESH_BASE + MESH_PITCH NY`` is at most 2^AXI_ADDR_WIDTH
====  ======================================================================

Memory layouts
--------------

Source frame
~~~~~~~~~~~~

The source is pitch-linear RGBA8, the layout the engine writes. Texel
``(x, y)`` is at ``SRC_BASE + y SRC_PITCH + 4 x``, with R in the lowest
byte, then G, B and A. Alpha is not read into the result. The corrector
reads the source in 64-byte lines of 16 texels, line ``(r, c)`` at
``SRC_BASE + r SRC_PITCH + 64 c``, and never outside the rows
``0`` to ``HEIGHT - 1`` and the lines that hold columns ``0`` to
``WIDTH - 1``.

Mesh
~~~~

The mesh holds ``NY`` rows of ``NX`` points. Point ``(i, j)`` is at
``MESH_BASE + j MESH_PITCH + 16 i``, and maps output pixel ``(S i, S j)``.
A point is a 16-byte record, little-endian, bit 0 being bit 0 of its first
byte.

========  =========================================================
bits      field
========  =========================================================
23:0      GX, G source x, signed, 8 fraction bits
31:24     reserved
55:32     GY, G source y, signed, 8 fraction bits
63:56     reserved
75:64     RX, R offset from GX, signed, 8 fraction bits
79:76     reserved
91:80     RY, R offset from GY
95:92     reserved
107:96    BX, B offset from GX
111:108   reserved
123:112   BY, B offset from GY
127:124   reserved
========  =========================================================

GX and GY cover -32768 to +32767.996 texels, and the offsets -8 to
+7.996 texels. Reserved bits are ignored. A mesh row is read in
``ceil(NX / 4)`` bursts of 64 bytes, so the bytes after the row's last
point up to the burst's end are read and ignored.

Software sequences
------------------

Start
~~~~~

#. Write the configuration registers.
#. Write 1 to ``COMMIT``. The access completes once validation is done.
   Read ``COMMIT_STATUS``: RESULT is 1 for a valid set and 3 with RULE
   otherwise.
#. Write ``CTRL.ENABLE`` = 1. At the next vsync the set becomes active,
   COMMIT_APPLIED is raised and the first frame starts.

Change of configuration
~~~~~~~~~~~~~~~~~~~~~~~

Software writes the shadow set while frames run and commits it. The set
becomes active at the first vsync whose cycle comes after the COMMIT access
has completed, once the frame in flight has ended or been cut, and
COMMIT_APPLIED is raised. A second commit before that vsync replaces the
first. Software may reuse the buffers of the old set after COMMIT_APPLIED.

Abort and soft reset
~~~~~~~~~~~~~~~~~~~~

#. Write ``CTRL.ABORT`` = 1 (or ``CTRL.SOFT_RESET`` = 1).
#. Wait for ABORT_DONE (or SOFT_RESET_DONE), by interrupt or by polling
   ``STATUS.ABORT_DONE`` (or ``CTRL.SOFT_RESET`` reading 0). No read is
   outstanding on AXI by then.
#. After an abort, commit a new set if needed and write ``CTRL.ENABLE`` = 1.
   Frames start again at the next vsync. After a soft reset the
   configuration sets, ``IRQ_ENABLE`` and ``STATUS.ABORT_DONE`` are kept,
   ENABLE is 0, and the counters, logs, LAST_FRAME and the other interrupt
   bits are clear.

Meeting requests
----------------

- A COMMIT access that completes in the cycle of the synchronized vsync
  stays pending until the following vsync. One that completes in the cycle
  before moves to the due set at that vsync.
- A second vsync that comes before the due set has become active (the cut
  of a late frame still draining) moves a newer pending set over the due
  set.
- A shadow write cannot meet a commit, because the COMMIT access holds the
  bus until validation is done.
- An interrupt or counter event in the cycle of its clear leaves the bit set
  or the counter at the event's increment. An error in the cycle of its log's
  clear is logged.
- A line or mesh error in the cycle of a frame's start counts for that frame
  in LAST_FRAME, and one after the frame's end for none.
- ABORT and SOFT_RESET written together perform the soft reset. Either
  written 1 while one of them runs is ignored. A write is judged by the
  state in its setup cycle, as a read of CTRL shows it, so a write that
  completes in the cycle a sequence ends is ignored too.
- ENABLE written 1 in the cycle an abort or a soft reset completes stays 0.
- A vsync during an abort or soft-reset drain is taken when the drain ends.
  Its due set becomes active, and no frame starts because ENABLE is then 0.
- Read data returns in any order across IDs, and the order in which fills
  of different IDs complete does not affect any output.
- Two lines that one pixel needs in the same directory slot, or more missing
  lines than free fill entries, make the pixel take two or three internal
  entries. The output is the same, only later.
- A ``display_vsync`` that comes while a beat is presented lets that beat
  complete, and then discards pixels up to the next start of frame.
