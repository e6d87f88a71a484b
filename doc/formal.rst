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

``make formal`` runs every task under ``build/formal`` and prints one line per
task with its result, its depth and its run time. It fails when a task fails,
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
runs. The whole ``make formal`` takes about seven minutes.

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
