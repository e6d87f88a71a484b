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
  while atw_setup is empty, the start rule fixes it: it is the first cycle of
  the start line (the cycle after vsync for start line 0). In these tests the
  band's first plane-record read follows that cycle by 6 or 7 cycles, and we
  use the read as the start of a band wherever the latch cannot be fixed.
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
pose_in_latch_cycle       last beat of a new pose accepted 3 cycles       Band scheduling and the late latch;
                          before to 3 cycles after band 0's latch cycle,  interface, Meeting requests
                          one frame per offset; the band uses the new
                          pose only when it was accepted before the
                          latch cycle, and band 1 always uses it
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
                          band reads records before line ``68 + 32 b``,   Write path and retirement
                          each starts within 64 cycles of it, left eye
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
commit_in_vsync_cycle     ``COMMIT`` completing in the vsync cycle        Configuration and commit; interface,
                          applies one vsync later, completing the cycle   Meeting requests
                          before applies at that vsync
rearm_64                  five back-to-back frames with changes of        Configuration and commit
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
                                       cycle before it is used, in it is not)
pose accepted 300 cycles before setup  used by every band (target met)
re-arm after a committed change        2 cycles (limit 64), for each of the
                                       three changes
first record read after the latch      6 or 7 cycles
band 0 under 1080p timing              done at line 28 against a deadline at
                                       line 41
=====================================  =========================================

``commit_status_newest`` fails: once the valid set becomes active,
``COMMIT_STATUS`` reads applied, although the newest commit was rejected.
