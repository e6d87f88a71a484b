# Itaipu-ATW

Itaipu-ATW is a late-latch tile reprojection engine for AR glasses. It warps
two eye buffers of up to 1920x1080 RGBA8 into display space one 32-line band
at a time, just before the panel scans the band out. Each band latches the
newest head pose once, each 32x32 tile warps through its own planar
homography, and the engine filters bilinearly at two pixels per clock through
one AXI4 master. The RTL is Verilog-2005 with bound SystemVerilog checkers,
for 425 MHz on ASAP7.

This is release 1.0 of the block: `make check` and `make pnr` pass on the
default build, with the figures below.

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
- sw/atw_regs.h: the register header for software.
- syn/README.rst: synthesis setup and figures.
- syn/layout/README.rst: the layout, its settings and figures.
- tools/README.rst: the tools behind each make target and their versions.

## Running

```
make check      # lint, elab, test, formal, coverage and mutants: the test command CI runs
make lint       # Verilator -Wall and slang on every parameter set
make elab       # structural checks: no latch, loop, undriven or multiply driven net
make test       # unit and top-level tests, prints "N passed, N failed"
make formal     # SymbiYosys proofs of retirement, fill bookkeeping, the queue and the read bound
make coverage   # line and branch coverage under Verilator (at least 90%) and the RTL cover points
make mutants    # the 30 deliberate faults of dv/mutants, each against its test
make model      # Murphi models of the cache fill protocol (needs rumur)
make synth      # synthesis of the default build at the slow corner
make pnr        # synthesis, then place and route at both corners, with the sign-off table
make gate-check # equivalence of the netlists, tests and reset from X on the netlist
```

`.ci/run` installs what the tests need, builds the Python environment of the
case checks (`make python-env`, NumPy and SciPy from dv/scripts/requirements.txt)
and runs `make check`. On a clean clone with an empty HOME it passed in
70 minutes held to two cores and in 47 minutes held to six cores of an
8-core machine, the two runs side by side. `make pnr` and the netlist checks
run outside it. The tools behind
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
| line and branch coverage of the RTL | 99.4% and 99.4% | 90% | `make coverage` |
| RTL cover points of the test plan | 16 of 16 reached | every one | `make coverage` |
| mutation campaign, 30 one-line faults | 24 killed, 4 proved equivalent, 2 waived | every fault killed or proved, at most 2 waived | `make mutants` |
| formal proofs | 3 unbounded (retirement, queue, read bound), fill bookkeeping bounded at 16 cycles | | `make formal` |
| synthesis at the ASAP7 slow corner, 2,353 ps | 220,467 cells, 49,729 um2 (17,245 um2 of macros), WNS +48 ps in the timing report | no negative slack | `make synth` |
| layout, slow corner (WC) | setup WNS +200.3 ps, TNS 0, worst hold +25.9 ps | no negative slack | `make pnr` |
| layout, fast corner (BC) | setup WNS +625.5 ps, TNS 0, worst hold +10.7 ps | no negative slack | `make pnr` |
| layout, routing | 247,876 cells, 54.7% of a 310 x 310 um core, 32 macros, 262,175 of 262,175 nets routed, 0 router DRC violations | every net routed, no DRC violation | `make pnr` |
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
- `make check` takes 47 minutes on six cores, above the half hour that CI
  aims at. Coverage reruns the whole test list under Verilator, and the
  pose-range throughput adds six long entries to both runs.
- Two mutants are waived (m21 and m25), each with its reason in the table.
- The equivalence check runs with glitch and crossing checks off, because the
  block has two clocks. The display crossing is covered by its own unit bench,
  checker and top-level tests.
- The router's own check is the only DRC run on the layout. The platform's
  KLayout rule deck has not been run on the merged GDS.
- Counter and pose-age saturation need 2^32 cycles and are not checked in
  simulation.
- The latch cycle is internal. Tests bound it from the band's start line and
  its first plane-record read, and exact-cycle tests run with the display
  clock locked to `clk`.
- At the target pose every tile fits even the 16 KB cache window, so the
  three cache sizes give the same throughput. Splits at other sizes are
  checked through the model's descriptor lists.
- The pose-range throughput and the identity copy run on one seed each, and
  the identity copy shows the top and bottom 64 rows of the eye buffer, not
  all 1080.

## Layout of the repository

- rtl/: the RTL (`atw.f`), macro simulation models (`macros.f`), bound
  checkers and cover points (`chk.f`) and the generators of the two constant
  tables in `rtl/gen/`.
- dv/: the C++ model (`dv/model`), the testbench (`dv/tb`), unit
  testbenches (`dv/unit`), formal proofs (`dv/formal`), protocol models
  (`dv/murphi`), the mutation campaign (`dv/mutants`), coverage
  (`dv/coverage`), the netlist reset bench (`dv/gate`) and scripts
  (`dv/scripts`).
- doc/, sw/, syn/ and tools/ as listed above.
