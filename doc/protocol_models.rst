Protocol models
---------------

We checked the coherence protocol and the memory pipeline with two Murphi models
before writing the coherence agent, and lock forwarding between two dies with a
third before writing the link unit (see `Forwarding model`_). The message model
(``model/coh_messages.m``) covers the unit, the home node and the four channels, with
every operation done in one step. The pipeline model (``model/mem_pipeline.m``) runs
stages T to W cycle by cycle with the line tracker, the op table and the line store.
``make model`` runs all three with rumur, and then runs copies with one rule switched
off, each of which must fail.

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

Every rule fires at a clock edge. The operation that D accepts is chosen with the
edge, and the home acts between edges (req handshakes, DATA_UNIQUE and snoops). The
model holds the two-entry D queue, whose head is the operation that T compares, the
K, I, R, A, X1, X2 and W registers, the pick register, the tracker entries (line,
slot, phase, list head and tail, victim, fill buffer, parked snoop), the op table
with its linked lists, the slots (tag, state, snoop pending, data) and a req queue
with one write-clean credit. T registers its tracker match, slot match and hit, and
K decides from them. The issue stage takes snoop reads, then victim reads, then the
fill or replay picked in the previous cycle, and then the hit at I, except that a
replay passed over takes the turn (see the list below).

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
- A replay that is ready in a cycle in which a victim read or a fill issues takes the
  turn. Ready means that nothing but the items ranked above it and a write-clean credit
  hold it. In the next cycle no victim read issues, and the pick made at the end of the
  passing cycle names a replay ahead of any fill. The turn lasts while the replay stays
  ready and does not issue. With one pick register, a fill passes over a replay when the pick
  names the fill while another entry could replay, which stands for the two picks of the
  specification.
- K stalls a primary miss without a free tracker entry or op-table entry, and a
  join without a free op-table entry.
- D accepts at most one operation a cycle, and only while the D queue held fewer
  than two at the start of the cycle. T takes the head of the queue when K is empty
  or moves on in the same cycle.
- A fill or replay is picked a cycle ahead from the tracker state at the start of
  the cycle, fills first. I checks the picked entry again on the current state: it
  must still be valid with a non-empty list, and hold its DATA_UNIQUE with the victim
  read, or own its line without a parked snoop. The operation issued is the head
  read at I, and the same-word and fill interlock, the write-clean credit and the
  fill-after-hit rule apply to it there. An issue updates its entry at the end of the
  cycle, so a pick made in that cycle may name the same entry, which then issues its
  next operation or nothing.

Where the model departs from the issue stage of the specification, or where the
specification leaves the pick open, the model takes these choices:

- The pick looks at tracker state only. Everything that depends on the item in R,
  on credits or on the hit at I is checked at I.
- The specification makes two picks, one among fills and one among replays. The model
  keeps one pick register, which names an entry, and I issues a fill or a replay
  according to the entry's state at I. A fill pick and a replay pick of two different
  entries in one cycle are therefore left out.
- A refused pick is not held over, and the hit in K issues in its place when its own
  stalls allow. The specification now keeps a pick on an entry that did not issue (DR-41),
  which the model leaves out.

Sizes:

- two lines of two words, two slots, two tracker entries, an op table of two
  entries, and three operations in the unit at once, the D queue included
- operations are reads, write-back writes and write-through writes, so the page
  attribute read at I can be anything
- each data word is marked current or stale rather than holding a value, and an
  operation must see a current operand at X1
- DATA_UNIQUE may arrive at any edge after its acquire has left req, req may
  stall for any time, and the home may snoop any line the unit holds, tracks or is
  about to evict, except between DATA_UNIQUE and COMP_ACK

These are the smallest sizes at which every fault copy below still fails. The
fill-hold case needs two words of one line, the DR-04 case needs two tracker
entries in use at once, and the DR-07 case needs a full op table with a join waiting
in K, which makes three operations.

At three operations the second D queue entry is never used, because K stalls only
while another operation waits at I or in the op table. The constant ``D_EXTRA`` lets
a fourth operation wait there, so that the queue fills while K stalls, and
``make -C model dqueue`` runs the model that way. That run takes far longer than five
minutes (see Results), so ``make model`` leaves it out.

The operation that D accepts is chosen with the clock edge that ends its cycle, and
goes to the tail of the D queue after T has moved on. As a rule of its own, the
acceptance adds every state between it and the edge. With ``D_EXTRA`` that version had
passed 16 million states when we stopped it, against 9.6 million in all for this one.

A pick that I will refuse whatever the home does before the next edge (its entry is
gone, its list is empty, its snoop is parked, or R holds its word or its fill) is
cleared at the edge, because it cannot change what happens next.

Every field that no valid item uses is undefined. This covers stage registers that
hold no item, free tracker and op-table entries, the list head and tail of an empty
entry, and the tracker field of a req message that is not an acquire. An invalid
slot keeps its tag only while a tracker entry owns it, and its data only while a
read is still in flight on it or its dirty victim has not been read. A slot waiting
for its fill therefore has no data, and an operation that reads it without the fill
forwarded fails the check. Lines, words, slots, tracker entries and op-table entries
are scalarsets, so states that differ only by a renaming are counted once. Before
the idle slots were cleared and the tracker entries made symmetric, the model
explored 13.6 million states.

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
- Fair issue: a ready replay is never passed over by a victim read or a fill in two
  cycles in a row, with only snoop reads or its wait for a credit between them.
- Deadlock: a state in which every enabled step leaves the state unchanged is an
  error. A parked snoop that is never answered shows up this way.

The model leaves out:

- the dispatcher's age pick among the ports, which the D queue does not see
- snoops passing through T and K. A snoop acts between edges and never holds T, so
  the rule that a snoop passes over the head of the D queue at most once in a row is not
  modelled. The dispatcher's assertions, the properties of ``make formal`` and the
  snoop storm phase of ``mem_pipe`` check it.
- the ack credit of a fill (stall 6). The model has no ack channel, and a fill that
  waits for its credit only loses issue cycles. The rule that alternates the last ack
  entry between a refused snoop and the fills is therefore not modelled either. The coherence agent's assertions and
  the snoop storm phase of ``coh_agent`` check it.
- any other order of the pick, which takes fills before replays and the lower entry
  first, where the specification rotates each pick past the entry it named last
- the second D queue entry, which three operations never fill (``D_EXTRA`` above)
- the ALU, the operand RAM, the response slots and the other two words of a line
- the home's latency and the message order on rsp, snp and ack, which the message
  model covers
- a liveness property. Rumur took too long to prove one at this size, so the
  pipeline model relies on the deadlock check, and the message model proves that
  the protocol always drains. An operation passed over forever is a cycle of states and
  not a deadlock, so the model cannot show starvation. The fair-issue check is the part
  of the turn rule that a safety check can state.

Results
-------

Measured by ``make model`` with two checker threads, on a machine shared with other jobs
(load average 34 to 42 on eight cores). Time is the checker's own wall time, and
generating and compiling each checker takes a few minutes more at that load, so the whole
target took 43 minutes. The five-minute limit could not be checked at that load. The pipeline model explores about 3% fewer states and fires 5% more
rules than the version without the pick register and the D queue, which took 193 s at a load
average of 4 to 9. Run by hand on the same machine, the two checkers took 558 s and 427 s of
processor time.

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
     - 209 s
   * - pipeline model
     - no error
     - 6,950,831
     - 21,752,376
     - 934 s
   * - pipeline model with the replay turn (``make model``, one checker thread)
     - no error
     - 6,948,687
     - 21,750,168
     - 677 s
   * - pipeline model with ``D_EXTRA`` (``make -C model dqueue``)
     - no error
     - 9,579,148
     - 65,528,127
     - 2,865 s

The row with the replay turn is from the latest ``make model``, run with ``THREADS=1`` at a
load average of 5 to 16, in which the message model took 291 s and the whole target, every
fault copy failing as expected, took 40 minutes. The turn leaves the state
count within 0.1% of the run before it, and the cover of a replay passed over once is hit 3,360
times. A copy with the turn switched off reached 4 million states in 509 s without an error
before it was stopped. It cannot fail at this size: a second pass in a row needs a victim read
or fill of another entry in the next cycle, and with two tracker entries only one other entry
exists, whose victim read and fill never issue in consecutive cycles. That copy is therefore
not part of ``make model``. The ``D_EXTRA`` run was made once by hand, at a load average of 36
to 50, on a revision that differs from this one only in its covers and comments and in the
replay turn. ``make -C model dqueue`` has not
been run, and ``make model`` leaves it out.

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
     - 6,884
     - 1 s
   * - pipeline model
     - DR-04 fix removed
     - primary miss keeps a slot that is no longer its line's
     - 700,327
     - 47 s
   * - pipeline model
     - DR-05 fix removed
     - every op-table entry is on its tracker's list
     - 624
     - 0 s
   * - pipeline model
     - DR-07 fix removed
     - deadlock
     - 212,836
     - 13 s
   * - pipeline model
     - fill hold removed
     - operation reads a line before its fill
     - 70,154
     - 4 s
   * - pipeline model
     - fill after hit removed
     - operation executes ahead of an older one of its line
     - 6,260,105
     - 534 s
   * - pipeline model
     - check of the pick at I removed
     - replay of a freed op-table entry
     - 442
     - 0 s
   * - pipeline model
     - head taken when the pick is made
     - replay of a freed op-table entry
     - 8,757
     - 1 s
   * - pipeline model
     - D accepts whatever the D queue holds
     - D queue overflow
     - 74,179
     - 11 s
   * - pipeline model
     - DR-04, DR-05 or DR-07 cover turned into an assertion
     - witness case reached (a trace of the case)
     - up to 411,216
     - 23 s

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

Pick trusted at I (pipeline, check at I removed). A read and a write of L wait on one
entry. The fill runs the read, and the replay of the write then issues as the last
queued operation while a second read of L reaches K and joins. The pick made in that
cycle names the entry, whose list is empty at the start of the next cycle. Without the
check, I issues the entry anyway, and its head still points at the op-table entry
that the write has just freed, so the write would run a second time.

Head read at the pick (pipeline, head taken when the pick is made). A write and a
read of L wait on one entry when DATA_UNIQUE arrives. The pick names the entry and
keeps its head in the cycle in which the fill issues with that head. At I the kept
head is the op-table entry that the fill has just freed, so the write would run again
and the read would be skipped. The operation issued must be the head read at I.

D queue overfilled (pipeline, D accepts whatever the queue holds). A WRITE_CLEAN of L
waits in req, so a second write-through write of L waits at I for the credit. A read
of L waits in K behind it, T and the second D queue entry hold two more reads, and D
takes another operation into the full queue. With the limit in place D stops taking
operations while the queue holds two, and ``req_ready_o`` falls.

Directed tests
--------------

Each counterexample and each of DR-04, DR-05 and DR-07 needs a directed top-level
test. The table gives the stimulus of each. DR-04, DR-05 and DR-07 have theirs as
``top_victim_race``, ``top_release_join_race`` and ``top_snoop_hammer``, and the
three counterexamples as ``top_write_clean_victim``, ``top_fill_replay_next_word``
and ``top_shared_read_before_fill``. These three count the rounds that reach their
case, as seen at the coherence port and the dispatcher's observation point, and
fail when none does. The reference model checks every result, every req message and
the home's memory.

In the RTL the fill hold is the issue stage's interlock, which treats a fill in R as
writing every word of its line, and the fill-after-hit rule holds because a hit
waits in K, so no later operation of its line can miss and fill before it issues.
The third test therefore cannot make the fill overtake the read. Its case is the
stimulus that would allow it: the read of the shared line accepted ahead of the
write, held longer than an unloaded hit, and the write sending ACQUIRE_UNIQUE.

The pick made a cycle ahead and the D queue gave no counterexample in the full
model. The D queue copy has no directed test, because its case needs D to accept an
operation while the queue is full. The pick's two fault copies show what the check at I and the head read at I guard against, and both cases
need an entry whose list empties or moves on in the cycle the pick is made.
``top_fill_replay_next_word`` drives the second one, a fill followed by a replay of
the same entry. ``top_last_replay_join`` drives the first: a late operation joins in
the cycle in which the last queued operation issues, as the fill or as a replay, or
in the cycle after it, on that operation's word or on another. The test finds these
rounds from the acceptance cycles and the W cycles at the two observation points,
and fails when one of its eight cases is never reached.

The specification leaves the choice of victim free. ``top_write_clean_victim``
writes the held line whose ACQUIRE_UNIQUE is oldest and counts a round only when
the miss that follows really evicts that line.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``top_write_clean_victim``
     - Fill the store with lines that are unique clean on a write-through page. With
       req held not ready, write L, then read a new line, so that its miss picks L
       as clean victim. Release req, and check that the WRITE_CLEAN of L leaves
       before the eviction and that the home's copy of L holds the write.
   * - ``top_fill_replay_next_word``
     - Queue AtomicLoad ADD to two to four words of one missing line from different
       ports in consecutive cycles, return DATA_UNIQUE and check every result and
       the line.
   * - ``top_shared_read_before_fill``
     - Make L shared with SNP_SHARED, keep the issue stage busy with fills and
       replays of other lines, read L and then write L, and answer the acquire at
       once. A read accepted ahead of the write must return the old value.
   * - ``top_victim_race``
     - With the store full so that the next victim is line V (shared, and in a
       second run dirty), miss on X and write V in the next cycle. Check that the
       write lands after the eviction and that V never has two slots.
   * - ``top_release_join_race``
     - Give an entry one queued operation and dispatch another operation to its
       line so that it is in T in the cycle that operation issues. Check that the
       second operation executes and gets its response.
   * - ``top_snoop_hammer``
     - Snoop a line while all four ports send operations to it and the op table
       is full of its joins. The snoop must be answered with current data and every
       operation must complete.
   * - ``top_last_replay_join``
     - Queue two or three atomics on a missing line, and send a fourth to the line at
       every offset around the fill, on the word of the last queued operation or on
       another. Check every result, and count the rounds in which the fourth reaches K
       in the cycle the last replay issues or in the cycle after it.

Forwarding model
----------------

The forwarding model (``model/fwd_link.m``) covers one requester die and one home die
with the link between them. The block is the same RTL on both dies, and the two
directions of forwarding share only the alive and ready levels, so we model one
direction. Every step of a side is atomic, and the model has no clock. A level or a
message may therefore arrive at any time after it was sent, which is looser than the
fixed latency L of the adapter. A pass therefore holds at every L, and we checked each
new counterexample below by hand against a fixed L, except the one marked.

``make -C model fwd`` runs this model and its fault copies alone, and ``make model``
runs them with the other two models.

What the model holds
~~~~~~~~~~~~~~~~~~~~

- The requester has three threads and a forward table of two entries. Each thread has
  its peer-busy bit, the peer wake that came before its answer, and a wait on a lock of
  its own die, which starts and ends at any time. A thread has at most one forwarded
  command open. The commands are ACQUIRE and RELEASE.
- The home has its intake (one forwarded command not yet accepted by S0), one command
  accepted by S0, which leaves S1 in one step, an answer FIFO of two places and one
  exclusive FIFO lock. The lock's queue holds a node for each peer thread and for the
  home's own thread, which acquires and releases at any time. A live peer node can time
  out at any time and then sends its wake.
- Each direction is one in-order wire. The requester sends fwd req, alive and ready,
  and the home sends fwd rsp, fwd wake, alive and ready. The requester takes every
  message. The home stalls fwd req while its one-place intake is full, and a later
  level may then pass the stalled command in the adapter. The specification has the
  home take every message at once, so this stall only adds orders that the block never
  shows.
- Either side resets at any point, up to three resets in a run, with any length and
  back to back. A rule that stops all further resets can fire in any state, so the
  future without resets is checked from every state. The adapter drops every message in
  flight, but no level, when a side enters or leaves reset, and a side in reset drops
  what reaches it.
- The link levels follow the specification. Ready is low while the side sees the
  peer's alive low or has its peer-down flag set, the link is up while both readies
  are high and the peer's ready has been seen low since the side's own reset, and a
  side drops every message that arrives while its link is down.
- After a reset, alive stays low until the peer has seen it fall and everything the
  peer sent before that has arrived (see the first decision below). A checker message
  on the wire stands for that time.

Fields that no valid item uses are undefined, and threads and forward-table entries are
scalarsets.

Checks
~~~~~~

- A message that the receiving state does not expect is an error: an answer to a free
  forward-table entry, a peer wake to a thread that is not peer-busy or that sleeps on
  its own die, a second early wake, or a wake before an answer other than WAITING.
- One answer per forwarded command in each life of the requester. Every message and
  node carries a checker bit that is set when the requester ends the command or wait
  it belongs to, by its reset or by its clean-up. Such an answer or wake must never be
  taken.
- No grant to a thread of a dead life. A hand-off never grants a peer node of a dead
  life while peer-down is set. Once the home has seen the fall and cleaned up, it holds
  no command, node or lock of a dead life, and it never executes a command that the
  requester has already answered.
- The answer FIFO never overflows.
- One wait per thread. A thread that sleeps on its own die is not peer-busy and has no
  live node at the home, and a peer-busy thread whose answer has come has a live node
  at the home or its wake on the way, unless the home has been reset.
- The link settles. From every state the model can reach a state in which both links
  are up and nothing is open, queued or in flight (a liveness property). Every
  clean-up answers a reset of the other side, so there are never more clean-ups than
  resets, which catches the clean-ups in turn of LF-03 that the liveness property
  cannot see in an untimed model.

Covers show that the model reaches a flush of the intake and of the answer FIFO, an
answer dropped after peer-down, a revoked peer holder, a full forward table and a full
answer FIFO, a peer wake ahead of its WAITING answer, a requester reset during the
home's clean-up, a home reset with answers in its FIFO, and a second reset before the
link is up.

The model leaves out:

- the cycle timing, so the wake times of L + 2 and every cycle count of the
  specification, and the fixed latency itself
- the other direction, and a die that is requester and home at once
- status reads, ACQUIRE_SHARED, WAIT, semaphores, condition variables, priority and
  reader-writer locks, walkers, requeues and the revoke slot's place at S0 (LF-05)
- deadlines other than a timeout at any time, the try-lock refusal, status words and
  error capture
- more than one open forwarded command per thread

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - States
     - Rules fired
     - Time
   * - forwarding model (``make -C model fwd``)
     - no error
     - 250,444
     - 1,228,860
     - 20 s

The whole ``make -C model fwd`` target, with every copy below failing as expected, took
184 s at a load average of about 13, most of it in the two copies that explore more
than 200,000 states. The rest of ``make model`` was not run with this model in it. A
copy that allows four resets in a run, run once by hand, found no error in 437,751
states and 38 s.

Each copy changes the rules as given and must fail with the error shown. The
checker runs on two threads, so a copy that breaks more than one check may report
either error first, and the copy accepts each of them.

.. list-table::
   :header-rows: 1

   * - Copy
     - Change
     - Error found
   * - ``fwd_link_plan_short``
     - the plan's link rules, alive not held
     - no lock or node of a dead life after the home's clean-up, or an answer to a
       free forward-table entry
   * - ``fwd_link_spec_levels``
     - alive not held
     - no lock or node of a dead life after the home's clean-up, or an answer to a
       free forward-table entry
   * - ``fwd_link_plan_levels``
     - the plan's link rules, alive held
     - link settles and drains
   * - ``fwd_link_home_hold``
     - the home's alive not held
     - no lock or node of a dead life after the home's clean-up, or an answer to a
       free forward-table entry
   * - ``fwd_link_requester_hold``
     - the requester's alive not held
     - answer to a free forward-table entry (or another error of a stale message)
   * - ``fwd_link_flush``
     - no peer-down flag, flush or wait for S1 (LF-02)
     - no lock or node of a dead life after the home's clean-up
   * - ``fwd_link_expire``
     - peer nodes stay eligible until the clean-up drops them
     - peer node of a dead life granted after peer-down
   * - ``fwd_link_one_level``
     - one level per side, the plan's rules, no hold, no traffic (LF-03)
     - more clean-ups than resets
   * - ``fwd_link_answer_state``
     - every answer clears peer-busy (LF-01)
     - one wait per thread
   * - ``fwd_link_early_wake``
     - a wake before its answer is forgotten
     - peer-busy matches an open acquire or a wait at the home
   * - ``fwd_link_fifo_depth``
     - answer FIFO one place shallower than the table (LF-04)
     - answer FIFO overflow

Decisions
~~~~~~~~~

These rules are not in the plan, or the model had to choose between readings of it.
They belong in the specification.

- After its reset, a side holds ``link_alive_o`` low until the peer has seen the
  fall and every message and level that the peer sent before then has arrived and been
  dropped. At a fixed latency this is at least 2L cycles plus the peer's reaction time
  from ``link_alive_i`` to its outputs. The block cannot know L, so the specification
  takes the largest L from the configuration field ``link_latency`` and holds alive low
  for 2 x ``link_latency`` + 2 cycles, and the testbench checks its link model's L
  against that field. Without
  the hold, no rule on the levels that we tried tells a fresh reaction of the peer from
  one still in flight (see the counterexamples).
- The two levels per side stay. Because ready follows the peer's alive, a single
  level that falls during the clean-up makes a reset of one side start a clean-up at
  both, even with the hold (a copy run by hand failed with more clean-ups than
  resets).
- With the hold, nothing ever reaches a side whose link is down, so the rule that drops
  such messages never acts in the model. We keep it as a second line of defence.
- Peer nodes count as expired from the cycle the peer-down flag is set, not from the
  start of the clean-up, because a walk may visit them in between.
- A forwarded command accepted by S0 before the fall still executes, and may grant at
  once. The clean-up revokes that hold, and the command's answer is dropped.
- The requester takes every fwd rsp at once, so answers wait only in the home's FIFO.
- A peer wake of a thread with an open ACQUIRE is remembered, and otherwise ends the
  thread's peer wait.
- A thread has one forwarded command open at a time in the model. The RTL may allow
  more, and the one-answer check then has to hold per tag.

Counterexamples
~~~~~~~~~~~~~~~

Short home reset (plan's rules, ``fwd_link_plan_short``). Die B, the home, is reset
for two cycles. Before die A sees B's alive fall, A forwards an ACQUIRE, which leaves
after B's reset has ended and is not dropped. A then sees the fall, answers the entry
SLVERR and clears peer-busy. B's new life takes the ACQUIRE and grants the lock to the
thread. Expected: a command that its requester answered with SLVERR has no effect at
the home. Seen: the lock is held for good by a thread that was told the acquire
failed, and the GRANTED answer reaches a free forward-table entry (or one that a later
command has taken). The same holds in the other direction: A's short reset lets an
answer or a peer wake of A's old life reach its new life. Fix: the alive hold. Test:
``dual_short_reset``.

Two home resets within 2L (specification's rules, ``fwd_link_spec_levels``). With
L = 20, B is reset in cycles 0 to 1 and 25 to 26. A sees B's first fall in 20 and its
ready is low in 21 to 24. A's link is up from about 26 with B's second life, and A
forwards an ACQUIRE in 30, after B's second reset has ended. B's third life sees A's
ready low in 41 to 44 and high from 45, which it takes for A's answer to its own
reset, so its link is up from 46. The ACQUIRE arrives in 50 and is granted. A sees
B's second fall in 45 and answers the entry SLVERR. Expected and seen as in the case
above. Fix: the alive hold, which keeps B's alive low until A's reactions to both
falls have arrived. Test: ``dual_double_home_reset``, which resets the home twice with
the second reset starting less than 2L after the first ends and lasting less than L,
while bit-15 commands are sent in every cycle.

Long requester reset (plan's rules, ``fwd_link_plan_levels``). A is reset for longer
than 2L plus B's clean-up. B sees A's alive fall, cleans up, and its ready falls and
rises again while A is still in reset. Expected: A forwards once B's clean-up is done.
Seen: A never sees B's ready low after its own reset, so its link never comes up and
every bit-15 command is refused with PeerDown. The specification's rule that ready is
low while the peer's alive is seen low fixes this, because B's ready then stays low
until A's alive is high again. Test: ``dual_long_reset``.

Short requester reset after a clean-up (specification's rules, only the home's alive
held, ``fwd_link_requester_hold``). B has just cleaned up after an earlier reset of A
and its ready rise is still on the way when A is reset again for a short time. A's new
life sees B's ready low and then high, so its link comes up, and an answer that B sent
before it saw the second reset reaches a free forward-table entry. The trace depends
on a level arriving late against another, and we have not worked out whether a fixed
L allows it (this is the case not checked by hand). The requester's alive hold removes
it. Test: ``dual_double_requester_reset``.

The copies for LF-01 to LF-04 and for the rule that peer nodes expire at the flag show
the review's cases again. LF-02 (``fwd_link_flush``): a forwarded ACQUIRE waits in
the intake when A is reset, B cleans up at once and the ACQUIRE then creates a node
of the dead life. LF-03 (``fwd_link_one_level``): a reset of A makes B clean up and
drop its one level, which A takes for a link down and cleans up too. Their tests are
those of the review table: ``dual_answer_state``, ``dual_requester_reset``,
``dual_short_reset`` and ``dual_rsp_stall``. The early wake belongs in
``dual_answer_state`` with fwd rsp stalled, and the expiry at the flag in
``dual_requester_reset``, whose walk must reach a peer node between the flag and the
clean-up.
