=============
Formal proofs
=============

We prove the lock and memory invariants with SymbiYosys at the formal configuration
``BfaFormalCfg`` (2 ports, 4 trackers, 8 operations, 8 lines, 4 locks, 8 threads and waiter
nodes, 2 walkers). The lock engine carries the ownership, wake and hand-off properties, and the
memory pipeline carries per-line order, the one-response rule and the response bound. Each unit
is wrapped in a monitor in ``formal/`` that drives its inputs, stands in for its neighbours and
checks what the unit's ports show. Yosys reads the RTL through ``read_slang`` with ``SYNTHESIS``
defined, so the units' own simulation assertions are left out of the proofs.

Every property is written twice in its monitor. Under ``FORMAL`` it is a clocked
``assert property`` of one expression, which is what Yosys accepts. Otherwise it is concurrent
SVA, and a short random testbench runs it in the simulator and in Verilator (the ``formal_lock``
and ``formal_mem`` tests). ``make formal`` runs the proofs ``FORMAL_JOBS`` at a time (2 by
default) and fails unless every run ends in PASS. FAIL, UNKNOWN, TIMEOUT and ERROR all stop it, and every run has a time-out.
Its output goes to ``build/formal/``.

Lock engine
===========

``bfa_lock_formal`` instantiates ``bfa_lock_engine``, which contains the lock table, the walkers,
the waiter pool and the deadline scheduler.

Environment
-----------

- One command source holds its command until ``cmd_ready_o``. Each new command has a free kind
  (ACQUIRE, ACQUIRE_SHARED or RELEASE, because ARRIVE never reaches the engine), a lock from 0
  to 7 and a thread from 0 to 15, so bad indexes and bad threads are included, and a free
  priority.
- A deadline is either ``NoDeadline`` or the timebase of the cycle the command is chosen plus
  an offset from -8 to +55.
- The timebase advances by one in every cycle. The proof starts it at 1024 so that the 64-bit
  compares fold to a few bits. The testbench starts it at a random value.
- A lock's mode changes at the end of a cycle in which ``lock_busy_o`` of that lock is low, and
  never to the reserved value 3. This is when the register block checks and commits a LockMode
  write, and any number of locks may change in one cycle.
- ``thread_waiting_i`` is the monitor's own view: set by a WAITING status write and cleared by
  the thread's grant or timeout wake.

Properties
----------

The monitor keeps an exclusive and a reader bit per thread and lock. GRANTED status writes and
``grant_wake_o`` (with ``wake_lock_o`` and ``wake_shared_o``) set them, and an IDLE status
write, which only a RELEASE that was not rejected produces, clears them.

.. list-table:: Lock engine properties
   :header-rows: 1
   :widths: 24 76

   * - Assertion
     - Rule
   * - ``a_one_writer``
     - At most one exclusive holder or writer per lock.
   * - ``a_writer_alone``
     - Never a writer and a reader on one lock.
   * - ``a_wake_owed``
     - A grant or timeout wake goes only to a waiting thread. Because the wake ends the wait,
       this also rules out a second wake.
   * - ``a_queue_fresh``
     - A WAITING status is never written for a thread that is already waiting.
   * - ``a_one_wake_kind``
     - A thread never gets a grant wake and a timeout wake in one cycle.
   * - ``a_grant_in_time``
     - A waiter with deadline D is granted only at a visit in which the timebase is below D
       (``grant_wake_o`` is one cycle after the visit).
   * - ``a_timeout_on_time``
     - ``timeout_wake_o`` of a thread comes only when the timebase is D + 1, so ``wake_o``
       pulses at D + 2.
   * - ``a_wait_bounded``
     - A waiter with a deadline is never still waiting at timebase D + 2. With
       ``a_wake_owed`` this gives exactly one wake to every timed waiter.
   * - ``a_handoff_bounded``
     - A lock is never left without a holder for more than 9 cycles in a row while a thread
       waits on it.

The covers ``c_handoff`` and ``c_timeout`` show that a hand-off grant and a timeout are reached
within the proof depth.

Progress bound
--------------

A waiter with a deadline wakes by D + 2 (``a_wait_bounded``). A waiter without one waits for a
release, so its bound is stated from the release. The monitor clears the holder at the IDLE
status of S1 (t + 1 for a release accepted at t) and sets the next one from ``grant_wake_o``
(t + 3 + k), so the lock shows no holder for 2 + k cycles, where k is the number of expired
nodes the hand-off visits. Each of the other NumThreads - 1 nodes is visited at most once,
because an expired node stays linked while its lock has a hand-off in progress and its thread
cannot queue again until it is unlinked. The bound is therefore 2 + 7 = 9 cycles. A lock that
is free with only expired waiters loses them by their D + 2.

Memory pipeline
===============

``bfa_mem_formal`` instantiates ``bfa_mem_pipe`` and stands in for the ports and the coherence
agent.

Environment
-----------

- Each port head holds its request until ``req_ready_o`` and is stamped with a free-running
  cycle count when it is first presented. A new request has a free kind, operation, size, word,
  offset and strobes, and one of three lines (two on one page, one on the next). Atomics get the
  shape the port adapter gives them (aligned, strobes on the target).
- The response slot of a new request is free, among the port's slots 0 to 7 that are not
  outstanding.
- ``acquire_ready_i``, the write-clean credit and the ack credit are free but never low for more
  than two cycles in a row.
- A DATA_UNIQUE for a tracker comes at a free time after its ACQUIRE_UNIQUE handshake, at most
  4 cycles later not counting cycles in which a snoop of its line is open, and never while one
  is open.
- A snoop of a watched line can come at any time except while a snoop of that line is open or
  between the line's fill and its COMP_ACK. The snoop number is the line's index, so the monitor
  knows when each snoop is answered.
- Page attributes are free in every cycle.

The proof replaces ``bfa_ram_1r1w`` with ``formal/bfa_ram_free.sv``, whose reads return a free
value. The line store and the operand half of the operation table hold data only, so this
covers every value they could hold. Request and fill data are zero, and each AtomicCompare's
compare value is all zeros or all ones, which leaves the compare outcome free. The testbench
keeps the real RAMs and random data. At this configuration every RAM is at or under 4,096 bits
and is built from flops, so no macro model is needed.

Properties
----------

The monitor gives each accepted request its line and a sequence number in that line's
acceptance order. It marks the request's port and slot outstanding until a response with that
tag appears.

.. list-table:: Memory pipeline properties
   :header-rows: 1
   :widths: 24 76

   * - Assertion
     - Rule
   * - ``a_one_accept``
     - The dispatcher accepts at most one request per cycle.
   * - ``a_response_known``
     - Every response carries the tag of an outstanding request, so there is no response for a
       request that was never accepted and no second response.
   * - ``a_response_in_order``
     - Responses on one line come back in acceptance order.
   * - ``a_response_in_time``
     - Every accepted request is answered within 372 cycles of its acceptance.

The cover ``c_second_response`` shows a second response on one line within the proof depth.

Response bound
--------------

The specification gives no memory latency, so the bound is built from its ordering rules and
the environment's limits. A request reaches K within four cycles of acceptance (two older
entries in the D queue, then D and T). Every operation in the op table needs at most one
ownership of its line, because a line is snooped away only after its fill has executed the
first queued operation. Eight operations, each taking one ownership in turn, bound the wait at
4 + 8 x 46 = 372 cycles. One ownership costs at most:

.. list-table:: Cycles per ownership
   :header-rows: 1
   :widths: 22 10 68

   * - Step
     - Cycles
     - Source
   * - Snoop answer
     - 15
     - Operations in I to W and a hit in K drain (6), the snoop read runs R to W (5), the other
       two lines' snoop reads go first (2), the ack credit (2)
   * - Acquire
     - 8
     - A dirty victim is read first (5), then the request and its handshake (1 + 2)
   * - Home
     - 5
     - The environment's fill delay (4) and the fill flag (1)
   * - Fill issue
     - 10
     - Older candidates at I: three snoop reads, four victim reads and three other fills
   * - Execution
     - 8
     - A write-clean credit (2), then R, A, X1, X2, W and the response register (6)

The testbench's longest wait in 20,000 cycles of random traffic is 50 cycles.

Induction helpers
=================

The lock monitor also holds invariants on the engine's own state, so that a k-induction step
starts only from states the engine can reach. They are compiled only when ``LOCK_HELPERS`` is
defined, which the ``lock_induct`` run does (``make -C formal lock_induct``). That run is not
part of ``make formal``, because its step does not finish (see Induction below). Every internal
signal the helpers read is taken in the ``ENGINE STATE`` block of ``bfa_lock_formal.sv``. They
were written against the engine before S2 and the walkers moved into ``bfa_lock_visitors``, and
must follow its internal names before the run is tried again.

.. list-table:: Engine state read by the helpers
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Unit
   * - ``nodes``, ``expired``, ``queued``, ``walks``, ``s1_valid_q``, ``s1_cmd_q``,
       ``s1_thread_q``, ``s1_mode_q``, ``s1_held_q``, ``s1_holder_q``, ``s1_readers_q``,
       ``s1_row_q``, ``s1_visited_q``, ``node_readers_q``, ``node_walked_q``
     - ``bfa_lock_engine``
   * - ``held_q``, ``holder_q``, ``readers_any_q``, ``readers_q``
     - ``bfa_lock_table``
   * - ``match_q``
     - ``bfa_waiter_pool``
   * - ``ahead_q``, ``deadline_q``, ``timed_q``, ``newly_expired_q``
     - ``bfa_deadline_sched``

.. list-table:: Induction helpers
   :header-rows: 1
   :widths: 24 76

   * - Assertion
     - Invariant
   * - ``h_descriptors_sound``
     - No descriptor has a writer and readers, the reader flag matches the reader set, a holder
       is a real thread, and only reader-writer locks have readers.
   * - ``h_holders_seen``
     - The monitor's holders equal the descriptors, apart from grants whose wake is in flight,
       and a queued thread holds nothing on its own lock.
   * - ``h_s1_current``
     - The descriptor copy in S1 equals the descriptor, and S1 knows which visitors walk its
       lock.
   * - ``h_walks_sound``
     - A walk visits a linked node of its own lock, which has no writer, with a current copy of
       the node, at most one walk per lock, a resume point on the same lock, and no more walks
       than walkers.
   * - ``h_queues_sound``
     - Linked nodes form one doubly linked list per lock, reached from its only head, with the
       level, reader and run caches of each link current, readers only on reader-writer locks
       and priority queues sorted.
   * - ``h_waits_sound``
     - A thread waits exactly while its node is linked and live, from expiry to its timeout
       wake, or until its grant wake, and the scheduler holds the deadline the thread queued
       with.

Before the engine's internals changed, the helpers held in a simulation run of ``formal_lock``
(20,000 cycles, with the helpers as concurrent SVA) and in the base cases of the induction runs.
Checked as assertions in ``lock_bmc`` they made each step several times slower, so the bounded
runs leave them out.

Results
=======

.. list-table:: Proof runs (``make formal``, two at a time)
   :header-rows: 1
   :widths: 14 10 18 9 9 40

   * - Run
     - Mode
     - Engine
     - Depth
     - Time
     - Result
   * - ``lock_bmc``
     - bmc
     - ``abc bmc3``
     - 11
     - 557 s
     - PASS
   * - ``lock_cover``
     - cover
     - ``smtbmc yices``
     - 11
     - 25 s
     - PASS, timeout wake at step 7, hand-off grant at step 8
   * - ``mem_bmc``
     - bmc
     - ``smtbmc bitwuzla``
     - 19
     - 329 s
     - PASS
   * - ``mem_cover``
     - cover
     - ``smtbmc yices``
     - 22
     - 225 s
     - PASS, eight requests outstanding at step 11, second response on one line at step 18
   * - ``mem_prove``
     - prove
     - ``smtbmc yices``
     - 1
     - 13 s
     - PASS, ``a_one_accept`` unbounded

``make formal`` took 9 minutes 43 seconds with two runs at a time, on a shared 8-core machine
under a load of about 35. Each run has a time-out in its ``.sby`` file: 900 s for ``lock_bmc``,
600 s for ``mem_bmc``, 300 s for ``lock_cover``, 600 s for ``mem_cover`` and 120 s for
``mem_prove``.

Depth
-----

Reset takes step 0, and the first command or request is accepted at step 2.

- ``lock_bmc`` at depth 11 lets eight commands reach S1. That is enough to grant a lock and
  queue seven waiters, or to queue a few waiters and run a hand-off that passes expired nodes,
  but not to fill all eight nodes and drain them. Each further step costs three to six times
  the one before (step 9 alone took 36 s on a lightly loaded machine), so depth 12 does not fit
  the CI budget.
- ``mem_bmc`` at depth 19 accepts a request per cycle from step 2, so all eight op-table
  entries can be taken by step 11 (``c_op_table_full``). The first fill cannot return before
  step 16, so the proof sees the first responses of each line and a second response on one
  line, but not the drain of a full op table, which needs about eight more steps. Step 19
  alone did not finish in 18 minutes with ``smtbmc bitwuzla``, and ``abc bmc3`` was slower
  (40 s for step 17, growing about 3.5 times per step).
- The progress bounds (9 cycles and 372 cycles) lie beyond these depths, so the bounded proofs
  cannot break them. The simulation runs check both.

Induction
---------

Without helpers, k-induction of the lock monitor fails at once from states the engine cannot
reach. With the helpers above, the base case passes and the counterexamples to induction at
depths 2 to 4 were closed one by one: a queue cycle apart from the list, readers on a lock in
another mode, a walk resuming on another lock, more walks than walkers and an ARRIVE in S1.
The remaining induction step on the ownership properties (``sby`` depth 2, so one step) did not
finish: ``smtbmc yices`` timed out after 15 minutes and ``smtbmc bitwuzla`` was stopped after
10. ``abc pdr`` on every property and helper had not closed after 12 minutes (frame 8). The
memory pipeline has no helpers, and only ``a_one_accept``, which holds in every state, closes.

Not covered
===========

- An untimed waiter has no wake bound of its own, because its wake depends on the holder
  releasing. ``a_handoff_bounded`` bounds the wait once the release is accepted.
- Evictions never happen, because three lines fit in eight line slots.
- Data values, write-through messages and snoop response data are not checked.
- Barrier waits are not modelled, so ``thread_waiting_i`` never shows one.
- Reset is applied only at the start of each trace.
