=============
Design review
=============

The plan was checked before design work started. Each fault below comes with the concrete case
that breaks it, and the fix is now part of the design and of the interface specification. The
last column names the tests in ``dv/tests.txt`` and the runs that cover it.

.. list-table:: Faults and fixes
   :header-rows: 1
   :widths: 7 8 33 32 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-01
     - high
     - With every miss sending ACQUIRE_UNIQUE, COMP_ACK and a victim writeback on req, req needs
       1.05 messages per cycle at 0.35 misses per cycle, which caps misses at 0.333 per cycle
       (0.25 on write-through pages).
     - COMP_ACK moves to the ack channel. A unique victim's eviction rides in the ACQUIRE_UNIQUE
       of the miss that chose it. At most two req messages per miss remain.
     - top_miss_rate_wb, top_miss_rate_wt (0.360 and 0.354 misses per cycle)
   * - DR-02
     - high
     - A 64-byte write burst to a write-through line sent a whole-line image with each beat's
       WRITE_CLEAN, read before the older beats had been written, so the home kept stale words.
     - WRITE_CLEAN carries only the bytes its operation wrote, with a byte mask. A dirty line on
       a page turned write-through stays dirty until eviction.
     - top_write_through_burst, mem_random (each WRITE_CLEAN checked against the reference as it arrives)
   * - DR-03
     - high
     - A write-through write passed issue while the write-clean queue had one free entry, or its
       page turned write-through after it passed issue, and its WRITE_CLEAN found no room at W.
     - The page attribute is read at issue and a write-clean credit is taken there.
     - top_write_through_burst, mem_random (req held back by the home, a page turned write-through in mid-traffic)
   * - DR-04
     - high
     - A line picked as victim still matched in T in the cycle its victim read issued, so a later
       write hit it and was lost from the writeback or reached the home ahead of the eviction.
     - The victim is marked evicting when K picks it and never hits again. Later operations to
       it miss and wait until the eviction has left on req.
     - top_victim_race, mem_pipe, pipeline model
   * - DR-05
     - high
     - An entry's last queued operation issued while another operation to the line sat in T with
       a registered match, which then joined the released entry and was never replayed.
     - An entry is not released while T or K holds an operation to its line.
     - top_release_join_race, mem_pipe, pipeline model
   * - DR-06
     - high
     - SNP_SHARED left a unique line snoop-pending, a write then missed and took a second slot,
       and the line ended with two valid slots, one of them stale.
     - A miss to a line that still has a valid slot keeps that slot. An assertion checks one
       valid slot per line.
     - top_snoop_shared_write, top_shared_read_before_fill, mem_pipe, one-slot assertion in every
       test
   * - DR-07
     - high
     - With a snoop parked on a busy line, joins kept arriving, the snoop read waited for them,
       the operation table filled and K stalled for good.
     - Snoop and victim reads wait only for hits in K and for issued operations, never for
       joins.
     - top_snoop_hammer, mem_pipe
   * - DR-08
     - high
     - The same-word interlock looked at X1, so two dependent operations issued back to back and
       X2's compare fed X1's adder in one cycle, about 2.2 ns.
     - The interlock compares against the operation in R, and results forward only from W.
     - top_same_word_rate (0.500 per cycle), mem_atomics, ``make synth-unit UNIT=bfa_execute``
   * - DR-09
     - high
     - An acquire whose deadline was one cycle ahead at S1 passed the insertion check but missed
       its equality comparator, so it never timed out and could be granted late.
     - The insertion check covers the look-ahead window, and such a node is written already
       expired and wakes at D + 2.
     - lock_engine (deadlines 0 to 4 cycles after S1), sync_timeout
   * - DR-10
     - high
     - A hand-off that skipped expired nodes held S1, so a release accepted one cycle later woke
       its waiter at t + 5 or later.
     - S2 makes only the first visit and longer hand-offs continue in four walkers. The engine
       holds commands only before acceptance.
     - lock_engine (back-to-back releases), sync_handoff (long walks under traffic)
   * - DR-11
     - high
     - An acquire from a thread whose node was still linked waited at S1 for the unlinker, which
       skips the lock in S1, so the sync lane hung.
     - S1 reads descriptors with same-cycle writes forwarded. The own-node wait happens at S0,
       for acquires only, and that node is unlinked first.
     - lock_engine, sync_timeout (acquire at once after TIMEOUT)
   * - DR-12
     - medium
     - Readers queued behind a released writer woke at t + 4, t + 5 and t + 6 instead of
       together.
     - Consecutive readers form a numbered run, and one visit grants every live member of the
       run.
     - lock_engine, sync_modes
   * - DR-13
     - high
     - A tracker entry is freed when its last operation issues, so its number came back in a new
       ACQUIRE_UNIQUE before the old COMP_ACK had been sent, and a home that matched COMP_ACK on
       the tracker number closed the wrong transaction.
     - COMP_ACK carries the line as well as the tracker number, and the home matches it on the
       line.
     - mem_random and every memory test (the home model matches COMP_ACK on the line), message model
   * - DR-14
     - high
     - A RELEASE on a reader-writer lock from a thread that held nothing lowered the reader count,
       so a writer could be granted while a reader still held the lock.
     - Each reader-writer lock keeps a reader set, one bit per thread (256 x 128 flops). RELEASE
       checks and clears it, and a non-holder's RELEASE is rejected.
     - lock_engine, sync_modes (reader-set rejections)

Second round
------------

A second pass over the plan raised six cases. The table gives the resolution of each. Cases 2 and
3 produced the new fixes DR-14 and DR-13 above, and the others are settled by rules in the
interface specification.

.. list-table:: Cases of the second round
   :header-rows: 1
   :widths: 5 32 40 23

   * - Case
     - Question
     - Resolution
     - Covered by
   * - 1
     - A priority node is inserted ahead of the node a running hand-off would visit next.
     - It is visited in the cycle after its insertion and the walk then resumes. A walk that ends
       in the cycle in which S1 handles an acquire of the lock lets S1 grant at once.
     - sync_modes, lock_engine
   * - 2
     - A reader-writer lock cannot tell whether a releasing thread is a reader.
     - A reader set per lock (DR-14). ACQUIRE or ACQUIRE_SHARED by a current reader is rejected
       as already held.
     - sync_modes, lock_engine
   * - 3
     - A COMP_ACK can arrive after its tracker number was reused.
     - COMP_ACK carries the line (DR-13).
     - every memory test, message model
   * - 4
     - A WRITE_CLEAN and a later ACQUIRE_UNIQUE that evicts or re-acquires the same line could
       pass each other on their way to req.
     - Both share one in-order queue in the coherence agent, so req messages leave in the order
       they were created.
     - coh_agent, top_write_clean_victim, mem_random, message model
   * - 5
     - A wake can arrive before the B of the command that made the thread wait.
     - Each thread keeps a sticky wake-pending bit, cleared before ACQUIRE, ACQUIRE_SHARED or
       ARRIVE and set by its wake, and does not sleep while it is set. The testbench thread
       models do the same.
     - sync_modes
   * - 6
     - An expired writer sits between two reader runs, or at the head of a lock that readers
       hold.
     - The unlinker merges the two runs when it removes the writer. When it removes the head of a
       lock held by readers and the new head is a reader, a hand-off starts as if it were a
       release, with its first visit in the next cycle.
     - sync_modes, lock_engine

Memory pipeline for the 600 MHz clock
-------------------------------------

The memory pipeline was re-planned for the clock (a two-entry D queue, an align stage A before
X1, issue updates that land a cycle late) and reviewed in the same way, from the requirements
and the specification alone. Every fault below turned out to be a rule that the RTL already
had and the specification did not state, so the fix is the text now in the specification's
memory pipeline section. The tests named were already in the suite, apart from the burst to a
missing line, which ``mem_pipe`` now drives directly.

.. list-table:: Faults and fixes in the memory pipeline plan
   :header-rows: 1
   :widths: 7 8 33 32 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-20
     - high
     - K acted on T matches that missed K's own update and I's release. Two beats of a burst to
       a missing line both became primary misses, a hit in T to a slot that K took as victim
       wrote a line after its eviction, and an operation in T joined an entry that I released.
     - T compares its line with K's, and K adds the entry it allocated in the previous cycle.
       K reads the matched slot's state in its own cycle. An entry is not released while T or
       K holds a match to it.
     - mem_pipe (burst to a missing line, victim race, release race, one-slot and list
       assertions), top_victim_race,
       top_release_join_race, top_write_through_burst, pipeline model
   * - DR-21
     - high
     - With ack held by the home, snoops to lines the unit does not hold filled the ack queue
       with RSP_I, and the next answer had no place.
     - The coherence agent passes a snoop to the pipeline only with an ack entry reserved for
       its answer, and holds the rest at its port.
     - coh_agent (snoops held during ack stalls, reservation assertion)
   * - DR-22
     - medium
     - A replay or fill picked a cycle ahead named the entry that was issuing, and could run
       the same operation twice.
     - The operation issued is the entry's head read at I, and an issue moves the head at the
       end of its own cycle.
     - mem_pipe (one-issue-per-entry and list assertions), formal_mem (one response per
       request)
   * - DR-23
     - medium
     - A miss to a line still held in a slot took a second slot, or sent ACQUIRE_UNIQUE while
       the line's snoop was still unanswered.
     - Such a miss keeps the line's slot, and its victim read waits while the slot is
       snoop-pending.
     - mem_pipe (shared snoop then write, snoop under hits), top_snoop_shared_write, one-slot
       assertion
   * - DR-24
     - low
     - A victim read waiting for items in R to W on its slot would add up to four cycles to a
       tracker entry's life and miss 0.35 misses per cycle on write-through pages.
     - A slot with an item from R to W is never chosen as victim.
     - top_miss_rate_wb (0.360 per cycle), top_miss_rate_wt (0.354 per cycle)

Lock path for the 600 MHz clock
-------------------------------

The sync specification was reviewed again after the lock pipeline was retimed (timebase
registered on entry, walk copies corrected for S1's insertion one cycle late, holder and reader
bits read at acceptance). The lock engine's findings are below, and those on the registers
and the barrier unit follow in the next section.

.. list-table:: Faults and fixes in the lock path plan
   :header-rows: 1
   :widths: 7 8 33 32 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-30
     - medium
     - A reader-writer lock is held by reader 1. The unlinker removes the expired writer at the
       head and starts a walk, which skips an expired reader and makes its last visit at a live
       writer, left queued because reader 1 still holds. Reader 1's RELEASE is in S1 in that
       cycle. Read literally, a hand-off is still in progress, so none starts and the writer is
       never woken.
     - S1 sees a walk as ended in the cycle of its last visit, with that visit's result, and the
       unlinker still counts that cycle as part of the hand-off. The RTL already worked this way,
       and the case is listed under commands that meet on one lock.
     - lock_engine (release in the last visit of a walk)
   * - DR-31
     - low
     - The requirement counts k as expired nodes linked ahead of the waiter, the specification as
       visits. On a priority lock with expired A and B queued, a RELEASE at t, and C queued at the
       head while the walk runs, C wakes at t + 5 though no expired node was ever ahead of it.
     - The Hand-off section and the hand-off target say that k counts the visits before the
       granting one, with this case as the example.
     - lock_engine (priority insertion ahead of a walk, walks met by new waiters)
   * - DR-32
     - medium
     - Deadlines are compared as unsigned numbers. With the timebase started at 2^64 - 16 and
       D = 2^64 - 2, a node expires and then counts as live again after the wrap, so it can be
       granted after its deadline.
     - The specification requires that ``timebase_i`` never wraps while ``rst_ni`` is high (about
       975 years from zero at 600 MHz), and the deadline scheduler asserts it.
     - ``a_timebase_counts`` in every test that runs the lock engine

Registers and barriers for the 600 MHz clock
--------------------------------------------

The register block gained a wait state and the barrier unit a second cycle for its status. The
same review of the specification found the cases below in those parts.

.. list-table:: Register and barrier faults
   :header-rows: 1
   :widths: 7 8 33 32 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-35
     - high
     - Thread 5's ACQUIRE of a held lock is accepted in cycle 100 and queues at S1 in 101. Its
       ARRIVE at a counting barrier of one is accepted in 101, before the thread counts as
       waiting, so the barrier releases it at 104 while its node is still linked, and the lock's
       next release wakes it a second time.
     - The barrier unit holds an ARRIVE for one cycle when the lock engine accepted an ACQUIRE or
       ACQUIRE_SHARED from the same thread in the cycle before. The ARRIVE is accepted at S1 + 1,
       sees the queued acquire and is rejected as waiting.
     - barrier (directed cases and random lock traffic), sync_arrive_behind_acquire
   * - DR-36
     - medium
     - The cycle from which BarrierState shows an ARRIVE's count, sense and pending release was
       not given, so a read near an ARRIVE had no expected value.
     - BarrierState shows the ARRIVE from a + 1, and the pending bit clears in cycle X.
     - barrier (BarrierState checked in every cycle)
   * - DR-37
     - medium
     - The capture of a CONFIG error was given relative to a single access cycle, which no
       longer exists with the wait state.
     - A CONFIG error is captured in the second access cycle and is visible from the cycle after
       it.
     - sync_regs
   * - DR-38
     - medium
     - The timebase starts at 2^64 - 16 and a timed barrier closes near the wrap. max(R, a + 3)
       then picks R over the wrapped a + 3, and the release comes about 2^64 cycles late.
     - The compare stays unsigned. The specification requires that ``timebase_i`` never wraps
       while the unit is out of reset, and the limit is listed in the known issues.
     - None. It is a rule for the integrator, and the tests start the timebase far below 2^63.

Snoop intake, error capture and issue picks
-------------------------------------------

The second-snoop check moved from the dispatcher into the coherence agent's snoop intake, the
error record's rules were completed, and the issue stage's two picks were written down. A
reviewer who read only the requirements and the specification worked cases through these rules.

.. list-table:: Snoop, error and pick faults
   :header-rows: 1
   :widths: 7 8 33 32 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-40
     - high
     - A snoop parks in K on an owned entry in the cycle in which I issues that entry's last
       queued operation. The text left open whether the operation goes first, and said that the
       entry then re-acquires the line for its remaining operations, of which there are none.
       An acquire with no operation behind it never sends COMP_ACK and would hold the line at
       the home.
     - The operation issued in the park cycle executes before the answer, and an entry left
       with no operations is released and sends no ACQUIRE_UNIQUE. The design already worked
       this way, so only the specification changed.
     - Random snoops in ``mem_pipe`` and ``top_snoop_hammer``. No directed test aims at the
       cycle.
   * - DR-41
     - high
     - Two entries wait for fills. The home frees an ack entry only in cycles in which the fill
       pick names the other entry, so the first is refused for want of a credit every time it is
       named and the rotation passes it over for good.
     - A pick names the same entry again until it issues or stops being a candidate, and only
       then moves past it.
     - The assertions ``a_fill_pick_stays`` and ``a_replay_pick_stays`` in every memory test.
       No test drives a credit pattern aimed at one entry.
   * - DR-42
     - medium
     - A second snoop and a DATA_UNIQUE error come in one cycle, and an ErrInfo clear falls
       inside their windows. Which error the record shows depends on capture cycles that the
       text only bounded.
     - The capture cycle within the window is unspecified, and the record, the sticky bits and
       ErrCount may show any outcome that some order of capture within the windows gives.
     - The testbench's error model, which accepts exactly those outcomes
       (``sync_error_collisions``, ``top_all_pressure``, ``mem_random_clear_race``).
   * - DR-43
     - medium
     - A write of 1 to ErrInfo[31] while the record is not valid, with an error in the same
       cycle. Whether that write clears the record, and so keeps the error out, was open.
     - Such a write clears the record whether or not it was valid.
     - The testbench's error model. No test aims at the cycle.
   * - DR-44
     - medium
     - A parked snoop's answer and a later home change of the line, where the entry's next
       operation is a read. The response data cannot show on which side of the change the read
       fell.
     - A read, or a write that leaves the line as it was, may fall on either side of the change.
     - Specification only.
   * - DR-45
     - medium
     - K joins operation J behind the only queued operation while I pops it. The text said the
       popped entry's link is never read again, which left J unreachable.
     - When that pop empties the list, J becomes its head. The design already did this.
     - ``top_last_replay_join``
   * - DR-46
     - low
     - A snoop number of a dropped second snoop, or of a snoop ended by reset, could never be
       reused under the home's new rule.
     - Both leave their number free.
     - Specification only.

A second reviewer then worked the issue-stage change and the parked-snoop rules through.

.. list-table:: Issue-stage faults
   :header-rows: 1
   :widths: 7 8 33 32 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-47
     - high
     - A snoop parks on entry E while I issues E's last operation, and T takes an operation O
       of the same line whose match names E. The text released E, which would leave O joined to
       a freed entry.
     - E is released only when no operation in T or K names it. Otherwise O joins E, and E
       answers the snoop, re-acquires and executes O on the new DATA_UNIQUE. The design already
       holds every entry named in T or K.
     - Random snoops in ``mem_pipe`` and ``top_snoop_hammer``. No directed test aims at the
       cycle.
   * - DR-48
     - high
     - Read with the pick made from registered state alone, a pick that stays on its entry would
       name an entry again in the cycle after its fill, so fills of two entries could not follow
       each other and the miss rate would fall to about 0.33 per cycle.
     - The next pick is made at the end of the cycle and moves past an entry that issued in it.
     - ``top_miss_rate_wb``, ``top_miss_rate_wt``, ``mem_pipe``
   * - DR-49
     - medium
     - The fill candidates were defined only by an arrived DATA_UNIQUE, so an entry whose fill
       had issued still looked like one.
     - A fill candidate's fill has not issued.
     - The fill check at I in every memory test.
   * - DR-50
     - medium
     - Where a parked snoop waits when its entry is released, and whether the slot can become a
       victim before the answer, were not given.
     - The snoop waits at the slot as snoop-pending, and the slot is no victim candidate until
       it is answered. The design already did this.
     - ``mem_pipe`` (snoop answers checked against the home's record)
   * - DR-51
     - high
     - A home that snoops in every cycle keeps T from taking operations, because snoops take T
       first.
     - The snoop input takes no snoop in a cycle that starts with a snoop in T and an operation
       in the D queue, so the head of the D queue is passed over by at most one snoop in a row.
     - ``top_snoop_storm`` and the snoop storm phase of ``mem_pipe`` and ``mem_pipe_small``
       (without the fix the phase left the D queue's two operations waiting for 200,000
       cycles), the dispatcher's assertions ``a_snoop_passes_once`` and ``a_head_waits_once``,
       and both properties proved by ``mem_prove``
   * - DR-52
     - high
     - Snoops arriving in every cycle, with ack taken in every cycle, keep seven of the eight ack
       entries reserved, because a snoop's entry lives about seven cycles. A waiting snoop held
       back the last credit, so a fill never got its ack credit.
     - A snoop reserves an entry only with two free, unless it was refused and holds the turn
       for the last one (DR-56). A fill refused its credit gets it by the cycle after the second
       ack handshake.
     - The snoop storm phase of ``coh_agent`` (without the fix no fill issued in 4,000 cycles),
       and the coherence agent's assertions ``a_ack_credit_exact`` and ``a_credit_after_turn``
   * - DR-53
     - medium
     - I always takes victim reads and fills ahead of replays. With the ports sending misses and
       a fast home, or with snoops making entries acquire again, victim reads and fills can keep
       I busy, and a replay of an owned entry waits for as long as they last.
     - A ready replay that is passed over by a victim read or fill takes the turn, so it is
       passed over at most once in a row.
     - The snoop storm phase of ``mem_pipe``, the issue stage's assertion
       ``a_replay_passed_once``, the same property proved by ``mem_prove``, and the pipeline
       model's fair-issue check
   * - DR-54
     - high
     - A write-through replay lost its turn when it had no write-clean credit, so write-through
       fills could take every credit that returned and the replay starved.
     - The turn is kept while the replay waits for its credit. Victim reads and fills wait, and
       the replay goes ahead of the hit, so the next credit is its own.
     - ``a_replay_passed_once`` and its proof, which now count a replay waiting for a credit as
       ready, and the write-through half of the ``mem_pipe`` storm phase
   * - DR-55
     - medium
     - The text capped snoops at seven entries of their own, while the design counts both kinds
       together, and did not say who gets the last entry when a snoop and a fill want it.
     - One count for both kinds. A snoop reserves with two entries free, a fill with one, and
       the last entry alternates (DR-56).
     - ``a_ack_credit_exact``, ``a_snoop_leaves_last_entry`` and the ``coh_agent`` storm phase
   * - DR-56
     - medium
     - A snoop had no bound in the ack queue against fills, and the home holds an acquire of a
       line behind an open snoop of it, so operations on that line had no bound either.
     - A refused snoop takes the turn for the last free entry. Its answer time is bounded, H
       leaves out holds behind the unit's own answers, and G counts them.
     - ``a_snoop_turn_taken``, ``a_credit_after_turn``, the ``coh_agent`` storm phase and
       ``top_snoop_storm``
   * - DR-57
     - medium
     - The limit at T read as if a snoop could wait in T behind a stall in K and a second snoop
       could enter beside it.
     - No change to the design. K holds a snoop beside an operation, so a snoop never waits in
       T, and the text now says so.
     - ``a_snoop_passes_once`` (proved by ``mem_prove``) and ``top_snoop_storm``
   * - DR-58
     - medium
     - The new rules named no observation point, and the D queue's contents, a snoop in T and a
       ready replay are internal.
     - The snoop input's handshake is an observation point. The text gives the part of the limit
       at T that the ports show, and the rest is checked by assertions and proofs.
     - ``top_snoop_storm``
   * - DR-59
     - low
     - The turn at I named victim reads and fills but not re-acquires.
     - A re-acquire is a victim read for the order, the turn and stall 9, which is how the
       design issues it.
     - ``a_replay_passed_once``
   * - DR-60
     - low
     - The reasons for G did not add up. No stall gave a victim read's wait for room in req, a
       write-through hit also waits for a credit, and the head rule was cited wrongly.
     - Stall 5 gives the wait for room, a table of steps sums to less than G, G grows to 3,288
       cycles to cover the hold of DR-56, and the citation names the issue stage.
     - The bound checks of the ``mem_pipe`` storm phase and ``top_snoop_storm``
   * - DR-61
     - low
     - The answer queue was not defined, the stage table still let snoops go first without a
       limit, the formal sizes of the ack queue and credits were missing, and the ack figures did
       not scale with the queue.
     - The answer queue is defined, the stage table points to the limit, the formal sizes are
       given, and the ack figures are written in terms of ``ack_queue_depth``.
     - No test, text only

Semaphores and condition variables
----------------------------------

The plan for counting semaphores and condition variables was reviewed before its text went into
the interface specification, and the five cases CV-01 to CV-05 below come from that review. The
specification was then given to a fresh reviewer who read only the requirements and the
specification, and the seven faults found there are CV-06 to CV-12. CV-13 came from the
verifiers' tests, which found the text silent on which lock a WAIT works on in each S1 cycle.

.. list-table:: Semaphore and condition-variable faults and fixes
   :header-rows: 1
   :widths: 7 8 33 32 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - CV-01
     - high
     - A semaphore at count 0 with three expired nodes. A post's walk ends without a grant
       (count 1), a second post starts a walk over the nodes not yet unlinked, two ACQUIREs queue
       behind it, the walk grants one, and the other sleeps beside a count of 1.
     - ACQUIRE on a semaphore is granted whenever S1 sees the count above zero, walk or not, so a
       node queues only at count zero. A second post is held at S0 while a walk on the lock
       visits.
     - ``sync_cv_semaphore`` (posts over expired nodes with ACQUIREs during the walk),
       ``a_units_no_live_node``, the units property of ``lock_bmc``
   * - CV-02
     - high
     - A thread granted the mutex by a hand-off sends WAIT with its wake-pending bit still set,
       reads WAITING and returns at once, beside the thread that the WAIT's release handed the
       mutex to.
     - The wake-pending rule gains WAIT, and the testbench's thread models follow it.
     - ``sync_cv_wait`` (WAIT right after a hand-off grant, B held back),
       ``sync_producer_consumer``
   * - CV-03
     - high
     - WAIT accepted with D two cycles ahead. The first S1 releases the mutex and hands it on, and
       a second S1 at timebase D refused the WAIT and told the thread it still held the mutex.
     - The deadline compare is made in the first S1 only. The second always queues, already
       expired if D has passed, with TIMEOUT at D + 2.
     - ``sync_cv_wait`` (D zero to four cycles after acceptance on a contended mutex)
   * - CV-04
     - high
     - Three RELEASEs with long expired runs, a SIGNAL not counted by the walker guarantee, then
       a hand-off started by the unlinker: five walks for four walkers.
     - A WAIT's first cycle, SIGNAL and BROADCAST count in S1 like a RELEASE and are held at S0
       under the same rule.
     - ``sync_cv_review`` (walkers full with a SIGNAL and an unlinker start, every wake checked),
       ``lock_engine``
   * - CV-05
     - medium
     - WAIT then ARRIVE from one thread on another AXI ID. The ARRIVE is accepted before the
       WAIT's status makes the thread waiting, so the thread waits on both and gets two wakes.
     - The barrier unit holds an ARRIVE while a WAIT of the same thread was accepted in either of
       the two cycles before, and then rejects it as from a waiting thread.
     - ``sync_cv_review`` (WAIT then ARRIVE one and two cycles apart)
   * - CV-06
     - medium
     - A rejected ARRIVE accepted in the cycle in which S0 takes a moved node of the same thread,
       and that node's requeue, write the thread's status in the same cycle.
     - In a cycle in which S0 takes a moved node the sync lane hands on no command, to the lock
       engine or the barrier unit.
     - ``sync_cv_wait`` (BROADCAST onto a held mutex with an ARRIVE behind it),
       ``sync_cv_timeout_edges`` (the moved thread's own ARRIVE two to four cycles after the
       SIGNAL, onto a free and a held mutex)
   * - CV-07
     - high
     - A LockMode write to a condition variable in the cycle in which S0 takes its last moved
       node was taken, so the requeue could go to another lock than the one WAIT had checked.
     - A moved node is unlinked at its visit and never an unlinker candidate in the requeue slot.
       The condition variable and its mutex stay busy while a moved node is at S0 or S1.
     - ``sync_cv_registers`` (mutex writes in every cycle around a SIGNAL, its move, requeue and
       grant), ``sync_cv_busy_capture`` (condition-variable writes from the SIGNAL to the cycle
       after the requeue S1)
   * - CV-08
     - high
     - The unlinker removed the expired tail of a mutex in the cycle in which a moved node was
       linked behind it at S1, leaving the moved node hanging from a removed node.
     - For the unlinker, a moved node in S1 works on its mutex, whose nodes are then no
       candidates.
     - ``sync_cv_unlinker`` (the expired tail's removal before, at and after the requeue S1)
   * - CV-09
     - medium
     - The cycle from which a count change is seen by LockCount reads and the Busy check was not
       given, so a mode write right after a grant could reset the count while a unit was out.
     - A count change made in cycle s is seen from s + 1, and a mode write sets the count that
       the first command seeing the new mode sees.
     - ``sync_cv_semaphore`` (LockCount read in every cycle of the posts), ``sync_cv_registers``,
       ``sync_cv_busy_capture`` (mode writes from the cycle before an ACQUIRE to the first cycle
       that sees its count)
   * - CV-10
     - low
     - A refused WAIT and a WAIT that timed out at once gave the same status word, and only one
       of them leaves the mutex held.
     - The wake-pending rule says that TIMEOUT with the bit still clear after a WAIT's B means the
       WAIT was refused and the mutex is still held.
     - ``sync_cv_wait`` (WAIT deadlines), ``sync_producer_consumer``
   * - CV-11
     - low
     - The semaphore example gave two ACQUIREs that cannot both have the stated outcome.
     - The two ACQUIREs are alternatives.
     - ``sync_cv_semaphore`` (both alternatives of the example)
   * - CV-12
     - low
     - The unlinker preferred only acquires held by the own-node rule, while that rule also holds
       WAIT, so the acceptance cycle of such a WAIT was not fixed.
     - The unlinker prefers the node of a thread whose ACQUIRE, ACQUIRE_SHARED or WAIT is held
       at S0 by the own-node rule.
     - ``sync_cv_unlinker`` (WAIT held by its own expired node behind 40 other candidates)
   * - CV-13
     - medium
     - The text did not say which lock a WAIT works on in each S1 cycle, for the unlinker and the
       busy rule. A refused WAIT left its condition variable free in its second cycle.
     - S1 works on the mutex in the first cycle of a WAIT and of a requeue, and on the condition
       variable in the second. A WAIT names its condition variable for the busy rule in both
       cycles, whatever its outcome.
     - ``sync_cv_review`` (unlinker in a WAIT's first S1 cycle), ``sync_cv_timeout_edges``
       (unlinker in its second), ``sync_wait_busy_cycles``, ``sync_broadcast_waiters``

Lock forwarding between dies
----------------------------

The plan for lock forwarding was reviewed before its text went into the interface specification,
and the five cases LF-01 to LF-05 come from that review. Writing the specification turned up two
more faults in the link levels, LF-06 and LF-07. A fresh reviewer who had read only the requirements
and the specification then found the nine faults LF-08 to LF-16. That reviewer also named the
unlinker's order during a home clean-up as a gap without working a case, and LF-17 records the case
and its fix. The forwarding protocol model then found LF-18, a case of two short resets
that the text's link levels let through. The tests named here are the directed dual-die tests of each case. All of them
pass in the simulator, and all but ``dual_revoke_lane``, ``dual_double_home_reset`` and
``dual_double_requester_reset`` also in Verilator (see the known issues). Cases LF-02, LF-03, LF-06, LF-08 and LF-18 also belong in the forwarding
protocol model.

.. list-table:: Lock forwarding faults and fixes
   :header-rows: 1
   :widths: 7 8 33 32 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - LF-01
     - high
     - A forwarded ACQUIRE is granted at once at the home, but the answer carried only the error
       flag and the tag. If the requester kept the thread peer-busy, its later RELEASE was
       rejected as from a waiting thread and the lock stayed held. If it cleared the bit on OKAY,
       a thread queued at the home could also queue locally and get two wakes.
     - The answer carries the status word that the command's S1 wrote at the home. WAITING keeps
       the peer-busy bit until the thread's peer wake, or clears it when that wake came first,
       and any other state clears it.
     - ``dual_answer_state`` (forwarded ACQUIREs granted at once, queued and refused at once,
       each followed by a local and a bit-15 command of the same thread)
   * - LF-02
     - high
     - The requester resets while its forwarded ACQUIRE waits in the home's intake behind four
       port heads. The home's clean-up finds nothing, its ready rises, and the ACQUIRE then
       grants the lock, or queues a live node, for a thread of a dead life.
     - On the peer's alive falling the home sets a sticky peer-down flag, drops forwarded
       commands not yet accepted and its answer FIFO, lets accepted ones leave S1, and only then
       resets the peer status words and revokes the holds. Peer nodes count as expired from the
       flag on.
     - ``dual_requester_reset`` (forwarded commands in the home's intake, at S0, at S1 and in a
       walk), the peer-down grant property of the formal proofs, protocol model
   * - LF-03
     - high
     - With one link-up level that fell during a clean-up, a short reset of one side made the
       other clean up, which the first saw as a new link down, so the two cleaned up in turn every
       2L cycles and the answers of executed commands were turned into SLVERR.
     - Two levels per side, alive and ready. A clean-up is started only by the peer's alive
       falling, and after its own reset a side brings its link up only once it has seen the
       peer's ready low and then high.
     - ``dual_short_reset`` (resets shorter than L and back-to-back resets of each side under
       traffic), protocol model (the link settles)
   * - LF-04
     - medium
     - With fwd rsp stalled, the home's answers had nowhere to go. The requester's credits were
       for room beyond the stall, stalling S1 would break t + 4 + k for the commands behind, and
       dropping an answer loses a B.
     - The home keeps an answer FIFO of F entries, as deep as the forward table, so each entry is
       a credit for it. An assertion checks that it never overflows.
     - ``dual_rsp_stall`` (fwd rsp held longer than F cycles with the forward table full, local
       hand-offs checked for exact timing meanwhile)
   * - LF-05
     - medium
     - A BROADCAST's requeues and the peer-loss revocations both claimed S0 in one cycle, and a
       revocation that started a hand-off ignored the walker guarantee, so a moved node or a walk
       could be lost.
     - The revoke slot ranks below the requeue slot and ahead of the sync lane, and obeys every
       S0 hold that a RELEASE obeys. Its t is the cycle in which S0 accepts it.
     - ``dual_revoke_broadcast`` (peer reset during a BROADCAST over peer and local waiters with
       all walkers busy, every wake checked)
   * - LF-06
     - high
     - The home resets for three cycles with L = 10. The requester, which sees the reset only
       L cycles later, forwards an ACQUIRE in between. It reaches the home after its reset, is
       granted, and is then answered SLVERR by the requester's clean-up, so the lock is held by a
       thread that believes it failed.
     - After its own reset a home, like a requester, keeps its link down until it has seen the
       peer's ready low and then high, and a side whose link is down takes every message offered
       and drops it.
     - ``dual_short_reset`` (bit-15 commands sent in every cycle around a home reset shorter than
       L), protocol model
   * - LF-07
     - high
     - One die is held in reset for longer than the other's clean-up. The other's ready falls and
       rises again while the first is still in reset, so after its reset the first never sees
       ready low and never brings its link up.
     - Ready also requires the peer's alive, so it stays low until the peer is seen out of reset,
       and the reset side always sees it low after its reset ends.
     - ``dual_long_reset`` (each die held in reset for more than ten times L while the other's
       threads sleep on its locks)
   * - LF-08
     - high
     - Both dies accept eight bit-15 commands each, filling both forward tables, and each then
       presents a ninth. Held at S0, each ninth command holds the lane, so the other die's
       forwarded commands wait in the intake for good and no entry ever frees. A long stall of
       fwd rsp in one direction also stopped that die's local RELEASEs.
     - A bit-15 command takes its entry when the sync lane takes it from its port, and a port
       whose head is a bit-15 command is not a candidate of the lane while no entry is free. The
       lane is served before waiting status reads. Nothing waits at S0 for an entry, so the
       intake always drains.
     - ``dual_table_full_both`` (both tables full with bit-15 commands on both dies, local
       RELEASEs and hand-offs checked for exact timing meanwhile, with and without a fwd rsp
       stall)
   * - LF-09
     - high
     - Thread 5 holds a peer lock, and its bit-15 RELEASE and then a bit-15 ACQUIRE of another
       peer lock pass S1. The IDLE answer of the RELEASE clears the peer-busy bit while the
       ACQUIRE's WAITING answer is stalled, so a local ACQUIRE of thread 5 queues and the thread
       waits on both dies.
     - Each forward-table entry records whether its command set the bit, and only that
       command's answer or its ``fwd_wake_i`` pulse clears it.
     - ``dual_busy_answer_order`` (an IDLE answer taken while the WAITING answer of the same
       thread is stalled, then a local ACQUIRE in each cycle around the stall)
   * - LF-10
     - high
     - A forwarded ACQUIRE is granted, and its wake pulse arrives and reaches ``wake_o`` while
       its answer is stalled. The home is then reset, and the requester clean-up pulses the
       thread a second time for one wait.
     - The clean-up pulses no thread whose ``fwd_wake_i`` pulse has been remembered.
     - ``dual_cleanup_remembered_wake`` (home reset while a remembered wake waits for its
       answer, and while a WAITING answer waits for its wake)
   * - LF-11
     - medium
     - A revocation waited in the slot under the walker guarantee and held the sync lane from
       the cycle it was presented. That cycle is not visible, so the acceptance of a local
       command behind it could not be predicted.
     - The slot offers a revocation to S0 only in a cycle in which no hold applies to it, and
       the lane is held only in that acceptance cycle.
     - ``dual_revoke_lane`` (peer reset with all walkers busy and local commands presented in
       every cycle, each acceptance checked)
   * - LF-12
     - medium
     - A local ACQUIRE right behind a bit-15 WAIT, a local WAIT behind a bit-15 SIGNAL, and a
       semaphore RELEASE behind a bit-15 RELEASE of the same index each had two readings of
       their acceptance cycle.
     - A bit-15 command has one S1 cycle and causes no hold of the lock engine on another
       command. Only the second WAIT cycle, a requeue and a revocation hold it, and it holds
       only an ARRIVE of its own thread.
     - ``dual_peer_holds`` (each bit-15 kind followed in the next cycle by every local kind,
       the same index included)
   * - LF-13
     - medium
     - ``num_threads`` 192 with ``peer_threads`` 64 met the rule of at most 256 threads, but
       thread 150 does not fit the thread field, ``fwd_wake_i`` has 128 bits, and status
       words past 128 overlap PeerStatus.
     - Each of ``num_threads`` and ``peer_threads`` is at most 128.
     - Elaboration assertion on the configuration, and ``dual_thread_edges`` (thread 127 on
       both dies forwarding, waiting and reading)
   * - LF-14
     - low
     - A bit-15 command accepted in f is in S1 in f + 1. The clean-up answered every open
       entry, so it got SLVERR and also SyncErrPeerDown, and its entry had two free cycles.
     - The clean-up answers the entries of commands whose S1 was in f or earlier and of reads.
       A command in S1 in f + 1 or later is rejected with SyncErrPeerDown alone. The PEER
       address counts the entries that the clean-up answered, reads included.
     - ``dual_cleanup_s1_edges`` (bit-15 commands with S1 in f - 1, f, f + 1 and f + 2, and
       open reads, the PEER count checked)
   * - LF-15
     - low
     - Read literally, SyncErrBadThread at the home rejected every forwarded command, because
       its node number is at or above ``num_threads``.
     - At the home the check of a forwarded command is against ``num_threads`` +
       ``peer_threads``, so it never fails.
     - ``dual_answer_state`` (forwarded commands from peer threads 0 and 127 run)
   * - LF-16
     - low
     - The status-word table said the error field was zero in every row but the last, which is
       now the clean-up row. A bit-15 status read across a link change left out the outcome
       RDATA zero with SLVERR.
     - The table names the rejected-command row. The three outcomes of a bit-15 status read
       are listed with the cycles that decide each.
     - ``dual_status_read_link_change`` (bit-15 status reads in every cycle around a peer
       reset, each outcome checked)
   * - LF-17
     - medium
     - During a home clean-up, local threads queue one try-lock per cycle with a deadline one
       cycle ahead. The unlinker took the lowest-numbered candidate, a local one in every
       cycle, so a peer node was never removed and the link never came back up.
     - While the peer-down flag is set, the unlinker takes the lowest-numbered peer candidate
       ahead of every local one. Local commands can still delay the end, through S1 or a
       hand-off on a peer node's lock or the walker guarantee on a revocation, and the
       specification gives no bound on the clean-up's length.
     - ``dual_cleanup_unlinker`` (a peer reset under a stream of expiring local nodes, every
       peer node removed while a peer node is a candidate)
   * - LF-18
     - high
     - Found by the forwarding protocol model. With L = 20 the home resets in cycles 0 to 1 and
       again in 25 to 26. Its third life sees the requester's ready dip that answered the first
       reset, takes it for the end of the clean-up of the second, and brings its link up. A
       bit-15 ACQUIRE sent at 30 arrives and is granted at 50, while the requester, which sees
       the second reset at 45, has answered it SLVERR. The lock is held for good.
     - After a reset, alive stays low for 2 x ``link_latency`` + 2 cycles, and the link comes up
       only once the peer's ready has been low after the instance's own alive rose. A ready dip
       seen then always answers the current reset.
     - ``dual_double_home_reset`` and ``dual_double_requester_reset`` (two resets of one die
       within 2L cycles under bit-15 traffic), protocol model

Sync lane age rule
------------------

The age cap of the dual-die sync lane was given to a fresh reviewer who read only the requirements
and the specification. The six faults below are that review. We fixed four in the specification
and the lane, and two stay open in the known issues. The tests named are directed dual-die tests.

.. list-table:: Sync lane age faults and fixes
   :header-rows: 1
   :widths: 7 8 33 32 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - LN-01
     - medium
     - Port 0 presents a bit-15 X from cycle 100 with no free entry, and a local Y stamped 200
       queues behind it. X is taken at 65,739 and Y is presented at 65,740, where a 16-bit
       c - s makes it look 4 cycles old. The text did not say whether a queued command ages
       unseen.
     - Wording only for the ports. A port keeps WREADY low for the next sync command while one is
       presented, so Y is stamped only after X has left. The specification now says so, and it
       counts c - s in full cycles, which covers the intake, whose queued commands do keep
       their stamps.
     - ``dual_lane_stamp_wrap`` (port heads held past half the stamp range with local commands
       queued behind them)
   * - LN-02
     - low
     - A capped bit-15 command with no free entry is no candidate, so younger commands pass it,
       against the text's "taken ahead of every command".
     - A capped command is taken ahead of every candidate stamped after c - 16,384.
     - ``dual_lane_capped_rotation`` (a local command on port 2 passes two masked capped heads)
   * - LN-03
     - high
     - fwd rsp frees one entry every 20,000 cycles, and ports 0 and 1 keep bit-15 commands
       queued. Capped ties went in port order, so each entry went to port 0 and port 1's older
       command never left.
     - Capped ties go in rotating order, starting after the source from which the lane last
       took a capped command.
     - ``dual_lane_capped_rotation`` (four entries freed one at a time go to ports 0, 1, 0, 1)
   * - LN-04
     - medium
     - Bit-15 status reads wait for an entry ordered by their 16-bit stamps with no cap, so they
       can be passed out of AR order, and can starve while bit-15 commands keep arriving.
     - None. Listed in the known issues.
     - not covered
   * - LN-05
     - high
     - A home clean-up that revokes peer nodes from the reader sets of many locks (up to
       128 x 256) can hold the lane for more than 32,768 cycles. Local port commands and the
       intake then wrap too, against the text's "no other command waits that long".
     - The cap applies to all five sources, the intake included, whatever held the command, and
       the claim is gone.
     - Not run. No test holds a clean-up for more than 16,384 cycles (see the known issues).
   * - LN-06
     - medium
     - The memory lane can wrap the same way on both configurations when the home holds
       ``coh_req_ready_i`` low for more than 32,768 cycles.
     - None. The memory lane is signed off and stays as it is, and the case is listed in the
       known issues.
     - not covered


Bit-15 status read order and reserved atomics
---------------------------------------------

Two passages of the specification were corrected to describe the block as built: each port
offers its bit-15 status reads to the forward table one at a time, and an atomic with a reserved
AWATOP value returns B only. A fresh reviewer who read only the requirements and the
specification checked the new text and found the two faults below.

.. list-table:: Status read and atomic response faults and fixes
   :header-rows: 1
   :widths: 7 8 33 32 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-01
     - medium
     - Port 0 queues many bit-15 status reads behind a full forward table, and the peer is reset
       for one cycle. A pacing rule that lets a port's next read go in the cycle after its
       previous one was let go for a down link forwards the last reads after the link is up
       again, against the outcome "a read still waiting for an entry when the link goes down
       returns zero".
     - The pacing rule now speaks only of reads that take an entry, and the outcome stands. The
       ports return zero for such reads themselves (see Bit-15 status reads while the link is
       down).
     - ``dual_down_reads``
   * - SR-02
     - low
     - An atomic with a reserved AWATOP to the sync aperture (AWATOP 0x32). The SyncAtomic
       clause said that every write with AWATOP[5:4] other than 0 returns R beats, against the
       new rule of B only.
     - The clause now names AtomicLoad, AtomicSwap and AtomicCompare as the ones with R beats.
     - Not covered for the sync aperture, whose random atomics draw no reserved value. A reserved
       AWATOP to the atomic region is drawn at random in ``top_refused_access``.


Bit-15 status reads while the link is down
------------------------------------------

The ports now return zero themselves for every bit-15 status read that is still waiting for a
forward-table entry in a cycle in which the link is down, and the requester takes no read in such
a cycle. Before, the requester let such reads go one per cycle over all ports, lowest port first,
so a read queued behind its port's older reads could be forwarded once the link was up again,
and a port's read could wait for as long as a lower port kept reading. A fresh reviewer who read
only the requirements and the specification checked the new text of Requester and found the four
faults below.

.. list-table:: Link-down status read faults and fixes
   :header-rows: 1
   :widths: 7 8 33 32 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - LD-01
     - medium
     - A single bit-15 read at port 0 finds the link down in r + 1. The text said that its R beat
       "comes in the same cycle whatever the other ports do", with no cycle to compare with. A
       read that waited for an entry behind other ports' reads and then returned zero has an
       outcome that depends on those ports anyway.
     - The rule now compares the cycles from the AR handshake to the R handshake, and only for a
       read that finds the link down in r + 1 with nothing else open at its port.
     - ``dual_down_read_alone``
   * - LD-02
     - medium
     - A read of a thread above ``num_threads``, or a read that has already returned zero, is
       still open in a later down cycle. The text answered every bit-15 read without an entry in
       every down cycle, so such reads would be answered again.
     - The rule now names bit-15 status reads of a thread below ``num_threads`` that have
       neither taken an entry nor returned zero.
     - ``dual_down_reads``, and ``axi_port_peer`` for threads at or above ``num_threads``
   * - LD-03
     - medium
     - A read returns zero while the link is down, and the port's next read comes after the link
       is up again. Its first offer was tied to the cycle after the previous read took an entry,
       which never happened.
     - Each read is offered from the later of r + 1 and the cycle after the port's previous
       waiting read took an entry.
     - ``axi_port_peer``
   * - LD-04
     - low
     - A plain read with ARID 3 waits for its data when a status read with ARID 3 behind it
       returns zero. "Answers with zero" read as if the R beat left at once, against the
       response order of the port.
     - The outcome is fixed in the down cycle, and the R beat then waits for the response order
       of its own port.
     - ``axi_port_peer``
