Texel cache fill protocol
=========================

The texel cache (atw_tcache) looks up and updates its tags at once, lets misses
run ahead under later lookups, and commits fills in request-queue order. We
checked that protocol with two Murphi models. The first
works at the level of messages and covers the whole life of a fill, from
allocation through AXI read data, commit, poison and abort. The second steps
the tag pipeline cycle by cycle, with its stalls and the bypass from the update
stage to the lookup behind it.

Both run with ``make model`` (rumur, its C output built with ``-O2 -mcx16``,
two threads). ``make model-counterexamples`` rebuilds each model with one
constant flipped and passes only when the checker reports the expected
failure, so a check that has stopped biting is noticed.

Sizes
-----

Both models use the smallest cache in which requests collide. Lines 0 and 1
map to slot 0 and conflict there. Line 2 maps to slot 1, which sits in the
other tag bank, so an entry uses one line, or two lines in different slots.

.. list-table::
   :header-rows: 1

   * - parameter
     - tcache_fill.m
     - tcache_pipe.m
   * - line addresses
     - 3
     - 3
   * - slots (tag banks)
     - 2
     - 2
   * - fill entries (ARIDs)
     - 2
     - 2
   * - request queue depth
     - 3
     - 2
   * - R beats per fill
     - 2
     - not modelled
   * - lines per entry
     - 1 or 2
     - 1 or 2

The pipeline model ran close to the five-minute budget with a queue of three,
so it runs with two. That still fills the queue and stalls the queue-write
stage, and the message model covers the deeper queue.

Message model
-------------

``tcache_fill.m`` holds the tags, the fill entries, an AXI slave with its own
record of each outstanding ID, the request queue, and the data slots with their
poison bits. Each step is one message or one atomic action:

- Tag lookup of a new entry. Misses take free fill entries (lowest index
  first) and overwrite the tag. The step stalls when the queue is full or when
  fewer entries are free than the lookup misses.
- Band clear, which clears every valid bit.
- AR issue for a requested fill, and R beats for any outstanding ID in any
  order and interleaving, each OKAY or an error.
- Commit of one line of the head entry whose fill is complete (data, poison
  bit, fill entry freed), and the read of the head entry once every line it
  missed is written.
- Abort and the end of the drain.

Memory contents are a token per line address and band. A band clear or a
restart changes memory, so a line of the current band never matches one
fetched before the clear. Each fill draws its fate (all beats OKAY, or an
error on any non-empty set of its beats) when it is allocated, and the fate is
kept as ghost state with every entry that will read the line. The data path
and the poison bit are computed from the R beats alone, so the ghost is an
independent prediction. One of the two start states disables abort, so the
progress check of normal operation cannot lean on an abort.

Pipeline model
--------------

``tcache_pipe.m`` has one rule per clock edge. Its inputs per cycle are a new
lookup (empty, one of five entries, or the band-clear marker) and whether the
data side retires the head entry. The stages are:

.. list-table::
   :header-rows: 1

   * - stage
     - holds
     - action on leaving
   * - lookup
     - entry or clear marker
     - reads the tag flops, with the forward of the update stage's write of
       the same edge
   * - update
     - entry and the tag view read into it
     - hit or miss per line, fill allocation from the free list, tag write;
       the clear marker clears every valid bit and retires here
   * - queue write
     - entry with slots and fill indices
     - written into the request queue

The update stage stalls when fewer fill entries are free than the entry
misses, or when the queue-write stage is held. The queue-write stage is held
when the queue is full. Fills are abstracted: retiring the head frees its fill
entries, writes its missed lines into the data slots, and checks what it reads.

Properties
----------

.. list-table::
   :header-rows: 1

   * - group
     - check
     - model
   * - data
     - every read returns the line the entry asked for, from the current band
     - both
   * - data
     - every read is poisoned exactly when the fill that last wrote the slot
       had an error
     - fill
   * - ownership
     - a fill entry in use is owned by exactly one queued line, a free one by
       none, and a commit finds exactly one owner
     - both
   * - ownership
     - an ID is outstanding on AXI exactly while its fill entry reads or
       drops; AR never issues on an outstanding ID; an R beat always finds its
       fill entry reading or dropping; the beat counts of slave and fill entry
       agree
     - fill
   * - ownership
     - a fill entry is never freed twice
     - pipe
   * - order
     - every queued line will read its own contents: an earlier pending fill
       of the slot brings them, or the slot holds them already
     - both
   * - order
     - the tag view in the update stage equals the tag flops
     - pipe
   * - abort
     - the queue is empty and no fill entry is in use during the abort
     - fill
   * - progress
     - from every state, an idle state (queue and pipeline empty, fill entries
       free) can be reached, without an abort from the start state that disables it
     - both
   * - progress
     - from every state of an abort, the end of the drain can be reached
     - fill
   * - progress
     - deadlock detection (no state without a successor other than itself)
     - both

Entries read in queue order by construction in both models, since only the
head commits or reads. The progress checks are reachability checks (some path
reaches idle), which is what rumur offers; they show there is no deadlock, not
that every schedule makes progress.

Decisions
---------

The specification left these open, and the models fix them. Each should be
stated in the specification.

- The tag stage allocates every fill an entry needs in one cycle, or stalls.
  It never allocates part of an entry. So the fill buffer must have at least
  as many entries as an entry has lines (four), or an entry that misses all
  its lines stalls forever. The pipeline model deadlocks with one fill entry
  and two-line entries. MAX_READ_BURSTS of 8 or more meets this.
- The fill error is the OR of the error responses of all its beats, cleared
  when the entry is allocated. The commit copies it into the slot's poison
  bit.
- A fill entry is freed in the cycle its line is written into the data banks.
  The lines of one entry may be written in any order, and the entry reads only
  after all of them.
- The lookup reads the tag flops on its way into the update stage, so a lookup
  held by a stall reads them again. The update stage writes the tags and
  allocates its fills only in the cycle it moves on, so a stalled entry has
  changed nothing. The bypass forwards that write into the lookup moving
  behind it, and the band-clear marker counts as a write to every slot.
- Fill entries freed by the data side and queue space freed by a read become
  visible to the tag pipeline the next cycle.
- A band clear does not wait for the queue. Entries ahead of the marker still
  read the old band's lines, because commits are in order.
- On abort, fill requests that atw_fetch holds but has not issued on AR are
  never issued. A fill whose AR has issued keeps its entry until its last
  beat. The engine reset that ends the drain then discards every held request
  and frees every fill entry at once, so no request survives into the restart.
- The drain is complete when no read is outstanding on AXI. The engine reset
  clears every valid bit and the fill buffer's state. The data banks and
  poison bits are left as they are, because no slot is read before a commit
  rewrites it.
- An R beat for an ID with no read in flight is an AXI protocol violation. The
  RTL asserts it.

Findings
--------

With the DR2 fix (poison bit per slot) the protocol as specified passes every
check. The models found one gap and two points that need to be explicit.

- Abort with a fill request still queued in atw_fetch. The specification
  issues no new AR during an abort, but says nothing of requests already
  handed to fetch. If fetch keeps them, their fill entries stay in use with no
  owner and the drain never ends. If the cache frees the entries but fetch
  keeps the requests, they would issue after the restart on IDs that may
  belong to new fills (reasoned, not modelled). The abort decision above
  closes both.
- The bypass must cover the band-clear marker as well as tag writes. Without
  it a lookup directly behind the marker hits a line of the previous band.
- The fill buffer size must cover the lines of one entry (above).

Counterexamples as tests
------------------------

Each counterexample is written as a test of the cache. Lines A and B conflict
in one slot, and C maps to another tag bank.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - expected
   * - poison on a hit (DR2)
     - entry 1 reads C and misses. Entry 2 reads C and hits. The second beat
       of C's fill returns SLVERR, the first OKAY.
     - both entries read C poisoned, so both pixels are transparent black. One
       AR is issued.
   * - abort with a request in fetch
     - entry reads C and misses. The fill request reaches fetch, but the AR is
       held off (ARREADY low or plane-record traffic first). Abort.
     - no AR is issued after the abort, the fill entry is freed, ABORT_DONE is
       raised, and the first miss after the restart gets a valid ID and its
       own data.
   * - back-to-back lookup of one line (no bypass)
     - entries reading A in two consecutive cycles, A not cached.
     - one AR for A, the second entry hits, both read A.
   * - conflict directly behind a miss (no bypass)
     - A, one idle cycle, B, then A in the cycle after B.
     - three ARs (A, B, A). The third entry misses and reads A, not B.
   * - lookup directly behind a band clear
     - A cached, then the band-clear marker, then A in the next cycle.
     - the second A misses and is fetched again; it never reads the old
       band's line.

The models also give these tests, which the checks cover but which no flipped
constant demonstrates:

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - expected
   * - abort with reads outstanding
     - misses on A and C, both ARs issued, abort before any R beat, then the
       beats interleaved, one with DECERR.
     - the beats are accepted and dropped, ABORT_DONE is raised only after
       the last beat, and no AR reuses either ID before then.
   * - refill after an error
     - A misses with SLVERR, B evicts A, A misses again with OKAY, and hits
       on A follow each fill.
     - hits after the first fill read poison, hits after the second read A
       clean.
   * - every fill entry held
     - misses until every fill entry is in use, then a lookup that misses,
       while R data is held back.
     - the tag stage stalls, and proceeds as soon as the head commits.
   * - queue full
     - hits until the queue is full while the head waits for its fill.
     - the tag pipeline stalls without losing or repeating an entry.
   * - two-line entry with every fill but one held
     - an entry that misses two lines when one fill entry is free.
     - the entry stalls whole, allocates nothing, and proceeds after a commit.

What the models leave out
-------------------------

- Texel offsets, fractions, the two-pixel pairing and the eight data banks.
  An entry reads whole slots.
- Plane-record reads and their share of MAX_READ_BURSTS, and the order in
  which fetch issues requests (the message model issues them in any order).
- The pipeline model has no AXI and no abort. Retiring the head stands for
  its fills completing.
- Bands are collapsed to the current one and an earlier one, so an entry that
  waits across two clears is compared with the earlier band's data only.
- The fill model allocates the lowest free fill entry. The pipeline model does
  the same.
- Soft reset is the same drain as abort and is not modelled apart.

Results
-------

Output of ``make model`` (the whole target took 1 min 37 s, builds included;
an earlier run of the same models took 59 s and 43 s, so times vary with the
machine's load):

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time
     - result
   * - tcache_fill
     - 678,865
     - 3,904,168
     - 47 s
     - no error found
   * - tcache_pipe
     - 156,751
     - 2,181,137
     - 35 s
     - no error found
