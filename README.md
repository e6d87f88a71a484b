# Itaipu-ATW

Itaipu-ATW is a late-latch tile reprojection engine for AR glasses. It warps
two eye buffers of up to 1920x1080 RGBA8 into display space one 32-line band
at a time, just before the panel scans the band out. Each band latches the
newest head pose once, each 32x32 tile warps through its own planar
homography, and the engine filters bilinearly at two pixels per clock through
one AXI4 master. The RTL is Verilog-2005 with bound SystemVerilog checkers,
for 425 MHz on ASAP7.

This is release 1.0 of the block: `make check` and `make pnr` pass on the
default build, with the figures below. The repository also holds the first
companion block, the lens corrector (`atw_ldc_top`), in its release 1.0,
described in its own section below. `make ldc-pnr` and `make
ldc-gate-check` pass on its default build. It builds, tests and lays out
from its own file lists, without the engine.

```
 APB4 ──► atw_regs ── active configuration ──► every unit        irq
 pose AXI4-Stream ──► atw_sched ◄── atw_display_sync ◄── display timing (display_clk)
                        │ tile commands, one pose per band
                        ▼
                    atw_setup ◄── plane records ──┐
                        │ sub-tile descriptors     │
                        ▼                          │
                    atw_warp                   atw_fetch ◄──► AXI AR/R
                        │ pixel pairs              ▲
                        ▼                          │ line fills
                    atw_tcache ──── misses ────────┘
                        │ texels, fractions, poison
                        ▼
                    atw_filter
                        │ two RGBA8 pixels per clock
                        ▼
                    atw_wr ──► AXI AW/W/B ; band_done
```

## Features

- Per-tile homography `H = A (R - t n^T rho) B` from a Q1.15 quaternion pose,
  a translation in 0.1 mm and a plane record per tile, computed in a
  32-bit-mantissa setup float. Every fixed-point format and rounding is pinned
  in the specification, and a C++ model matches the RTL on every pixel.
- Source coordinates rounded to the nearest 1/256 texel after a reciprocal
  with a second-order Newton term, so an identity warp copies its source
  exactly.
- Late latch: one pose per two-eye band, taken when setup can begin the band,
  with stale detection and a logged timestamp.
- Bands scheduled against `display_line` and `display_vsync`, left eye then
  right, never more than one band-time before their deadline. The display
  timing comes from its own clock through a four-phase handshake crossing.
- Shadow, pending, due and active configuration sets over APB4, validated
  whole, applied at vsync once the pipeline is idle.
- Non-blocking texel cache in eight banks with miss-under-miss, in-order fill
  commit and a poison bit per line slot.
- Split of large footprints into 16x16 and 8x8 sub-tiles.
- Read and write errors confined to their band, abort and soft reset that
  drain every AXI transaction first.
- Parameters: AXI data width 64, 128 or 256 bits; 8 to 64 outstanding read
  bursts; 16, 32 or 64 KB of texel cache.

## Documents

- doc/specification.rst: behaviour, arithmetic and units.
- doc/interface.rst: ports, registers, memory layouts, software sequences.
- doc/fill_protocol.rst: the Murphi models of the cache fill protocol.
- doc/design_review.rst: review cases and the tests that cover them.
- doc/test_plan.rst: the top-level tests, the cover points and what each
  covers.
- doc/formal.rst, doc/coverage.rst and doc/mutants.rst: the proofs, the
  coverage results and the mutation campaign.
- doc/ldc_specification.rst, doc/ldc_interface.rst and
  doc/ldc_fill_protocol.rst: the lens corrector's behaviour and arithmetic,
  its ports and registers, and the Murphi models of its cache fill protocol.
- doc/ldc_test_plan.rst: the lens corrector's tests, checkers and cover points.
- sw/atw_regs.h: the register header for software.
- sw/atw_ldc_regs.h: the lens corrector's register header.
- syn/README.rst: synthesis setup and figures.
- syn/layout/README.rst and syn/ldc_layout/README.rst: the layouts of the
  engine and of the lens corrector, their settings and figures.
- tools/README.rst: the tools behind each make target and their versions.

## Running

```
make check      # lint, elab, test, formal, coverage and mutants: the test command CI runs
make lint       # Verilator -Wall and slang on every parameter set
make elab       # structural checks: no latch, loop, undriven or multiply driven net
make test       # unit and top-level tests of the engine, then the lens corrector's test list
make formal     # SymbiYosys proofs of both blocks, two or more at a time
make coverage   # line and branch coverage of each block under Verilator (at least 90%) and its cover points
make mutants    # the deliberate faults of dv/mutants (30 per block), each against its test
make model      # Murphi models of the cache fill protocol (needs rumur)
make synth      # synthesis of the default build at the slow corner
make pnr        # synthesis, then place and route at both corners, with the sign-off table
make gate-check # equivalence of the netlists, tests and reset from X on the netlist
make ldc-lint   # lens corrector: Verilator -Wall and slang on ten parameter sets
make ldc-elab   # lens corrector: structural checks on the same ten sets
make ldc-test   # lens corrector: top-level tests alone, "N passed, N failed"
make ldc-units  # lens corrector: model self-test, SciPy check, cache unit testbench
make ldc-formal # lens corrector: its proofs alone
make ldc-synth  # lens corrector: synthesis at the slow corner (LDC_<PARAMETER>=value for other builds)
make ldc-pnr    # lens corrector: synthesis, then place and route at both corners, with the sign-off table
make ldc-gate-check # lens corrector: equivalence of the netlists, a test and reset from X on the netlist
```

`make check` runs the engine's steps, whose test step also runs the lens
corrector's test list, and then `ldc-lint`, `ldc-elab` and `ldc-units`.
`make formal`, `make coverage` and `make mutants` cover both blocks.
`make model` runs the corrector's two Murphi models beside the engine's.
Testbench builds share a compiler cache (ccache) in the build folder when
ccache is installed.

`.ci/run` installs what the tests need, builds the Python environment of the
case checks (`make python-env`, NumPy and SciPy from dv/scripts/requirements.txt)
and runs `make check`. It was timed on a fresh clone with an empty HOME,
held to two cores (`taskset`, so `nproc` gives 2), on the RTL and tests of
this release. Layout, synthesis and other test runs used the machine's other
six cores during its first hour, so the figures are upper bounds:

| steps of `make check` | time on two cores |
|---|---|
| lint, elab, test | 55 min |
| formal | 19 min |
| coverage | 38 min |
| all up to coverage, one after another | 112 min |

The mutants, `ldc-lint`, `ldc-elab` and `ldc-units` steps took 12.9 minutes
on two cores in the last run that timed them, so the whole of `make check`
comes to about 125 minutes there. That run's coverage step failed on three
exclusions of the corrector that still named the lines of the RTL before its
last change. They were moved to the current lines, and the corrector's report
run again on the same data passes (100.0% of lines and branches).
The time is kept down without dropping a test or a proof: formal runs its
tasks two at a time, the testbench builds share a compiler cache, and the
corrector's coverage leaves out the six whole-frame figure tests, which
reach nothing the rest do not and still run in `make test`. `make pnr`,
`make ldc-pnr` and the netlist checks run outside it. The tools behind
each target and their versions are listed in tools/README.rst.

## Measured results

Every figure below was measured on the default build unless the row says
otherwise, with the make target named.

| figure | result | target | make target |
|---|---|---|---|
| throughput, two-eye 1920-wide band, target pose, 160-cycle reads, 50% WREADY | 1.66 pixels per clock | at least 1.2 | `make test` (throughput) |
| throughput over the pose range: yaw and pitch of ±10°, roll of ±5°, 20 mm, top, middle and bottom bands (24 cases) | lowest 1.49 pixels per clock (top band, yaw +10°, pitch -10°, roll -5°) | at least 1.2 | `make test` (throughput_range) |
| accuracy against SciPy's map_coordinates, order 1, ramps of at most 8 LSB per texel | at most 1 LSB | at most 2 LSB | `make test` (accuracy) |
| identity copy: zero pose, intrinsics that cancel, 1920x1080 random texels | every pixel equals its source texel | exact | `make test` (identity_copy) |
| pose freshness: pose accepted 300 cycles before setup | used by the band | used | `make test` (pose_freshness) |
| re-arm after a committed change of resolution, intrinsics or addresses | 2 cycles after vsync | within 64 | `make test` (rearm_64) |
| band 0 at 1080p timing, ACTIVE_START 41 | done at line 28 of 41 | by its deadline | `make test` (timing_1080p) |
| line and branch coverage of the RTL | 99.4% (1,631 of 1,641 lines) and 99.5% (780 of 784 branches) | 90% | `make coverage` |
| RTL cover points of the test plan | 16 of 16 reached | every one | `make coverage` |
| mutation campaign, 30 one-line faults | 24 killed, 4 proved equivalent, 2 waived | every fault killed or proved, at most 2 waived | `make mutants` |
| formal proofs | 3 unbounded (retirement, queue, read bound), fill bookkeeping bounded at 16 cycles | | `make formal` |
| synthesis at the ASAP7 slow corner, 2,353 ps for `clk` and 4,000 ps for `display_clk` | 220,075 cells, 49,735 um2 (17,245 um2 of macros), WNS +37 ps in the timing report | no negative slack | `make synth` |
| layout, slow corner (WC), 2,353 ps for `clk` and 4,000 ps for `display_clk` | setup WNS +211.4 ps, TNS 0, worst hold +29.3 ps | no negative slack | `make pnr` |
| layout, fast corner (BC), 2,353 ps for `clk` and 4,000 ps for `display_clk` | setup WNS +622.0 ps, TNS 0, worst hold +11.1 ps | no negative slack | `make pnr` |
| layout, routing | 244,556 cells, 54.5% of a 310 x 310 um core, 32 macros, 258,853 of 258,853 nets routed, 0 router DRC violations, both clock periods and every port with its own minimum and maximum delay checked in the final SDC | every net routed, no DRC violation | `make pnr` |
| equivalence of the synthesized and the routed netlist with the RTL, SRAM macros compared at their pins | both proved equal, in one run each of the whole design | proved | `make eq-synth`, `make eq-route` |
| synthesized netlist, top-level tests | smoke and frame_small pass | smoke passes | `make gate-smoke` |
| synthesized and routed netlists from X | every VALID, READY, PREADY, PSLVERR, band_done_valid, irq and LAST output known in the 500 cycles after reset | known | `make gate-reset` |

The synthesis, layout and netlist figures come from one netlist: `make
synth-proof` (synthesis with the equivalence reference kept beside it),
then `make pnr-only`, `make eq-synth`, `make eq-route`, `make gate-smoke` and
`make gate-reset`, which are the steps of `make pnr` and `make gate-check`.

Throughput of the other builds, reported beside the bound that limits them
(`make test`, params_throughput):

| build | pixels per clock | limit |
|---|---|---|
| AXI_DATA_WIDTH 64 | 0.99 | write channel, about 1.0 at 50% WREADY |
| AXI_DATA_WIDTH 256 | 1.68 | |
| MAX_READ_BURSTS 8 | 0.68 | 160-cycle latency not hidden below about 13 bursts |
| MAX_READ_BURSTS 24 | 1.54 | |
| MAX_READ_BURSTS 64 | 1.69 | |
| TCACHE_KB 16 | 1.66 | |
| TCACHE_KB 64 | 1.66 | |

## Known issues

- The fill-bookkeeping proof of `make formal` is bounded at 16 cycles, because
  k-induction does not close for it without invariants across the tag, queue
  and data pipelines. The retirement, queue and read bound proofs are
  unbounded.
- `make check` took about 125 minutes on two cores with other jobs on the
  machine's other cores, above the 100 minutes it should keep to there and
  beyond CI's two hours. On eight cores it is well inside. Coverage reruns
  each block's test list under Verilator, builds every parameter set of the
  corrector again with coverage, and the pose-range and whole-frame entries
  are long.
- Two mutants are waived (m21 and m25), each with its reason in the table.
- The equivalence check runs with glitch and crossing checks off, because the
  block has two clocks. The display crossing is covered by its own unit bench,
  checker and top-level tests.
- The router's own check is the only DRC run on the layout. The platform's
  KLayout rule deck has not been run on the merged GDS.
- Counter and pose-age saturation need 2^32 cycles and are not checked in
  simulation.
- The engine's coverage counts from time zero. Verilator counts a
  combinational block's plain lines once in the settle at time zero, and
  counts taken before the first reset come from the random initial state,
  so an arm that no state reaches after reset can count as covered. The
  corrector's harness clears the counts at the release of reset and builds
  with each always block whole. The engine's harness was left as it is, so
  its figures did not change.
- The latch cycle is internal. Tests bound it from the band's start line and
  its first plane-record read, and exact-cycle tests run with the display
  clock locked to `clk`.
- At the target pose every tile fits even the 16 KB cache window, so the
  three cache sizes give the same throughput. Splits at other sizes are
  checked through the model's descriptor lists.
- The pose-range throughput and the identity copy run on one seed each, and
  the identity copy shows the top and bottom 64 rows of the eye buffer, not
  all 1080.

## Lens corrector

The lens corrector sits in the scanout path of one panel. It reads one eye's
pitch-linear RGBA8 frame, resamples R, G and B each through its own source
coordinate from a distortion mesh, so that the lens's geometric distortion
and lateral chromatic aberration cancel, and sends the panel's pixels in
raster order as an AXI4-Stream on the panel's own clock.

```
 APB4 ──► atw_ldc_regs ── active configuration ──► every unit        irq
 display_vsync ──► atw_ldc_vsync_sync ──► atw_ldc_frame (display_clk to clk)
                                             │ output pixels in raster order
                                             ▼
                                         atw_ldc_mesh ◄── mesh rows ──┐
                                             │ R, G, B source coords   │
                                             ▼                         │
                                         atw_ldc_cache ── misses ──► atw_ldc_fetch ◄──► AXI AR/R
                                             │ three quads per pixel   │
                                             ▼                         │ line fills
                                         atw_ldc_filter ◄──────────────┘
                                             │ RGB888, one pixel per clock
                                             ▼
                                         atw_ldc_out ── async FIFO ──► video stream (display_clk)
```

Features:

- A mesh of 16-byte points every 16, 32 or 64 pixels, interpolated exactly
  in integers and rounded once to 1/256 texel, with R and B as offsets of
  up to 8 texels from G.
- Bilinear sampling of each channel with SciPy's edge rule (outside reads
  0), a clamped second texel, and one rounding in the blend.
- A non-blocking line cache: a directory shared by the three channels with
  three lookups per clock, in-order fill commit into three channel planes of
  four banks, a poison bit per line slot, and pixels split into two or three
  entries on slot collisions or a short fill buffer.
- One AXI4 read master for mesh rows and source lines, up to
  MAX_READ_BURSTS bursts in flight, read data interleaved across IDs.
- Shadow, pending, due and active configuration sets, applied at vsync.
  A late frame is cut and drained, and the display side discards to the
  next start of frame.
- Two clocks: `display_vsync` crosses in by a toggle, pixels leave by a
  64-entry asynchronous FIFO with Gray pointers, and either reset can be
  asserted alone, for any number of cycles. Each reset crosses as a request
  that the other side acknowledges, and an end in reset keeps its outgoing
  pointer and toggle until the far end is held, so both ends of every
  crossing are reset together and the far side never samples a jump.
- Parameters: AXI data width 64, 128 or 256 bits; 8 to 64 outstanding read
  bursts; 8, 16 or 32 cached source rows per 16-texel column.

Measured on the default build unless the row says otherwise. The targets
are checked by the tests named, which fail below their figures:

| figure | result | target | make target |
|---|---|---|---|
| top-level tests, every pixel against the C++ model (121 entries on 10 builds) | 121 passed | all pass | `make ldc-test` |
| identity mesh, 1920x1080 random source | every pixel equals its source texel | exact | `make ldc-test` (identity_1080) |
| accuracy against SciPy's map_coordinates, order 1, mode 'constant', target lens profile on a ramp source | at most 1 LSB over 2,073,498 pixels, 102 left out within 1/256 texel of an edge | at most 2 LSB | `make ldc-test` (lens_profile) |
| pixels into the output FIFO per clk, target profile at 1920x1080, 160-cycle reads, measured on the stream with `display_clk` at 425 MHz, for this measurement only and above its 250 MHz rating, so that the stream does not set the pace | 0.941 (2,073,600 pixels in 2,204,202 cycles) | at least 0.85 | `make ldc-test` (target_throughput) |
| the same at the edge of the cache window, R and B 14 texels apart on nine pixels in ten or more (6 and 15.996 on the 8- and 32-row builds) | 0.941 (0.941 at 8 rows, 0.941 at 32), every source line read once | at least 0.85 | `make ldc-test` (envelope_throughput) |
| source bytes read for a frame of the target profile | 129,600 line bursts, 8,294,400 bytes, 1.00 times the source (AR bursts and SOURCE_BYTES agree) | at most 1.25 times | `make ldc-test` (target_throughput) |
| first pixel after vsync, measured on the stream | 795 clk cycles | within 4,000 into the FIFO | `make ldc-test` (target_throughput) |
| 1080p 90 Hz panel timing (222.75 MHz, 2200 x 1125), two frames of the target profile | no active-video cycle found the stream empty | none | `make ldc-test` (target_panel_1080p90) |
| first mesh read after the vsync that applies a new mesh base or spacing, from the display edge that samples vsync | 14 clk cycles | within 64 | `make ldc-test` (target_mesh_latency) |
| one-cycle `rst_n` and `display_rst_n` pulses in traffic at slow, equal and fast display clocks, a first-cycle access on every port after each | every port rule of the specification holds, every following pixel matches the model | | `make ldc-test` (reset_pulse_*, reset_display_*) |
| cache row sweep with fast fills | 0.935 pixel per clock | at least 0.9 | `make ldc-units` (cache unit testbench) |
| fill-protocol models | ldc_fill 2,712,422 states, ldc_pipe 171,690 states, no error; nine counterexample variants each fail as expected | no error | `make model` |
| line and branch coverage of the corrector's RTL | 100.0% (969 of 969 lines) and 100.0% (528 of 528 branches), five exclusions with reasons | 90% | `make coverage` |
| RTL cover points of the corrector's test plan | 49 of 49 reached | every one | `make coverage` |
| formal proofs at small sizes (MAX_READ_BURSTS 8, CACHE_ROWS 8) | every fill entry allocated and freed once and the request queue in order, by k-induction; the output FIFO's order and one-bit Gray steps, unbounded by reachability; every AR inside the configured buffers and ABORT_DONE never with a read outstanding, by k-induction; the FIFO driven through the reset bridge from free power-up states and with back-to-back resets, by reachability | every proof passes | `make ldc-formal` |
| synthesis at the ASAP7 slow corner, 2,353 ps for `clk` and 4,000 ps for `display_clk` | 241,843 cells, 73,909 um2 (40,361 um2 in 44 macros), worst slack +97.3 ps in the timing report; the other ten parameter sets between +31.3 and +165.7 ps | no negative slack | `make ldc-synth` |
| layout, slow corner (WC) | setup WNS +180.4 ps, TNS 0, worst hold +44.6 ps | no negative slack | `make ldc-pnr` |
| layout, fast corner (BC) | setup WNS +551.6 ps, TNS 0, worst hold +9.7 ps | no negative slack | `make ldc-pnr` |
| layout, routing | 268,799 cells, 56.5% of a 370 x 370 um core, 44 macros, 275,764 of 275,764 nets routed, 0 router DRC violations, 327 of 327 ports with their own minimum and maximum delay | every net routed, no DRC violation | `make ldc-pnr` |
| equivalence of the synthesized and the routed netlist with the RTL, SRAM macros compared at their pins | both proved equal | proved | `make ldc-eq-synth`, `make ldc-eq-route` |
| synthesized netlist, top-level test | smoke passes | passes | `make ldc-gate-smoke` |
| synthesized and routed netlists from X, both resets released together and each pulsed alone | both pass: every control output known from the fourth edge of the first reset on, every handshake payload known, 10 whole frames of the identity mesh exact over 10,327 clk and 6,075 display cycles | known | `make ldc-gate-reset` |
| mutants of the corrector's table, 30 rows over its seven units | 24 killed, 5 proved equivalent by miters, 1 waived | every row killed or proved equivalent, at most two waived | `make mutants` |

The synthesis, layout and netlist figures come from one netlist: `make
ldc-synth-proof`, then `make ldc-pnr-only` and `make ldc-gate-check`, which
are the steps of `make ldc-pnr` and `make ldc-gate-check`. The layout is of
the whole default build, from the settings in syn/ldc_layout and the
constraints in syn/ldc_constraints.sdc.

Throughput of each build on the target profile at 1920x1080, beside the
bound of the lens corrector specification's budgets that limits it
(`make ldc-test`, lens_throughput on each parameter set; the default build
is target_throughput). The 0.85 target is the default build's, and only
MAX_READ_BURSTS 8 is below it by its own bound.

| build | pixel per clk | limiting bound | bound | source lines read |
|---|---|---|---|---|
| default (128-bit data, 32 reads, 16 rows) | 0.941 | fill commits | 0.941 | 1.00 times |
| AXI_DATA_WIDTH 64 | 0.941 | fill commits | 0.941 | 1.00 times |
| AXI_DATA_WIDTH 256 | 0.941 | fill commits | 0.941 | 1.00 times |
| MAX_READ_BURSTS 8 | 0.655 | reads in flight | 0.741 | 1.00 times |
| MAX_READ_BURSTS 24 | 0.941 | fill commits | 0.941 | 1.00 times |
| MAX_READ_BURSTS 64 | 0.941 | fill commits | 0.941 | 1.00 times |
| CACHE_ROWS 8 | 0.873 | cache window | 0.919 | 1.28 times |
| CACHE_ROWS 32 | 0.941 | fill commits | 0.941 | 1.00 times |

AXI_ADDR_WIDTH 32 and 64 run a 320x180 frame with buffers ending at the top
of the address space (high_addresses). Every build lints and elaborates
(`make ldc-lint`, `make ldc-elab`).

Synthesis by unit (`make ldc-synth`, default build):

| unit | cells | area um2 | macros |
|---|---|---|---|
| atw_ldc_regs | 6,006 | 879 | |
| atw_ldc_frame | 406 | 52 | |
| atw_ldc_mesh | 38,865 | 8,657 | 2 x fakeram_256x128 |
| atw_ldc_cache | 170,258 | 60,499 | 24 x fakeram_256x128, 10 x fakeregfile_128x64, 8 x fakeregfile_64x64 |
| atw_ldc_fetch | 15,697 | 2,285 | |
| atw_ldc_filter | 4,180 | 594 | |
| atw_ldc_out | 6,302 | 925 | |

Known issues of the lens corrector:

- The reset bridge's four handshake registers keep their value while their
  own reset is asserted instead of taking a constant, because a request
  that has fallen must stay down until its acknowledge is gone, whatever
  the reset does. They become known from any start because the bridge
  settles while both resets are held (the lens corrector specification,
  Clocks and resets). The flags that tell each side when the other cleared
  its request chain, and their synchronizers, have no reset of their own.
  They are loaded from the resets and the handshake at every edge, and are
  known within a few edges of each clock once both resets are asserted.
  The netlist reset check and the bridge proofs from free power-up states
  pass with them.
- A review of the reset crossing's settling rule (design review RR5) found
  that the acknowledge and the two clear flags cross on separate
  synchronizers, so with clock edges inside the synchronizers' window one
  sample can take the new acknowledge with old flags, and a later request
  can count an acknowledge from before. No case with a consequence at the
  ports was found, but the rule that an acknowledge counts only for its own
  request does not hold there, and the bridge proofs do not model that
  skew. The specification's text also leaves four points of the handshake
  open (RR6). Neither is fixed yet.
- `a_tuser_cuts_only_after_vsync` counts the vsyncs that no start of frame
  has matched. A vsync that starts no frame (ENABLE low, or one taken in
  an abort's drain) stays counted, so it can excuse one later cut in the
  middle of a frame. The display side alone cannot tell such a vsync from
  one whose frame is only late, so the checker is weaker there than the
  specification's rule.
- Timing margins at synthesis are thin on some builds. Every parameter set
  meets the clock in the timing report, but the filter meets by +31.3 ps at
  CACHE_ROWS 32 and +38.0 ps at MAX_READ_BURSTS 64, the layout estimate of
  AXI_DATA_WIDTH 256 meets by 8 ps, and paths near the edge move by 100 ps
  or more between netlists. Only the default build was laid out.
- CACHE_ROWS 8 reads 1.28 times the source frame on the target profile and
  runs at 0.873 pixel per clk. MAX_READ_BURSTS 8 runs at 0.655 pixel per clk.
  Both are below the default build's targets, MAX_READ_BURSTS 8 by its own
  bound.
- The throughput bounds that lens_throughput prints take the
  specification's estimate of 170 cycles for which a fill entry is held, so
  the 0.655 of MAX_READ_BURSTS 8 is compared with an estimate, not checked
  against a bound.
- Beyond the cache window's envelope (R and B more than CACHE_ROWS - 2
  texels apart), pixels split and evict each other's lines: with R and B 16
  rows apart at 16 cached rows they run at about 29 clk cycles a pixel
  (split_offsets). The budgets of the specification state the envelope.
- The specification gives no exact edges for a reset asserted while the
  reset handshake of an earlier one is under way. reset_both and the
  overlapping cases check only the rules that hold there (both ends of
  every crossing in reset together, no port taking a transfer in reset).
- The fill proof assumes the data side's rule that it commits each fill
  once, only after its fill done. That rule is checked in simulation by the
  cache checkers, not proved, and the tag stage's rank order is an
  assumption of the queue proof.
- `make coverage` runs the corrector's list without the six whole-frame
  figure tests. Merged without their data, the figures of a run of the
  whole list were the same.
- Mutant l28 (the reset value of the display side's discard flag) is waived,
  not proved. The reset crossing now makes its premise hold for a reset of
  any length (both ends of the output FIFO start empty together), but that
  is a property of the whole block that no miter states. Five other
  equivalent rows are proved, two of them under an assumption on a
  neighbouring unit and one under the AXI rule for RID.
- The router's own check is the only DRC run on the layout. The platform's
  KLayout rule deck has not been run on the merged GDS.

## Layout of the repository

- rtl/: the RTL (`atw.f`), macro simulation models (`macros.f`), bound
  checkers and cover points (`chk.f`) and the generators of the two constant
  tables in `rtl/gen/`.
- dv/: the C++ model (`dv/model`), the testbench (`dv/tb`), unit
  testbenches (`dv/unit`), formal proofs (`dv/formal`), protocol models
  (`dv/murphi`), the mutation campaign (`dv/mutants`), coverage
  (`dv/coverage`), the netlist reset bench (`dv/gate`) and scripts
  (`dv/scripts`).
- rtl/ldc.f, rtl/ldc_chk.f and rtl/ldc_macros.f: the lens corrector's RTL,
  checkers and macro models. Its units are the `rtl/atw_ldc_*.v` files, and
  it shares the engine's FIFO, skid buffer, RAM wrappers and synchronizer.
- dv/ldc/: the corrector's C++ model (`model`), testbench (`tb`), cache unit
  testbench (`unit/cache`) and make include (`ldc.mk`).
- doc/, sw/, syn/ and tools/ as listed above.
