Itaipu-ATW interface
====================

This document gives everything that is seen at the block's ports: the
signals, the registers, the pose packet, the plane record and the layouts of
the source and output images in memory. Behaviour and arithmetic are in the
Itaipu-ATW specification.

Parameters
----------

=================  =======  ==============================================
parameter          default  range
=================  =======  ==============================================
AXI_DATA_WIDTH     128      64, 128 or 256
AXI_ADDR_WIDTH     40       32 to 64
MAX_READ_BURSTS    32       8 to 64
TCACHE_KB          32       16, 32 or 64
=================  =======  ==============================================

The ID width of every AXI channel is ``IDW = clog2(MAX_READ_BURSTS) + 1``.
The default build ships, and the performance targets apply to it.

Ports
-----

Every signal but the display timing inputs is synchronous to ``clk``.
``display_vsync``, ``display_line`` and ``display_rst_n`` are synchronous to
``display_clk``, which is unrelated to ``clk``. The engine sees a new display
line one ``display_clk`` cycle and at most four ``clk`` cycles after the edge
that carries it, as the specification's display timing crossing states.

Clock, reset, display timing and done
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================  ===  =====  ==========================================
signal                dir  width  meaning
====================  ===  =====  ==========================================
clk                   in   1      clock
rst_n                 in   1      synchronous reset, active low
display_clk           in   1      display controller's pixel clock, up to
                                  250 MHz
display_rst_n         in   1      reset of the display side, synchronous to
                                  display_clk, active low
display_vsync         in   1      one-cycle pulse at frame start, in
                                  display_clk
display_line          in   12     line being scanned, 0 in the vsync cycle,
                                  blanking lines included, in display_clk
band_done_valid       out  1      one-cycle pulse per retired band
band_done_band        out  6      band index within its frame
band_done_status      out  4      bit 0 stale, 1 late, 2 read error,
                                  3 write error
irq                   out  1      interrupt, level, active high
====================  ===  =====  ==========================================

APB4 slave
~~~~~~~~~~

``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``, ``s_apb_paddr[11:0]``,
``s_apb_pwdata[31:0]``, ``s_apb_pstrb[3:0]`` and ``s_apb_pprot[2:0]`` in;
``s_apb_prdata[31:0]``, ``s_apb_pready`` and ``s_apb_pslverr`` out. Every
access completes in its first access cycle, except a write to ``COMMIT``,
which is held with ``PREADY`` low until validation has finished (at most 8
wait states). ``PPROT`` is ignored. ``PSTRB`` selects the bytes written in every
writable register, write-one-to-clear and write-only registers included. ``PSLVERR`` is raised for an unmapped address, for a
write to a read-only register and for a read of a write-only register; such
an access changes nothing and a read returns 0. A write with ``PSTRB`` all zero
changes nothing, in a write-one-to-clear or write-only register as in any
other. Addresses are byte addresses of 32-bit registers, and ``paddr[1:0]``
is ignored.

Pose stream
~~~~~~~~~~~

``s_axis_pose_tvalid``, ``s_axis_pose_tdata[127:0]`` and
``s_axis_pose_tlast`` in; ``s_axis_pose_tready`` out. ``TREADY`` is high
except while the pose receiver is in reset.

======  ===========  ===================================================
beat    bits         field
======  ===========  ===================================================
0       15:0         quaternion w, signed Q1.15
0       31:16        quaternion x
0       47:32        quaternion y
0       63:48        quaternion z
0       79:64        translation x, signed, 0.1 mm
0       95:80        translation y
0       111:96       translation z
0       127:112      reserved, ignored
1       31:0         timestamp
1       127:32       reserved, ignored
======  ===========  ===================================================

``TLAST`` must be low on beat 0 and high on beat 1.

AXI4 master
~~~~~~~~~~~

The read channels carry ``m_axi_arid``, ``araddr``, ``arlen``, ``arsize``,
``arburst``, ``arcache``, ``arprot``, ``arvalid``, ``arready`` and
``m_axi_rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``, ``rready``. The
write channels carry ``m_axi_awid``, ``awaddr``, ``awlen``, ``awsize``,
``awburst``, ``awcache``, ``awprot``, ``awvalid``, ``awready``, ``m_axi_wdata``,
``wstrb``, ``wlast``, ``wvalid``, ``wready`` and ``m_axi_bid``, ``bresp``,
``bvalid``, ``bready``. Every prefix is ``m_axi_``.

- Every read is one aligned 64-byte INCR burst: ``ARSIZE`` is the full data
  width and ``ARLEN = 64 / (AXI_DATA_WIDTH / 8) - 1``.
- ``ARID`` is the fill-buffer index (0 to ``MAX_READ_BURSTS - 1``) for line
  fills and ``MAX_READ_BURSTS`` for plane records. At most
  ``MAX_READ_BURSTS`` reads are outstanding.
- ``RREADY`` may be low for a few cycles at a time. ``RDATA`` may interleave
  across IDs.
- Every write is an INCR burst of one output tile row at full data width,
  with ``AWID = 0``, all ``WSTRB`` bits set, and no burst crossing 4 KB.
- ``ARCACHE = AWCACHE = 0011`` and ``ARPROT = AWPROT = 000``.
- ``RRESP`` or ``BRESP`` SLVERR (10) or DECERR (11) is an error. EXOKAY is
  treated as OKAY.

Registers
---------

Offsets are in bytes. Reads of reserved bits return 0 and writes to them are
ignored. The configuration registers at 0x100 and above read back the shadow
set.

Control and status
~~~~~~~~~~~~~~~~~~

======  ====================  ======  ==========  =========================================
offset  name                  access  reset       fields
======  ====================  ======  ==========  =========================================
0x000   ID                    RO      0x41545701  block identifier and version
0x004   CTRL                  RW      0           0 ENABLE, 1 ABORT, 2 SOFT_RESET
0x008   STATUS                RO      0           1:0 STATE, 2 ABORT_DONE, 3 ARMED,
                                                  4 SET_DUE
0x00C   COMMIT                WO      0           0 GO
0x010   COMMIT_STATUS         RO      0           1:0 RESULT, 15:8 RULE, 16 RULE_EYE
0x014   LAST_BAND             RO      0           5:0 BAND, 11:8 STATUS, 31 VALID
0x018   LAST_TIMESTAMP        RO      0           timestamp of the last latched pose
0x020   IRQ_RAW               RW1C    0           one bit per source
0x024   IRQ_ENABLE            RW      0           one bit per source
0x028   IRQ_STATUS            RO      0           IRQ_RAW and IRQ_ENABLE
0x030   READ_ERROR_ADDR_LO    RO      0           first failing read address, bits 31:0
0x034   READ_ERROR_ADDR_HI    RO      0           bits 63:32
0x038   READ_ERROR_INFO       RO      0           5:0 BAND, 31 VALID
0x03C   WRITE_ERROR_ADDR_LO   RO      0           first failing write address, bits 31:0
0x040   WRITE_ERROR_ADDR_HI   RO      0           bits 63:32
0x044   WRITE_ERROR_INFO      RO      0           5:0 BAND, 31 VALID
0x048   ERROR_LOG_CLEAR       WO      0           0 READ, 1 WRITE
0x080   BANDS_DONE            RO      0           counter
0x084   BANDS_STALE           RO      0           counter
0x088   BANDS_LATE            RO      0           counter
0x08C   BANDS_DROPPED         RO      0           counter (overrun)
0x090   READ_ERRORS           RO      0           counter (poisoned bursts)
0x094   WRITE_ERRORS          RO      0           counter (failed write bursts)
0x098   POSES_ACCEPTED        RO      0           counter
0x09C   POSES_DROPPED         RO      0           counter (framing errors)
0x0A0   COUNTER_CLEAR         WO      0           write 1 to bit k clears counter k
======  ====================  ======  ==========  =========================================

- ``CTRL.ENABLE`` lets frames arm. ``CTRL.ABORT`` and ``CTRL.SOFT_RESET`` are
  written 1 to start the sequence and read 1 while it runs. Writing 0 to them
  has no effect. When ABORT and SOFT_RESET are written 1 together, the soft
  reset is performed. SOFT_RESET written 1 while an abort runs turns it into
  a soft reset, which raises SOFT_RESET_DONE and not ABORT_DONE. ABORT
  written 1 while a sequence runs is ignored, and so is either bit in a write
  that completes in the cycle a sequence ends. Abort clears ENABLE when it
  completes.
- ``STATUS.STATE``: 0 idle, 1 running (a band in flight or a frame armed),
  2 aborting, 3 soft reset. ``ABORT_DONE`` is set when an abort completes and
  cleared when ENABLE is written 1.
- ``COMMIT_STATUS.RESULT``: 0 none, 1 pending, 2 applied, 3 rejected. It
  describes the newest commit: pending while that set is pending or due, and
  applied once it is active. After a soft reset RESULT reads 0 until the
  next commit, even when a set committed before it becomes active. RULE is
  the number of the first failing validation rule and RULE_EYE its eye
  (0 left, 1 right) for a rejected set. RULE_EYE is 0 for rules 1 to 3.
- Counters are 32 bits, saturate at all ones, and are cleared by
  ``COUNTER_CLEAR`` (bit ``k`` for the counter at ``0x080 + 4 k``). An event
  in the cycle of its clear leaves the counter at that event's increment.
- The error logs keep the first failure after reset or after their clear.
  The logged address is the address of the failing burst (ARADDR or AWADDR).
  A read burst fails when its last beat arrives, so with interleaved data the
  first failure is the first failing burst to end. ``ERROR_LOG_CLEAR``
  returns the address and INFO words to 0.
- BANDS_STALE counts a band when it is latched stale, as the STALE interrupt
  does.
- BANDS_DROPPED counts bands. An overrun adds the active set's TB less the
  bands of the ending frame that had started, which includes a frame that
  was armed while a set was due.
- RULE and RULE_EYE read 0 unless RESULT is rejected. LAST_TIMESTAMP reads 0
  after a band that latched the identity pose because no pose had arrived.

Interrupts
~~~~~~~~~~

``irq`` is high while any bit of ``IRQ_STATUS`` is set. A source sets its
``IRQ_RAW`` bit whether or not it is enabled. Writing 1 clears a raw bit; an
event in the same cycle as its clear leaves the bit set.

===  ==================  =============================================
bit  source              set when
===  ==================  =============================================
0    BAND_DONE           a band retires
1    COMMIT_APPLIED      a set is copied into the active set
2    COMMIT_REJECTED     a commit fails validation
3    ABORT_DONE          an abort completes
4    SOFT_RESET_DONE     a soft reset completes
5    STALE               a band is latched stale
6    LATE                a band retires late
7    OVERRUN             unstarted bands are dropped at vsync
8    READ_ERROR          a read burst returns an error
9    WRITE_ERROR         a write burst returns an error
10   POSE_ERROR          a pose packet is dropped
===  ==================  =============================================

Shared configuration
~~~~~~~~~~~~~~~~~~~~

======  ============  ======  =====  ===========================================
offset  name          access  reset  fields
======  ============  ======  =====  ===========================================
0x100   OUT_SIZE      RW      0      11:0 WIDTH, 27:16 HEIGHT (output pixels)
0x104   TIMING        RW      0      11:0 ACTIVE_START, 21:16 BAND_LEAD
0x108   STALE_LIMIT   RW      0      31:0 age limit of the pose in cycles
======  ============  ======  =====  ===========================================

Eye configuration
~~~~~~~~~~~~~~~~~

The left eye's registers start at 0x200 and the right eye's at 0x300.

======  ==============  ======  =====  =========================================
offset  name            access  reset  fields
======  ==============  ======  =====  =========================================
+0x00   A00 to A22      RW      0      nine words at +0x00 to +0x20, row-major,
                                       signed, 16 fraction bits
+0x24   B00 to B22      RW      0      nine words at +0x24 to +0x44, row-major,
                                       signed, 28 fraction bits
+0x48   SRC_BASE_LO     RW      0      eye buffer base, bits 31:0
+0x4C   SRC_BASE_HI     RW      0      bits 63:32
+0x50   SRC_SIZE        RW      0      11:0 WIDTH, 27:16 HEIGHT (texels)
+0x54   SRC_PITCH       RW      0      31:0 bytes between block rows
+0x58   PLANE_BASE_LO   RW      0      plane-record array base, bits 31:0
+0x5C   PLANE_BASE_HI   RW      0      bits 63:32
+0x60   OUT_BASE_LO     RW      0      output image base, bits 31:0
+0x64   OUT_BASE_HI     RW      0      bits 63:32
+0x68   OUT_PITCH       RW      0      31:0 bytes between output rows
======  ==============  ======  =====  =========================================

Validation rules
~~~~~~~~~~~~~~~~

A commit checks the rules in this order and reports the first that fails.
Rules 4 to 9 are checked in order for the left eye, then in order for the
right eye.

====  ======================================================================
rule  condition for a valid set
====  ======================================================================
1     OUT_SIZE.WIDTH is a multiple of 8 from 8 to 1920
2     OUT_SIZE.HEIGHT is a multiple of 8 from 8 to 1080
3     TIMING.BAND_LEAD is from 1 to 32, and
      ACTIVE_START + HEIGHT is at most 4095
4     SRC_SIZE.WIDTH and HEIGHT are each from 2 to 2048
5     SRC_BASE is a multiple of 256, SRC_PITCH is a multiple of 256, at least
      ``256 ceil(WIDTH / 8)`` and below 2^20
6     ``SRC_BASE + SRC_PITCH ceil(HEIGHT / 8)`` is at most 2^AXI_ADDR_WIDTH
7     PLANE_BASE is a multiple of 64
8     ``PLANE_BASE + 64 ceil(TX / 4) TB`` is at most 2^AXI_ADDR_WIDTH
9     OUT_BASE and OUT_PITCH are multiples of 128, OUT_PITCH is at least
      ``4 OUT_SIZE.WIDTH`` and below 2^20, and
      ``OUT_BASE + OUT_PITCH OUT_SIZE.HEIGHT`` is at most 2^AXI_ADDR_WIDTH
====  ======================================================================

Software sequences
------------------

Start
~~~~~

#. Write the shared and both eyes' configuration registers.
#. Write 1 to ``COMMIT``. The access completes once validation is done.
   Read ``COMMIT_STATUS``: RESULT is 1 (pending) for a valid set and 3
   (rejected) otherwise, with RULE and RULE_EYE.
#. Write ``CTRL.ENABLE`` = 1. The first vsync after that arms a frame and
   applies the pending set, and COMMIT_APPLIED is raised.
#. Send poses on the pose stream. Each band raises BAND_DONE when its last
   write response has returned.

Change of configuration
~~~~~~~~~~~~~~~~~~~~~~~

Software writes the shadow set while the engine runs and commits it. The set
is applied at the first vsync whose cycle comes after the COMMIT access has
completed, as soon as no band is in flight, and COMMIT_APPLIED is raised. A
second commit before that vsync replaces the first. Software may reuse the
buffers of the old set after COMMIT_APPLIED.

Interrupt handling
~~~~~~~~~~~~~~~~~~

#. Read ``IRQ_STATUS``.
#. Handle each set source (for example read ``LAST_BAND`` for BAND_DONE, or
   the error logs for READ_ERROR and WRITE_ERROR).
#. Write the handled bits to ``IRQ_RAW`` to clear them. An event that comes in
   the cycle of the clear keeps its bit set, so no event is lost.

Abort and soft reset
~~~~~~~~~~~~~~~~~~~~

#. Write ``CTRL.ABORT`` = 1 (or ``CTRL.SOFT_RESET`` = 1).
#. Wait for ABORT_DONE (or SOFT_RESET_DONE), by interrupt or by polling
   ``STATUS.ABORT_DONE`` (or ``CTRL.SOFT_RESET`` reading 0). Every AXI
   transaction has completed by then.
#. After an abort, commit a new set if needed and write ``CTRL.ENABLE`` = 1.
   The engine starts at the next vsync. After a soft reset the configuration
   sets are kept, ENABLE is 0 and the counters and logs are clear.

Memory layouts
--------------

Plane record
~~~~~~~~~~~~

A record is 16 bytes, little-endian.

=====  ==============================================================
bytes  field
=====  ==============================================================
1:0    normal x, signed Q1.15
3:2    normal y
5:4    normal z
7:6    reserved, zero
11:8   rho, unsigned, inverse depth in units of 2^-40 per 0.1 mm
15:12  reserved, zero
=====  ==============================================================

Row ``b`` of the array holds the records of band ``b``, padded to a multiple
of four records; record ``tx`` of band ``b`` is at
``PLANE_BASE + 64 b ceil(TX / 4) + 16 tx``.

Source image
~~~~~~~~~~~~

The eye buffer is stored block-linear. A block is 8x8 texels in 256 bytes.
Blocks of a block row are consecutive, and block rows are ``SRC_PITCH`` bytes
apart. Inside a block, four 4x4 quadrants of 64 bytes follow in the order
(0,0), (1,0), (0,1), (1,1), and texels are row-major inside a quadrant. A
texel is RGBA8, with R in the lowest byte. Texel ``(x, y)`` is at:

.. code-block:: text

   SRC_BASE + (y >> 3) SRC_PITCH + (x >> 3) 256
            + y[2] 128 + x[2] 64 + y[1:0] 16 + x[1:0] 4

Output image
~~~~~~~~~~~~

The output is pitch-linear RGBA8: pixel ``(X, Y)`` is at
``OUT_BASE + Y OUT_PITCH + 4 X``. Only pixels inside ``OUT_SIZE`` are
written, each exactly once per band.

Meeting requests
----------------

- A COMMIT write that completes in the vsync cycle stays pending until the
  following vsync. A COMMIT write that completes in the cycle before vsync is
  moved to the due set at that vsync.
- A shadow write cannot meet a commit, because the COMMIT access holds the
  bus until validation is done.
- A pose packet whose last beat is accepted in a band's latch cycle belongs
  to the next band.
- An interrupt or counter event in the cycle of its clear leaves the bit set
  or the counter at the event's increment.
- ENABLE written 0 in a band's latch cycle does not stop that band.
- An abort or soft reset written while a band is in flight lets the band's
  issued AXI transactions complete, and that band never reports done.
- Read data returns in any order across IDs; the order in which fills of
  different IDs complete does not affect any output.
- Write responses return in order for the single AWID.
