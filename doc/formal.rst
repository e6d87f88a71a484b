Formal proofs
=============

We prove the bookkeeping that random simulation reaches least often: the
in-order retirement of bands in the write unit, the life cycle of fill entries
in the texel cache, the order of entries through the cache's request queue and
the AXI read bound of the fetch unit. Each proof is a SymbiYosys task on a
harness in ``dv/formal`` that instantiates one unit at small parameters, leaves
its inputs free, constrains them with assumptions on the handshake rules, and
states each property as an immediate assertion. The properties that the unit
checkers did not already hold are restated as concurrent assertions in the
bound checkers ``rtl/chk/atw_wr_retire_twins_chk.sv`` and ``rtl/chk/atw_tcache_twins_chk.sv``, so that every simulation
checks them too.

``make formal`` runs every task of both blocks under ``build/formal``,
``FORMAL_JOBS`` at a time (the number of cores, at most four), each solver on
one core, and prints one line per task in list order with its result, its
depth and its run time. An empty list fails. It fails when a task fails,
ends in an error, stays undecided or runs past ``FORMAL_TIMEOUT`` (240 s). The
retirement proof has a limit of its own, ``FORMAL_TIMEOUT_wr_retire_prove``
(600 s), because its induction step is a single solver call of several
minutes.
Every harness also has a cover task, which fails if any of its cover
statements cannot be reached within the task's depth, so that a bound that
sees none of the interesting behaviour does not pass.

Proofs
------

===============  ==================  =============================  ===================  ======
proof            unit                sizes                          result               time
===============  ==================  =============================  ===================  ======
wr_retire        atw_wr_retire       AXI_ADDR_WIDTH = 8             unbounded, k = 1     280 s
tcache           atw_tcache          MAX_READ_BURSTS = 8,           bounded, depth 16    95 s
                                     TCACHE_KB = 16,
                                     AXI_DATA_WIDTH = 256
tcache_queue     atw_tcache_queue    DEPTH = 8, WIDTH = 16          unbounded, k = 4     3 s
fetch            atw_fetch           MAX_READ_BURSTS = 8,           unbounded, k = 6     5 s
                                     AXI_DATA_WIDTH = 256,
                                     AXI_ADDR_WIDTH = 32
===============  ==================  =============================  ===================  ======

A bounded result means that no trace of up to 16 cycles from reset breaks an
assertion. The three unbounded results are proofs by k-induction, which hold
for every trace from reset. Their harnesses carry invariants that tie the
unit's state to the harness's model, and these are proved along with the
properties. The retirement proof runs with Bitwuzla on the design after
``--syn``. Yices had not closed its induction step after 10 minutes,
Boolector after 5, and PDR had not converged after 4. The times are those of
one run on a shared 8-core machine and vary by up to a factor of two between
runs. The engine's tasks take about seven minutes one after another.

The cover tasks reach, within their depths, a band retired with a write error
(step 6) and a second band retired (step 8) for wr_retire, an entry that
misses in tag banks 0 and 3 (step 7), an entry that leaves the cache as the
watched one (step 13) and a freed fill entry (step 15) for tcache, a full
queue and a watched entry leaving behind six others for tcache_queue, and
eight reads in flight (step 13), a fill's last beat and a plane record for
fetch.

Ordered retirement
~~~~~~~~~~~~~~~~~~

The retirement logic sits in atw_wr_retire, which is proved on its own. The
harness stands in for the burst generator and the AXI slave, and keeps its
own model of the bands (in the order their first tiles were loaded) and of
the bursts (in the order they were generated, which is also the AW and B
order because every write uses ID 0).

Proved:

- A retired band is the oldest band not yet retired, so bands retire in
  order and each exactly once, and no retirement comes without a band.
- A band retires only after its last tile's last row was generated and every
  burst of it has had its write response.
- A band whose responses are all back is retired within three cycles.
- The retire read-error flag is the OR of the poison of the band's tiles, and
  the write-error flag is the OR of ``BRESP[1]`` over the band's bursts.
- The outstanding count ``generated_reg`` equals the model's count and never
  exceeds 16, ``accepted_reg`` equals the bursts accepted on AW without a
  response, no per-slot pending count exceeds 16, and a response never
  arrives for a slot, or a count, that is zero.
- A response is booked to the slot of the burst it answers.

Assumed:

- One tile is loaded at a time and only while ``band_ready`` is high. Each
  tile has at least one row burst, a burst is generated only with
  ``burst_credit``, and the last burst of a band's last tile carries
  ``emit_band_end``. The generator uses the slot that ``tile_slot`` gave it.
- AW takes bursts in generation order, and a B response comes only for a
  burst accepted on AW and stays with its ``BRESP`` until ``BREADY``.

The harness also holds invariants that tie the model to the slot table and
the response queue, and with them the properties close by k-induction at
depth 1. These were added to close it:

- A slot that holds no band of the table is invalid and has no burst pending.
  The band being reported on ``m_retire_valid`` has already left the table.
- A head band whose bursts are all answered is retiring (``retire`` is high)
  unless it is being reported, and it waits at most one cycle for that.
- The issued flag of every live band, the one being reported included, is set
  exactly when the band is not the one still taking tiles or rows.

Fill bookkeeping
~~~~~~~~~~~~~~~~

The whole atw_tcache is proved, tag stage and data side with their wiring,
with the memories cut:

- The data banks and the fill buffer are replaced by RAMs whose read data is
  free in every cycle, because texel values steer no control. The stand-ins
  declare it as an undriven wire with the ``anyseq`` attribute. Declared as a
  reg, it was tied to an undefined constant by the front end, so the read data
  was fixed in earlier runs.
- The 256-entry request queue is replaced by a four-entry flop FIFO with the
  same ports. Its own order is proved by tcache_queue.
- Texel coordinates are kept below 128, which still gives two tags per set.

Proved:

- A fill entry is never allocated while busy, and the lines of one entry
  never share a fill entry.
- A fill request is sent only for a busy entry that has not been requested
  since its allocation, so each allocation is requested once.
- An entry is committed only after its last beat and only once, and it is
  freed only after its commit, so every allocated entry is freed exactly once
  and by its commit.
- ``complete_reg`` is set only for a busy entry whose last beat has arrived.
- The free list holds exactly ``MAX_READ_BURSTS`` minus the busy entries,
  and at most ``MAX_READ_BURSTS`` entries are busy.
- Entries leave the cache in the order they entered the request queue, each
  with its eye, band, tile column, pixel position and lanes. One entry, chosen
  freely, must leave after exactly the entries that were ahead of it.

Assumed:

- Warp holds a pair and its fields until ``s_pair_ready``.
- A beat comes only for a fill whose request was taken and whose last beat
  has not come, with beat indices in order and ``s_beat_last`` on the last.
  This is the rule that an R beat for an ID with no read in flight is a
  protocol violation (Fill protocol rules in the Itaipu-ATW specification).

Request queue order
~~~~~~~~~~~~~~~~~~~

atw_tcache_queue is proved with its real RAM wrapper and the macro's
simulation model, at a depth of 8 entries. A freely chosen entry leaves after
exactly the entries ahead of it and with its data unchanged, the level never
passes the depth, and the head buffer is never written while full. The sender
is assumed to hold an entry until it is taken.

AXI read bound
~~~~~~~~~~~~~~

atw_fetch is proved whole with ``MAX_READ_BURSTS = 8``, so IDs 0 to 7 are
fills and ID 8 is the plane-record ID. The harness counts reads per ID from
AR to the last beat.

Proved:

- The reads in flight, the AR being presented included, never exceed
  ``MAX_READ_BURSTS``, and the unit's outstanding count equals them.
- A fill ARID is below ``MAX_READ_BURSTS`` and is never issued while a read
  with that ID is in flight. At most two plane reads are in flight.

Assumed:

- The slave sends R beats only for an ID with a read in flight, in bursts of
  ``512 / AXI_DATA_WIDTH`` beats with ``RLAST`` on the last, and holds a beat
  until ``RREADY``.
- The cache reuses a fill index only after the last beat of that index's
  previous fill has reached it, which the tcache proof shows for the cache.

Concurrent twins
----------------

=========================================  ==========================================
property                                   concurrent assertion
=========================================  ==========================================
retire order, exactly once                 ``a_retire_in_order`` (atw_wr_chk),
                                           ``a_retire_band_in_order``
retire after every response                ``a_retire_after_responses``
retire error flags                         ``a_retire_errors``
retire within three cycles                 ``a_retire_prompt``
finished head band retires next cycle      ``a_retire_when_done``,
                                           ``a_retire_wait_one``
retired band takes no more tiles           ``a_retire_closed_band``
slot with no band is idle                  ``a_free_slot_idle``
outstanding counts                         ``a_generated_limit``,
                                           ``a_accepted_within_generated``
                                           (atw_wr_chk), ``a_pending_bounded``,
                                           ``a_pending_no_underflow``
response for an outstanding burst          ``a_response_queue_no_underflow``
                                           (atw_wr_chk)
no allocation while busy                   ``a_no_double_allocation`` (atw_tcache_chk)
busy entries bounded                       ``a_busy_bounded`` (atw_tcache_chk)
free list matches busy entries             ``a_free_count_matches``
request once per allocation                ``a_request_once`` (atw_tcache_chk)
beat for an open fill                      ``a_beat_for_open_fill`` (atw_tcache_chk)
complete only after the last beat          ``a_complete_after_last_beat``
commit once, free after commit             ``a_commit_once``, ``a_free_after_commit``
                                           (atw_tcache_chk)
entry order                                ``a_entry_order`` (atw_tcache_chk)
queue head buffer never overrun            ``a_head_buffer_room`` (atw_tcache_chk)
reads in flight bounded, ARID not reused   ``a_outstanding_limit``, ``a_fill_id_free``,
                                           ``a_plane_table_no_overflow``
                                           (atw_fetch_chk)
=========================================  ==========================================

Assertions without a checker named are in the twin checkers ``atw_wr_retire_twins_chk.sv`` and ``atw_tcache_twins_chk.sv``, bound
to atw_wr_retire and atw_tcache.

Deliberate test faults
----------------------

Each proof was shown to fail on one fault planted in a copy of the RTL
outside the repository.

============  ====================================  ==========================================
proof         fault                                 result
============  ====================================  ==========================================
wr_retire     a band retires with one burst still   fails at step 4: retired band has a burst
              pending (``<= 1`` for ``== 0``)       without a response
tcache        ``complete_reg`` set by any beat,     fails at step 12: commit before the last
              not only the last                     beat, complete without the last beat
tcache_queue  head buffer given five credits        fails at step 9: head buffer written while
              instead of four                       full
fetch         AR issued while the outstanding       fails at step 14: nine reads in flight
              count equals the limit (``<=`` for
              ``<``)
============  ====================================  ==========================================

For the three induction proofs the fault was run as a bounded check of depth
16 on the same harness, since a failed induction step alone does not give a
trace from reset. The wr_retire fault was run again on the harness with the
added invariants. It still fails at step 4, and its induction task fails as
well.

Limits
------

- tcache is bounded to 16 cycles from reset. That covers one fill from
  allocation to free, but not long runs. k-induction at depth 4 fails within
  seconds at the entry-order check (``in_flight_reg != 0``), because the
  harness has no invariants that tie its count of entries in flight and its
  watched entry to the stages of the tag side, the queue and the data side,
  or its fill model to the free list. We have not written them.
- The write generator, the W channel and the tile buffers of atw_wr are not
  part of the retirement proof. Their contract is stated as assumptions.
- In the cache proof the request queue is the stand-in FIFO, and the data
  banks and fill buffer are cut, so texel values and poison per slot are not
  checked.
- Only ``MAX_READ_BURSTS = 8`` and ``TCACHE_KB = 16`` are proved. A fill-entry
  count that is not a power of two (24) is not.
- The request queue is proved at 8 entries, not the 256 of the build, and the
  fetch unit's address arithmetic and record gather are not checked.

Lens corrector
--------------

The corrector's proofs add their tasks from make includes of their own in
``dv/formal``, and ``make ldc-formal`` runs them alone, with one line per task
as above.

Cache fill entries and request queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We prove the two rules that let every fill be consumed exactly once, each on
the smallest unit that holds it: the fill-entry bookkeeping in
atw_ldc_cache_fill and the entry order in atw_ldc_cache_queue. The tag stage,
fetch, the data side and the frame sequencer are replaced by free inputs held
to their interface rules. Neither unit sees ``CACHE_ROWS``, so the results
hold for every directory size.

==========================  ===================  ==========================  ================  =====
task                        unit                 sizes                       result            time
==========================  ===================  ==========================  ================  =====
ldc_cache_fill:list         atw_ldc_cache_fill   MAX_READ_BURSTS = 8,        unbounded, k = 1  70 s
                                                 POSITIONS = 12
ldc_cache_fill:life         atw_ldc_cache_fill   as above                    unbounded, k = 1  1 s
ldc_cache_queue:prove       atw_ldc_cache_queue  DEPTH = 2, WIDTH = 16       unbounded, k = 4  1 s
ldc_cache_queue:prove_deep  atw_ldc_cache_queue  DEPTH = 8, WIDTH = 16       unbounded, k = 4  1 s
==========================  ===================  ==========================  ================  =====

The times are from ``make ldc-formal`` on the shared 8-core machine, where
the list task took 70 s in each of two runs. The two cover tasks take about
2 s.

The fill unit's properties are split into two tasks with the same
assumptions, so each task proves its group for every trace the other allows.
The groups share no invariant. With both in one task, Yices and Boolector
had not closed the induction step after 5 minutes, PDR had not converged
after 5, and Bitwuzla took between 100 s and over 5 minutes, depending on
how the ring invariant was written. Apart, the life-cycle group closes in a
second with Yices and the list group in about 70 s with Bitwuzla.

Proved on the free list and allocation (list):

- No fill entry is allocated while busy, twice in one cycle, or at or above
  ``MAX_READ_BURSTS``.
- Every candidate the list offers below ``free_count`` is free, in range and
  different from the others.
- Outside flush the free count plus the busy entries is exactly
  ``MAX_READ_BURSTS``. Under flush it is at most that, because an entry freed
  by the drain returns only when the list restarts.

Proved on the life cycle (life):

- An entry is freed only while busy, either by its commit outside flush or
  by the drain under it, never both. A second free of one allocation would
  be a free of an idle entry, so every allocated entry is freed exactly once.
- A commit outside flush is never dropped.
- Under flush an entry is freed only after its fill done, or at once when
  fetch never took its request, so no read is outstanding for a freed entry.
  Abort, soft reset and the late-frame cut all drain through this flush.
- ``busy``, ``done`` and ``error`` follow the model, ``empty`` is high only
  with no entry busy and no fill done on its way in, and every entry is free
  when flush falls.

Assumed:

- Tag stage: no allocation under flush, at most ``free_count`` entries in a
  cycle, the allocated positions take the candidates in rank order and
  ``alloc_count`` is their number. One request per allocation, never under
  flush.
- Fetch: exactly one fill done per request taken, in a later cycle.
- Data side: a commit outside flush is for a busy entry whose completion was
  shown on ``done``. Because the commit frees the entry, this also means at
  most one commit per allocation.
- Frame sequencer: flush, once raised, is held until the unit has shown
  ``empty`` under it, as the drain ends only when every unit is idle.

The list task's induction rests on the candidate checks themselves, which
describe the live part of the free ring, with the busy flags tied to the
model, the tail at head plus count, and the count back at
``MAX_READ_BURSTS`` once the drain has seen the unit empty. The life task
ties the unit's requested, done and error flags and its fill-done register
to the model.

The queue is proved with its RAM wrapper and the macro's simulation model,
at 2 entries (the smallest the RAM wrapper builds) and at 8. A freely chosen
entry leaves after exactly the entries that were ahead of it and with its
data unchanged, and nothing leaves an empty queue, so entries leave in the
order they entered, each once. The level never passes the depth, no entry
is pushed into a full RAM, the head buffer is never written while full, and
``empty`` is high exactly when no entry is held. The queue never looks at an
entry, so split entries are covered like any other. Nothing is assumed of
the sender, which may drop or change an entry before it is taken, as the tag
stage does under flush, and the receiver's ready is free. The invariants
place the watched entry in the head buffer, a read stage or the RAM, as in
tcache_queue.

The cover tasks reach, within 16 steps:

- fill: a commit (step 5), an entry allocated again after its commit (step
  6), a drain free after the fill done (step 5), a drain free of an entry
  never requested (step 2), all eight entries busy (step 2) and the end of a
  drain that freed entries (step 4);
- queue: a full RAM and a full queue (step 8), the watched entry leaving
  with more than four behind it (step 7), and a watched split entry (last
  flag clear) leaving with another behind it (step 6).

Concurrent twins of these properties are in
``rtl/chk/atw_ldc_cache_twins_chk.sv``, bound to atw_ldc_cache, beside the
cache checker's own.

=====================================  =========================================
property                               concurrent assertion
=====================================  =========================================
no allocation while busy, in range     ``a_no_double_allocation``,
                                       ``a_allocation_in_range``
                                       (atw_ldc_cache_chk)
candidates free, distinct, in range    ``a_candidates_free``
free count                             ``a_busy_bounded`` (atw_ldc_cache_chk),
                                       ``a_free_count_in_drain``
free only while busy, commit outside   ``a_commit_after_done``,
flush, drain free after fill done      ``a_flush_free_only_flushed``
                                       (atw_ldc_cache_chk)
commit never dropped                   ``a_commit_honoured``
busy, done and error follow the model  ``a_busy_matches``, ``a_done_state``
empty, drain end                       ``a_fill_empty``, ``a_drain_frees_all``
queue order, each entry once           ``a_queue_order``
queue bounds                           ``a_queue_no_overflow``,
                                       ``a_queue_no_underflow``
                                       (atw_ldc_cache_chk)
queue empty flag                       ``a_queue_empty``
=====================================  =========================================

``a_queue_order`` checks every entry against a scoreboard, not one watched
entry.

Each proof was shown to fail on a fault planted in a copy of the RTL outside
the repository, run as a bounded check of depth 16 on the same harness. The
induction task fails on each as well. Where an invariant fails first, the
fault was run again with the invariants taken out, to show the property
itself fails.

=====  =====================================  ==========================================
task   fault                                  result
=====  =====================================  ==========================================
list   candidates taken one slot past the     fails at step 6: a busy entry is offered
       head                                   and allocated again
list   commit honoured under flush            fails at step 3: the list offers one entry
                                              twice
list   free tail not moved by a commit        fails at step 6 at the tail invariant, and
                                              at step 7 without it: a busy entry offered
life   the drain frees every busy entry,      fails at step 3: entry freed under flush
       fill done or not                       before its fill done
queue  RAM write address with its low bit     fails at step 3 at the RAM invariant, and
       inverted, so entries swap in pairs     at step 6 without it: the watched entry
                                              leaves with other data
queue  RAM read address with its low bit      fails at step 4 at the read-stage
       inverted                               invariant, and at step 6 without it
=====  =====================================  ==========================================

In simulation the cache's unit testbench (8 rows, 8 fill entries, 64-bit
AXI, seed 1) stopped at ``a_candidates_free`` with the tail fault and at
``a_queue_order`` with a fault that flips bit 0 of some entries read from
the queue RAM. The two address faults stopped first at the RAM wrapper's
read-during-write assertion.

Limits:

- The data side is not part of either proof. That it commits each missed
  line of each head entry exactly once, after its fill done, and pops under
  flush without committing is assumed by the life task and checked only in
  simulation (``a_commit_after_done``, ``a_committed_unless_flushed`` and
  ``a_idle_all_freed`` in atw_ldc_cache_chk).
- The tag stage's lookups, split decisions and request ring are left out.
  Its rank order and request rule are assumptions.
- Only ``MAX_READ_BURSTS = 8`` is proved. A count that is not a power of two
  (24, a ring of 32 with 24 entries) is not.
- The queue is proved at 2 and 8 entries, not the 256 of the build, with a
  16-bit entry.
- The soft reset's one-cycle reset after the drain is not modelled. It
  resets units that the drain has already emptied.

Output FIFO, fetch addresses and abort
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three harnesses cover the corrector's ports: the output FIFO across its two
clocks, the AR addresses of fetch, and ABORT_DONE against the reads on AXI.
The fetch and abort harnesses share the fetch unit in its environment, with
its models and invariants, from ``dv/formal/atw_ldc_fetch_model.svh``.

==========================  =========================  =======================  ===========================  ======
task                        units                      sizes                    result                       time
==========================  =========================  =======================  ===========================  ======
ldc_fifo:gray               atw_ldc_async_fifo         DEPTH = 4, WIDTH = 1     unbounded, PDR               1 s
ldc_fifo:order              as above                   as above                 unbounded, PDR               53 s
ldc_fifo:shown              as above                   as above                 unbounded, PDR               206 s
ldc_fifo:room               as above                   as above                 unbounded, PDR               238 s
ldc_fifo:bridge             atw_ldc_async_fifo,        as above                 unbounded (PDR)              186 s
                            atw_ldc_reset_bridge
ldc_fifo:bridge_warm        as above                   as above                 unbounded (PDR)              178 s
ldc_fetch:prove             atw_ldc_fetch              MAX_READ_BURSTS = 8,     unbounded, k = 1             18 s
                                                       AXI_DATA_WIDTH = 256,
                                                       AXI_ADDR_WIDTH = 32
ldc_fetch:prove_wide        atw_ldc_fetch              as above,                unbounded, k = 1             13 s
                                                       AXI_ADDR_WIDTH = 40
ldc_abort:prove             atw_ldc_frame,             as ldc_fetch:prove       unbounded, k = 1             10 s
                            atw_ldc_fetch
==========================  =========================  =======================  ===========================  ======

The times are from one run of ``make ldc-formal FORMAL_JOBS=2`` on the
shared 8-core machine. An earlier run gave about the same figures, with the
abort cover at 89 s. The three cover tasks take 38 s (FIFO), 5 s (fetch) and
50 s (abort). The shown and room tasks run past the 240 s default and have
limits of 600 s each, ``FORMAL_TIMEOUT_ldc_fifo_shown`` and
``FORMAL_TIMEOUT_ldc_fifo_room``, and so have the two bridge tasks, which
take about three minutes each.

Output FIFO
^^^^^^^^^^^

The harness runs SymbiYosys in multiclock mode with ``clk`` and
``display_clk`` as two free clocks, so the edges of the two clocks come in
any order and either clock may stop. The synchronizers are modelled as what
they are in the RTL, two flops each, so metastability is not modelled. The
Gray property below is what makes the crossing safe against it, because a
pointer that changes one bit per edge is sampled either before or after the
change.

Both resets are low at power-up, synchronous to their own clocks, and each
can be asserted alone for any number of cycles. In the gray, order, shown
and room tasks the FIFO's two ends follow the reset crossing's contract from
the specification's Clocks and resets section directly:

- A reset on either side starts an episode, which the other end joins at a
  later edge of its own clock.
- An end clears its pointer only while the other end is in reset.
- An end leaves reset once its own reset is released and both ends have
  cleared their pointers in the episode.

Proved:

- gray: each Gray pointer changes at most one bit per edge of its own
  clock. The only other change is the clear to zero, and it comes only
  while the far end is held in reset.
- order: while both ends run, a read never happens with no entry written
  and not yet read, a write never happens with ``DEPTH`` entries unread,
  and an entry chosen freely is read after exactly the entries written
  before it and with its data. Each end numbers its transfers from its own
  reset, so the level is counted from the handshakes, not from the pointers.
  Entries are therefore read once each, in order.
- shown: once no write has happened for three display edges with both ends
  out of reset, ``m_valid`` is high whenever an entry is unread, so no entry
  stays hidden.
- room: once no read has happened for three clk edges with both ends out of
  reset, ``s_ready`` is high whenever fewer than ``DEPTH`` entries are
  unread.

The four tasks are proved by PDR. k-induction with Yices at depth 4 failed
without invariants. More depth does not help, because with free clocks a
trace can hold both clocks still, so only invariants that hold across every
single edge would close it. We have not written them for the pointers, the
synchronizer chains and the reset episodes. With the shown and room checks
in one task, PDR took 530 s, so they are split. Apart they still take three
to four minutes each.

The bridge tasks put ``atw_ldc_reset_bridge`` between the two resets and the
FIFO, as in the top level, and check all four groups: bridge with power-up
resets of any length, as the specification allows, and bridge_warm with
both resets held for 8 edges of each clock at power-up. Both failed on the
first bridge, which took a stale acknowledge for the answer to a new
request: at power-up, where the acknowledge synchronizer came up high, and
with a slow display clock, where an acknowledge of an earlier handshake was
still on its way. In both traces the write end cleared its pointer while
the read end ran. The bridge now clears an acknowledge chain when its
request rises, and ends a return only on a low acknowledge that a clear of
the request chain cannot explain, and both tasks pass (the lens corrector
specification, Clocks and resets, gives the rules). Each task takes five to
six minutes with two at a time. Both fail on copies of the bridge where a
return ends on any low acknowledge, or where a clear of the request chain
ends a return without a sample taken after the fall. bridge also fails on a
copy where the acknowledge chain is not cleared when its request rises,
which bridge_warm passes.

Fetch addresses
^^^^^^^^^^^^^^^

atw_ldc_fetch is proved whole at a 32-bit address, the smallest, and at the
default build's 40 bits, where the base add carries into the upper bits.
The active configuration is free but changes only while fetch reports
itself idle and no request is offered, and it passes validation rules 1, 2,
4, 5 and 6, with the mesh given as its rows (2 to 129) and bursts per row
(1 to 33).

Proved, for every AR presented:

- The address is 64-byte aligned and ``ARID`` is at most
  ``MAX_READ_BURSTS``.
- A line fill is for a request fetch has taken and not yet answered with a
  fill done, with no read of its ID in flight, at ``SRC_BASE + row SRC_PITCH
  + 64 column`` of that request, the row below ``SRC_SIZE.HEIGHT`` and the
  column below ``ceil(SRC_SIZE.WIDTH / 16)``.
- A mesh burst is at ``MESH_BASE + row MESH_PITCH + 64 burst`` for a row and
  burst of the mesh array. Which mesh request it answers is checked in
  simulation only (``a_mesh_address``).

Each burst thus lies in its own row's lines, since ``SRC_PITCH`` is at
least ``64 ceil(SRC_SIZE.WIDTH / 16)`` (rule 2), and the row lies inside
the buffer, which rule 3 keeps below the top of the address space. Rules 3
and 7 are not assumed, because their products slowed the solvers, so the
addresses are compared modulo the address space and those two rules are
what keep the sum from wrapping.

The harness forms row times pitch from the two 10-bit halves of the pitch,
beside the unit's two partial products, and a lemma in the same task shows
that row times pitch plus the line offset fits the unit's 31-bit offset for
every 11-bit row, 20-bit pitch and 7-bit column. The sum of the halves is
the product of the whole pitch, but Yices, Bitwuzla, Boolector and PDR each
ran for 5 minutes on that identity alone without closing it.

Assumed:

- The cache asks for a source row below the height and a 16-texel column
  that holds texels, and reuses a fill ID only after its fill done.
- The mesh unit asks for a row and burst of the mesh array.
- The slave answers only IDs with a read in flight, in whole bursts with
  ``RLAST`` on the last beat, and holds a beat until ``RREADY``.

The invariants tie the unit to the models. Each open fill ID sits in
exactly one place (the request queue, an address stage, the AR register,
the bus, the cancel queue or the fill-done register), every place holds the
operands of its request, the outstanding count equals the busy stages, the
AR register and the reads on the bus, and each stage's products and sums
match the model's. The induction step closes at depth 1 with Bitwuzla in
under 20 s. Yices had not closed it after 10 minutes. A bounded check is
no fallback here, since at depth 12 it had not finished after 10 minutes.

ABORT_DONE
^^^^^^^^^^

The harness holds the frame sequencer and fetch, the two units whose state
decides when the drain ends. Fetch takes the sequencer's flush and its soft
reset, and the bus model keeps its own state across the soft reset.
``rst_n`` is asserted at power-up only, since the specification allows it in
traffic only with the reset of the memory. The mesh unit, the cache and the
filter are left out. Their idle reports are free, held to the rule that a
unit reporting itself idle offers no request in that cycle.

Proved:

- In the cycle of ``ev_abort_done`` and in the next, in which ABORT_DONE and
  its interrupt bit rise, no read is outstanding on AXI and no AR is
  presented.
- In the cycle of ``ev_abort_done``, fetch reports itself idle and holds no
  fill request without its fill done, and one of the two cycles before had
  flush with every unit reporting idle, the cache included. The second is
  the case when a soft reset came in between.
- The units are held in soft reset only in the cycle after a drain has
  ended, with nothing in flight.

The fetch invariants above, and two on the sequencer (flush is high exactly
in the drain and soft-reset states, and the soft reset only in the latter),
close the induction at depth 1 with Bitwuzla.

What the harness leaves out:

- The request queue and the fill entries are in the cache, which is not in
  the harness. Here their emptiness at ABORT_DONE rests on ``cache_idle``,
  which the cache raises only with its queue and fill entries empty. That
  link is checked in simulation by ``a_abort_done_drained``, and the idle
  rules assumed here by ``a_mesh_idle_no_request`` and
  ``a_cache_idle_no_request``, all in atw_ldc_top_chk.
- The register unit is left out, so that ABORT_DONE and its interrupt bit
  rise in the cycle after ``ev_abort_done`` is taken from the RTL, not
  proved.
- The mesh unit's own count of its bursts is not modelled. The reads on the
  bus are counted by the harness, whatever unit asked for them.

Cover tasks
^^^^^^^^^^^

- FIFO (depth 48): a watched entry read (step 14), a read after a reset that
  dropped entries (step 20), the FIFO full after more than ``2 DEPTH``
  writes, so the write pointer has wrapped (step 35), and empty after more
  than ``2 DEPTH`` reads (step 42).
- fetch (depth 16): a mesh burst at the last burst of the last mesh row
  (step 7), a line fill whose burst ends at the source buffer's last byte
  (step 8), a fill done for a cancelled fill (step 9), and eight reads in
  flight (step 14).
- abort (depth 32): ABORT_DONE after a fill was cancelled in the drain (step
  11), after reads were in flight during the abort (step 12), and after all
  eight reads were in flight during it (step 26).

Concurrent twins
^^^^^^^^^^^^^^^^

=====================================  ==============================================
property                               concurrent assertion
=====================================  ==============================================
Gray step, clear only while the far    ``a_write_gray_one_bit``,
end is held                            ``a_read_gray_one_bit``,
                                       ``a_write_clear_far_held``,
                                       ``a_read_clear_far_held`` (atw_ldc_async_fifo_chk)
entries read once, in order            ``a_read_by_number``, ``a_write_by_number``
                                       (atw_ldc_async_fifo_chk)
no hidden entry, no unused room        ``a_no_hidden_entry``, ``a_no_unused_room``
                                       (atw_ldc_async_fifo_chk)
AR address of a fill or mesh request   ``a_fill_address``, ``a_mesh_address``,
                                       ``a_ar_aligned`` (atw_ldc_fetch_chk)
fill AR for an open ID, none in        ``a_fill_id_unique`` (atw_ldc_fetch_chk)
flight
burst inside the source or mesh        ``a_fill_read_inside``, ``a_mesh_read_inside``
buffer                                 (atw_ldc_top_chk)
no read at ABORT_DONE                  ``a_abort_done_no_reads`` (atw_ldc_top_chk)
fetch and cache drained at             ``a_abort_done_drained`` (atw_ldc_top_chk)
ABORT_DONE
=====================================  ==============================================

The FIFO twins number each end's transfers and keep a copy of each entry by
number, so they check every entry, not one watched entry. The fetch
properties' twins were already in the fetch and top-level checkers.

Deliberate faults
^^^^^^^^^^^^^^^^^

Each proof was shown to fail on a fault planted in a copy of the RTL outside
the repository. PDR gives a trace from reset. The induction tasks were run
as bounded checks of depth 14 on the same harness, with Yices.

============  ============================================  ============================================
task          fault                                         result
============  ============================================  ============================================
gray          write Gray code formed with a shift of two    fails at step 15: two bits change at once
order         full when only the top bit of the read        fails at step 13: ``s_ready`` high with
              pointer is inverted                           ``DEPTH`` entries unread
shown         ``empty_reg`` stays set once set              fails at step 14: entry written, none shown
room          ``full_reg`` stays set once set               fails at step 9: room left, ``s_ready`` low
prove         upper partial product taken one pitch bit     fails at step 4: the unit's upper product
              low                                           differs from the model's
prove_wide    carry into the upper address bits dropped     fails at step 6: the AR address differs
                                                            from base plus offset
abort         drain ends without fetch idle                 fails at step 5: soft reset with reads in
                                                            flight. With soft resets assumed away in a
                                                            copy of the harness, fails at step 5: fetch
                                                            not idle and a fill open at ABORT_DONE
============  ============================================  ============================================

Limits:

- The FIFO is proved at 4 entries of 1 bit, not 64 of 26, with ideal
  synchronizers, so metastability itself is not modelled.
- The fetch proofs cover ``MAX_READ_BURSTS = 8`` and 256-bit data only. A
  count that is not a power of two is not proved.
- Rules 3 and 7 are an argument on top of the proof, not part of it.
- The abort proof leaves out the cache, the mesh unit, the filter and the
  register unit, as listed above.
