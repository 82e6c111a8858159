Protocol models
---------------

We checked the coherence protocol and the memory pipeline with two Murphi models
before writing the coherence agent. The message model (``model/coh_messages.m``)
covers the unit, the home node and the four channels, with every operation done in
one step. The pipeline model (``model/mem_pipeline.m``) runs stages T to W cycle by
cycle with the line tracker, the op table and the line store. ``make model`` runs
both with rumur, and then runs copies with one rule switched off, each of which
must fail.

Message model
-------------

The unit holds each line invalid, shared clean, unique clean or unique dirty. It
has line-store slots, tracker entries with their queued operations, and one in-order
req queue that carries ACQUIRE_UNIQUE (with the victim's eviction) and WRITE_CLEAN.
The home runs one transaction per line, keeps an owner and a sharer record and the
memory value, and plays another agent that takes lines away with SNP_SHARED and
SNP_INVALIDATE and then writes them. The rsp, snp and ack channels deliver in any
order.

Sizes:

- two lines, two slots, two tracker entries, an op table of two entries
- req holds two messages, and rsp, snp and ack hold what the protocol allows
  (one DATA_UNIQUE per tracker entry, one snoop and one ack message per line)
- a line holds one value of two, and every write changes it, so a lost or stale
  write always shows
- the victim may be any eligible slot, which covers every rotating order

Checks:

- A message that a state does not expect is an error (DATA_UNIQUE to an entry
  that is not acquiring, COMP_ACK or a snoop response the home did not wait for, a
  second snoop on a line, a snoop between DATA_UNIQUE and COMP_ACK, an eviction
  the home cannot apply).
- Ownership: a unique copy only while the home records the unit as owner, and
  the other agent writes only lines the unit does not hold. When nothing is in
  flight, the home's records and the unit's states agree.
- Data: every read and every snoop response sees the last written value, and the
  home's memory is current whenever it records no owner and waits for no eviction.
- Order: every operation executes with no older operation of its line left.
- Progress: from every state the model can drain to a state with no message,
  tracker entry or open transaction (a liveness property, stronger than a deadlock
  check).

Covers show that every crossing is reached: a snoop meets an eviction riding in an
ACQUIRE_UNIQUE, a snoop answered while a WRITE_CLEAN of its line waits in req, a
snoop meets an outstanding acquire, a snoop parks on a draining entry and the line
is re-acquired, a clean eviction queued behind a WRITE_CLEAN of its line, a tracker
number reused while its COMP_ACK is outstanding, and an acquire waiting at the home
for an open snoop or for the COMP_ACK of the line's previous acquire.

The model leaves out:

- the pipeline timing, which the pipeline model covers
- changes of the page attribute while a tracker or a message of the line is in
  flight (the attribute changes only on a quiet line)
- line contents wider than one value, and reset

Pipeline model
--------------

Every rule fires at a clock edge, and the environment acts between edges. The
model holds the T, K, I, R, A, X1, X2 and W registers, the tracker entries (line,
slot, phase, list head and tail, victim, fill buffer, parked snoop), the op table
with its linked lists, the slots (tag, state, snoop pending, data) and a req queue
with one write-clean credit. T registers its tracker match, slot match and hit, and
K decides from them. The issue stage picks snoop reads, then victim reads, fills,
replays and the hit at I.

The model has these stalls and bypasses and no others, apart from the rules decided
below:

- T sees the allocation or join made in K in the same cycle, a victim picked in K
  cancels a T match on its slot, and an entry is not released while T or K holds an
  operation of its line.
- An operation to the word of the operation in R waits one cycle at I, and X1 takes
  results from W by word (a fill forwards every word).
- A reads the line as it is after the write of W in the same cycle. This stands for
  the RAM bypass in R and the forward from W into A together.
- Snoop reads and victim reads wait while any item from I to W is on their line,
  or a hit of their line waits in K. The model registers the hit at T. The RTL
  decides it again in every cycle from the live slot state, so it never has a hit
  on a snoop-pending or evicting slot, and its issue stage leaves this wait out.
- A fill issues only after its victim has been read.
- A write takes the write-clean credit at I when its page is write-through, and
  waits there while the credit is taken.
- K stalls a primary miss without a free tracker entry or op-table entry, and a
  join without a free op-table entry.

Sizes:

- two lines of two words, two slots, two tracker entries, an op table of two
  entries, and three operations in the unit at once
- operations are reads, write-back writes and write-through writes, so the page
  attribute read at I can be anything
- each data word is marked current or stale rather than holding a value, and an
  operation must see a current operand at X1
- DATA_UNIQUE may arrive at any edge after its acquire has left req, req may
  stall for any time, and the home may snoop any line the unit holds, tracks or is
  about to evict, except between DATA_UNIQUE and COMP_ACK

Checks:

- Order: an operation executes at X1 only with no older operation of its line
  left, and no operation is lost or run twice (every op-table entry is on its own
  tracker's list, counts match, and a replay never takes a freed entry).
- Data: the operand at X1, the line read by a snoop and the line read by a victim
  read are current, and an operation never reads a line before its fill unless
  X1 forwards the fill.
- A line never has two valid slots, a tracker entry owns one slot tagged with its
  line, and an operation completes at W only on a slot that holds its line (unique
  for a write).
- Deadlock: a state in which every enabled step leaves the state unchanged is an
  error. A parked snoop that is never answered shows up this way.

The model leaves out:

- the dispatcher and D (an operation enters T whenever T is free)
- the ALU, the operand RAM, the response slots and the other two words of a line
- the home's latency and the message order on rsp, snp and ack, which the message
  model covers
- a liveness property. Rumur took too long to prove one at this size, so the
  pipeline model relies on the deadlock check, and the message model proves that
  the protocol always drains.

Results
-------

Measured by ``make model`` with two checker threads. The pipeline model's figure is from a
machine under heavy load from other jobs, and it is past the five-minute limit (see Known
issues, Checks not yet built).

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - States
     - Rules fired
     - Time
   * - message model
     - no error
     - 1,543,660
     - 7,213,356
     - 106 s
   * - pipeline model
     - no error
     - 13,617,034
     - 39,543,137
     - 1,631 s

Each of these copies changes one constant and must fail with the error given.
The counterexample trace is kept in ``build/model``.

.. list-table::
   :header-rows: 1

   * - Copy
     - Change
     - Error found
     - States
     - Time
   * - message model
     - WRITE_CLEAN and ACQUIRE_UNIQUE in separate queues
     - memory is current when the unit owns nothing
     - 5,265
     - 0 s
   * - pipeline model
     - DR-04 fix removed
     - primary miss keeps a slot that is no longer its line's
     - 657,555
     - 11 s
   * - pipeline model
     - DR-05 fix removed
     - every op-table entry is on its tracker's list
     - 3,313
     - 0 s
   * - pipeline model
     - DR-07 fix removed
     - deadlock
     - 497,872
     - 7 s
   * - pipeline model
     - fill hold removed
     - operation reads a line before its fill
     - 283
     - 0 s
   * - pipeline model
     - fill after hit removed
     - operation executes ahead of an older one of its line
     - 5,137,141
     - 108 s
   * - pipeline model
     - DR-04, DR-05 or DR-07 cover turned into an assertion
     - witness case reached (a trace of the case)
     - up to 144,302
     - 2 s

Protocol rules the model fixed
------------------------------

- The home takes every req message when it arrives. It applies the eviction or
  the WRITE_CLEAN data at once if it records the unit as owner, and holds the
  acquire until the line's open transaction closes. At most one acquire per line
  waits at the home.
- The open transaction that holds an acquire can be the line's previous acquire,
  still waiting for its COMP_ACK. This happens when the unit evicts a line and
  misses on it again while the COMP_ACK is delayed on ack.
- The home may hold an acquire for a COMP_ACK or a snoop response, which come
  from the unit. The unit never holds ack.
- An eviction always reaches the home while the home records the unit as owner,
  because a recorded owner that answers RSP_I makes the home wait for it. Only
  WRITE_CLEAN is ever dropped.
- The ack channel carries at most one message per line at a time (COMP_ACK closes
  the transaction before the home may snoop the line), so it needs no order between
  lines.
- A snoop to an entry still acquiring answers RSP_I. On SNP_SHARED the unit may
  keep its shared copy. No operation reads it, because operations join the entry,
  and the fill overwrites it.
- An eviction has left when it has entered the unit's req queue. That queue is in
  order, so a later acquire of the evicted line can never pass it.
- DATA_UNIQUE is always taken into its entry's fill buffer. Only the fill's issue
  waits (for example for a write-clean credit), so rsp never waits on req.

Pipeline rules the model fixed
------------------------------

- T registers its tracker match, slot match and hit (permission and snoop
  pending). K uses only these, changed only by the bypasses listed above.
- T, K and I move together, so a hit waiting at I holds K and T.
- A fill makes its slot unique when it issues at I and writes the line at W. Its
  entry may be released at that issue.
- A fill in R holds every operation to its line at I for one cycle, as if the fill
  wrote every word of the line. The next operation then meets the fill at W and
  takes the line by forwarding.
- A fill does not issue while the hit at I is to its line.
- Snoop reads and victim reads read the line at A and finish there. A slot stays
  snoop-pending until its snoop read reaches A.
- K also stalls a primary miss while no slot is eligible as victim. Pending snoops
  and hits in flight can exclude every free slot, so a free tracker entry does not
  guarantee a victim.
- A primary miss that keeps its line's slot claims that slot even if a snoop read
  freed it after T.
- SNP_INVALIDATE to a shared line with a read hit in flight invalidates the line at
  once and leaves the data in place. The read returns the old value and is ordered
  before the snoop. Victim choice compares slot numbers from K to W, so the slot is
  not reused under the read.
- An owned entry with an empty list is released in the first cycle in which T and K
  hold no operation of its line. A snoop that parks on such an entry re-acquires
  the line for the operation that then joins, and the fill waits for that
  operation.
- An acquire enters req only after its dirty victim has been read at A.
- The write-clean credit returns when its WRITE_CLEAN leaves on req. Acquires use
  the other places of req.
- Among candidates of one kind the issue order is free (the model takes the lower
  tracker entry).

Counterexamples
---------------

WRITE_CLEAN passed by an eviction (message model, separate queues). Line L is
unique clean on a write-through page. A write to L queues WRITE_CLEAN, and a miss
on N then picks L as a clean victim and queues ACQUIRE_UNIQUE carrying the clean
eviction of L. The acquire leaves first, the home applies the eviction and clears
its owner record, and then drops the WRITE_CLEAN because it no longer records an
owner. Memory keeps the old value of L while nobody holds it. Fix: one in-order req
queue for both kinds.

Replay reads a line before its fill (pipeline, fill hold removed). An entry holds
two operations to different words of L and its DATA_UNIQUE has arrived. The fill
issues with the first operation, and the replay of the second issues in the next
cycle because the words differ. The replay reads the slot at A two cycles before
the fill writes it, and at X1 the fill is in X2, where nothing forwards. Fix: the
fill hold above. The replay starts two cycles after the fill, which adds one cycle
to the life of a tracker entry with more than one queued operation.

Fill passes an older hit (pipeline, fill after hit removed). Line B is shared. A
read of B hits and waits at I behind a fill of another line. The next operation, a
write to B, misses because shared is not enough, keeps B's slot and sends
ACQUIRE_UNIQUE. DATA_UNIQUE returns, and the fill of B outranks the hit at I, so the
write executes before the older read, which then returns the new value. Fix: a fill
does not issue while the hit at I is to its line.

Snoop read passes a hit registered at T (pipeline, with the align stage and the
snoop read's wait for K removed). A read of B is a hit in K when SNP_INVALIDATE marks
B's slot. The snoop read issues in the next cycle and invalidates the line, and the
read, which the model had already committed as a hit, reads the line after it. The RTL
decides the hit again in every cycle from the live slot state, so the read becomes a
miss and queues behind the snoop. The model keeps the wait, and ``mem_pipe`` checks the
RTL rule with an assertion that no snoop read or victim read issues while a hit in K is
on its slot (the snoop-under-hits case drives it).

DR-04 without its fix. Line B is shared in slot 0. A read of A misses at K and picks
slot 0 as victim while a write of B in T matches slot 0. In the next cycle the write
misses at K and keeps slot 0, which now belongs to A.

DR-05 without its fix. The only queued operation of an entry for B issues while a
read of B sits in T with its tracker match. The entry is released, the read joins
it at K, and its op-table entry is on no list.

DR-07 without its fix. A snoop parks on B's entry while its two remaining
operations fill the op table and a third operation of B waits at K to join. The
snoop read waits for the join, the join waits for an op-table entry, and nothing
moves.

Directed tests
--------------

Each counterexample and each of DR-04, DR-05 and DR-07 needs a directed top-level
test. The table gives the stimulus of each. DR-04, DR-05 and DR-07 have theirs as
``top_victim_race``, ``top_release_join_race`` and ``top_snoop_hammer``. The three
counterexamples have no dedicated test yet. Their cases are reached by random
traffic: ``coh_agent`` checks the req order of WRITE_CLEAN against a later
ACQUIRE_UNIQUE, ``mem_random`` runs write-through pages under req backpressure, and
fills with several queued operations on different words occur in every memory test.
In the RTL the fill hold is the issue stage's interlock, which treats a fill in R as
writing every word of its line, and the fill-after-hit rule holds because a hit
waits in K, so no later operation of its line can miss and fill before it issues.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``coh_write_clean_victim``
     - With L unique clean on a write-through page and req held not ready, write L
       and then miss on a line whose victim is L, release req and compare the home's
       copy of L after every req message.
   * - ``pipe_fill_replay_next_word``
     - Queue AtomicStore ADD to words 0 and 1 of one missing line from two ports in
       consecutive cycles, return DATA_UNIQUE and check both results and the line.
   * - ``pipe_shared_read_before_fill``
     - Make L shared with SNP_SHARED, keep the issue stage busy with fills and
       replays of another line, read L and then write L, and answer the acquire at
       once. The read must return the old value.
   * - ``pipe_victim_race``
     - With the store full so that the next victim is line V (shared, and in a
       second run dirty), miss on X and write V in the next cycle. Check that the
       write lands after the eviction and that V never has two slots.
   * - ``pipe_release_join_race``
     - Give an entry one queued operation and dispatch another operation to its
       line so that it is in T in the cycle that operation issues. Check that the
       second operation executes and gets its response.
   * - ``pipe_parked_snoop_full_table``
     - Snoop a line while all four ports send operations to it and the op table
       is full of its joins. The snoop must be answered with current data and every
       operation must complete.
