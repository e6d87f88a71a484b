# Itaipu-ATW

Itaipu-ATW is a late-latch tile reprojection engine for AR glasses. It warps
two eye buffers of up to 1920x1080 RGBA8 into display space one 32-line band
at a time, just before the panel scans the band out. Each band latches the
newest head pose once, each 32x32 tile warps through its own planar
homography, and the engine filters bilinearly at two pixels per clock through
one AXI4 master. The RTL is Verilog-2005 with bound SystemVerilog checkers,
for 425 MHz on ASAP7.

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
- doc/test_plan.rst: the top-level tests and what each covers.
- doc/formal.rst, doc/coverage.rst and doc/mutants.rst: the proofs, the
  coverage results and the mutation campaign.
- sw/atw_regs.h: the register header for software.
- syn/README.rst: synthesis setup and figures.
- tools/README.rst: the tools behind each make target and their versions.

## Running

```
make check      # lint, elab, test, formal and coverage: the test command CI runs
make lint       # Verilator -Wall and slang on every parameter set
make elab       # structural checks: no latch, loop, undriven or multiply driven net
make test       # unit and top-level tests, prints "N passed, N failed"
make formal     # SymbiYosys proofs of retirement, fill bookkeeping and the read bound
make coverage   # line and branch coverage under Verilator, at least 90%
make mutants    # the 30 deliberate faults of dv/mutants, each against its test
make model      # Murphi models of the cache fill protocol (needs rumur)
make synth      # synthesis of the default build at the slow corner
```

`.ci/run` installs what the tests need and runs `make check`. The tools
behind each target and their versions are listed in tools/README.rst.

## Measured results

Every figure below was measured on the default build unless the row says
otherwise, with the make target named.

| figure | result | target | make target |
|---|---|---|---|
| throughput, two-eye 1920-wide band, target pose, 160-cycle reads, 50% WREADY | 1.66 pixels per clock | at least 1.2 | `make test` (throughput) |
| accuracy against SciPy's map_coordinates, order 1, ramps of at most 8 LSB per texel | at most 1 LSB | at most 2 LSB | `make test` (accuracy) |
| pose freshness: pose accepted 300 cycles before setup | used by the band | used | `make test` (pose_freshness) |
| re-arm after a committed change of resolution, intrinsics or addresses | 2 cycles after vsync | within 64 | `make test` (rearm_64) |
| band 0 at 1080p timing, ACTIVE_START 41 | done at line 28 of 41 | by its deadline | `make test` (timing_1080p) |
| line and branch coverage of the RTL | 99.4% and 99.4% | 90% | `make coverage` |
| synthesis at the ASAP7 slow corner, 2,353 ps | 212,477 cells, 48,806 um2, WNS -57 ps in the timing report, met by the layout estimate | no negative slack | `make synth` |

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

- Timing at 425 MHz is not closed. After three rounds of RTL fixes, `make synth`
  reports WNS -57 ps over 32 endpoints in its timing report (estimated wires,
  no repair of high-fanout nets): the cache tag stage into the fill request
  ring (-57 ps), a partial product of the projection (-34 ps), an extent
  product of the configuration check (-30 ps) and the cache output into the
  filter (-4 ps). The synthesis layout estimate meets the clock with 31 ps.
- No layout has been run. `make pnr`, the equivalence check of a routed
  netlist and the gate-level test that a release needs do not exist yet.
- `make mutants` fails: of the 30 drawn faults, 24 are killed, 2 are proved
  equivalent with eqy, 2 are waived, and 2 survive (m08, a reset value that
  is overwritten before use, and m18, the default of a read mux that no
  mapped address selects). Both are believed equivalent, but the eqy proofs
  did not finish. The target is not part of `make check` until they are
  resolved, and it takes about 30 minutes.
- The retirement and fill-bookkeeping proofs of `make formal` are bounded at
  16 cycles, because k-induction does not close for them. The queue and read
  bound proofs are unbounded.
- Counter and pose-age saturation need 2^32 cycles and are not checked in
  simulation.
- The latch cycle is internal. Tests bound it from the band's start line and
  its first plane-record read, and exact-cycle tests run with the display
  clock locked to `clk`.
- At the target pose every tile fits even the 16 KB cache window, so the
  three cache sizes give the same throughput. Splits at other sizes are
  checked through the model's descriptor lists.

## Layout of the repository

- rtl/: the RTL (`atw.f`), macro simulation models (`macros.f`), bound
  checkers (`chk.f`) and the generators of the two constant tables in
  `rtl/gen/`.
- dv/: the C++ model (`dv/model`), the testbench (`dv/tb`), unit
  testbenches (`dv/unit`), formal proofs (`dv/formal`), protocol models
  (`dv/murphi`), the mutation campaign (`dv/mutants`), coverage
  (`dv/coverage`) and scripts (`dv/scripts`).
- doc/, sw/, syn/ and tools/ as listed above.
