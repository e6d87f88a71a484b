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
