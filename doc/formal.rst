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

``bfa_lock_formal`` instantiates ``bfa_lock_engine``, which contains the lock table, the hand-off
visitors (S2 and the two walkers, in ``bfa_lock_visitors``), the waiter pool and the deadline
scheduler. Of the four locks, lock 2 is a counting semaphore and lock 3 a condition variable.
Locks 0 and 1 take the first three modes, and the condition variable's mutex can be any of locks
0 to 2.

The engine runs as the home of a dual-die package. The monitor splits the eight nodes of
``BfaFormalCfg`` between the dies, so the engine has four local threads (nodes 0 to 3) and four
peer threads (nodes 4 to 7), and the proof keeps its size. Local and forwarded commands share the
one command source and reach every lock.

Environment
-----------

- One command source holds its command until ``cmd_ready_o``. Each new command has a free kind
  (ACQUIRE, ACQUIRE_SHARED, RELEASE, WAIT, SIGNAL or BROADCAST, because ARRIVE and kind 7 never
  reach the engine), a lock from 0 to 7 and a thread from 0 to 15, so bad indexes, bad threads
  and commands in the wrong mode are included, and a free priority.
- A command can instead be a forwarded one (``cmd_i.peer`` set) from peer thread 0 to 3, because
  the requester refuses thread numbers at or above its own ``num_threads``. Its kind, lock,
  deadline and priority are as free as those of a local command. Bit 15 (``cmd_i.forward``) is
  set only in the runs of Bit-15 commands below.
- A peer thread sends nothing from the acceptance of its forwarded ACQUIRE, ACQUIRE_SHARED or
  WAIT until that command's S1 writes a status other than WAITING, or until its node's grant or
  timeout wake. This is the one-wait rule of the specification, under which the requester
  refuses every command of a peer-busy thread. The link's latency is left out, so the thread's
  next command can come in the cycle after the answer or the wake, which only adds traces.
- A deadline is either ``NoDeadline`` or the timebase of the cycle the command is chosen plus
  an offset from -8 to +55.
- The timebase advances by one in every cycle. The bounded proof starts it at 1024 so that the
  64-bit compares fold to a few bits. The testbench starts it at a random value. Part of the
  unbounded proof sets ``FreeTime`` instead, which gives the timebase a free value in every
  cycle (see One-step proofs below).
- The monitor holds the LockMode registers (``lock_cfg_i``) and takes at most one LockMode write
  per cycle, which it checks and commits in that cycle as the register block does in its first
  access cycle. A write is refused while ``lock_busy_o`` of its lock is high, while the lock is a
  semaphore whose count differs from its initial count, and while it is the mutex of a condition
  variable whose ``lock_busy_o`` is high. A write that is not refused pulses
  ``count_load_valid_i`` with its initial count, which is 0 to 3 or 65,532 to 65,535, so that a
  post can meet a full count within a few steps.
- Locks 0 and 1 take FIFO, priority or reader-writer mode. Lock 2 keeps semaphore mode, and a
  write to it only loads a new initial count. Lock 3 keeps condition-variable mode, and a write
  to it names a new mutex from 0 to 2 (a mutex of 3 is refused with BadValue). After reset every
  initial count is 0 and locks 0 and 1 are FIFO locks. The first mutex is a free choice from 0
  to 2, taken during reset. A mutex that is not a FIFO or priority lock makes every WAIT fail
  with WrongMode.
- ``thread_waiting_i`` is the monitor's own view for every node: set by a WAITING status write
  and cleared by the node's grant or timeout wake.

Properties
----------

Every set that the monitor keeps is indexed by node, and in the rules below a thread is a node,
local or peer. The monitor keeps an exclusive and a reader bit per node for each lock in FIFO, priority or
reader-writer mode. GRANTED status writes and ``grant_wake_o`` (with ``wake_lock_o`` and
``wake_shared_o``) set them. An IDLE status write, which only a RELEASE that was not rejected
produces on these locks, clears them, and so does the WAITING status of a WAIT for the mutex of
its condition variable.

A WAITING status written together with ``done_valid_o`` comes from the S1 of a command. One
written without it comes from the requeue S1 of a moved node, which keeps its wait and its
deadline, and from then on the monitor counts it as waiting on the mutex.

For the semaphore the monitor keeps a shadow count. It is loaded with every count load, takes one
unit for every grant (a GRANTED status at S1, or a grant wake on the semaphore), and adds one for
every post (an IDLE status of a RELEASE). A post that starts a walk hands its unit to the walk,
so ``lock_count_o`` is one below the shadow in every cycle in which a walk visits the semaphore
and in the cycle of the grant wake it ends with. This states the count rule of the
specification, initial count minus immediate grants plus the posts that find no waiter, in
quantities the ports show, because a post that a walk passes to a waiter is also a grant.

Moves are taken from the visitors' ``moved_o`` and ``walks_o``, and the semaphore's walks from
``walks_o`` and ``posted_o``. The mutex's holder in ``a_mutex_after_grant`` is read from the lock
table.

.. list-table:: Lock engine properties
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Rule
   * - ``a_one_writer``
     - At most one exclusive holder or writer per lock, so the mutex never has two holders.
   * - ``a_writer_alone``
     - Never a writer and a reader on one lock.
   * - ``a_wake_owed``
     - A grant or timeout wake goes only to a waiting thread. Because the wake ends the wait,
       this also rules out a second wake, for a moved node as for any other.
   * - ``a_queue_fresh``
     - A WAITING status of a command is never written for a thread that is already waiting.
   * - ``a_one_wake_kind``
     - A thread never gets a grant wake and a timeout wake in one cycle.
   * - ``a_grant_in_time``
     - A waiter with deadline D is granted only at a visit or a requeue S1 in which the timebase
       is below D (``grant_wake_o`` is one cycle after it).
   * - ``a_timeout_on_time``
     - ``timeout_wake_o`` of a thread comes only when the timebase is D + 1, so ``wake_o``
       pulses at D + 2.
   * - ``a_wait_bounded``
     - A waiter with a deadline is never still waiting at timebase D + 2. With
       ``a_wake_owed`` this gives exactly one wake to every timed waiter, moved or not.
   * - ``a_handoff_bounded``
     - A FIFO, priority or reader-writer lock is never left without a holder for more than 9
       cycles in a row while a thread waits on it.
   * - ``a_count_conserved``
     - The semaphore's ``lock_count_o`` equals the shadow count, less one while a walk holds a
       posted unit.
   * - ``a_semaphore_grants_first``
     - An ACQUIRE of the semaphore is queued or refused at S1 only when ``lock_count_o`` is zero.
   * - ``a_semaphore_no_idle_unit``
     - In every cycle in which no walk visits the semaphore, a count above zero never stands
       beside a live waiter on it.
   * - ``a_overflow_refused``
     - A RELEASE of the semaphore by a valid thread that is not waiting is refused with
       CountOverflow when ``lock_count_o`` is 65,535, and otherwise ends with an IDLE status.
   * - ``a_grant_not_waiting``
     - A GRANTED status is never written at S1 for a waiting thread, so a moved thread is
       granted only by its wake.
   * - ``a_mutex_after_grant``
     - A thread that waits on the condition variable or the mutex is not the mutex's holder in
       the lock table, apart from the cycle of its grant wake.
   * - ``a_move_sound``
     - A move takes only a live node of a thread that waits on the condition variable.
   * - ``a_requeue_on_time``
     - A WAITING status without ``done_valid_o`` is written only two cycles after the thread's
       move, and names the mutex.
   * - ``a_requeue_lands``
     - A moved node that does not queue on the mutex at its requeue S1 gets its grant wake on
       the mutex in the next cycle, so no wake is lost across the requeue slot.

The covers show that these are reached within the cover depth:

.. list-table:: Lock engine covers
   :header-rows: 1
   :widths: 28 72

   * - Cover
     - Reached
   * - ``c_handoff``
     - A hand-off grant wake.
   * - ``c_timeout``
     - A timeout wake.
   * - ``c_semaphore_post``
     - A semaphore walk that ends with a post.
   * - ``c_signal_requeue_grant``
     - The grant wake of a node that a SIGNAL moved and its requeue S1 granted.
   * - ``c_broadcast_two``
     - The second node moved by one BROADCAST.
   * - ``c_requeue_expired``
     - A moved node that expired in the requeue slot and queues on the mutex expired.
   * - ``c_wait_refused``
     - A WAIT refused at its first S1 because its deadline had passed.
   * - ``c_count_overflow``
     - A post refused with CountOverflow.
   * - ``c_peer_handoff``
     - A hand-off grant wake of a peer node.
   * - ``c_peer_timeout``
     - A timeout wake of a peer node.
   * - ``c_peer_signal_move``
     - A peer node moved by a SIGNAL.
   * - ``c_peer_broadcast_move``
     - A peer node moved by a BROADCAST.

Peer-down flag
--------------

With ``PEER_DOWN`` defined the monitor sets the peer-down flag at a free time and holds it until
the cycle after ``cleanup_done_o``, as the link does after a fall of the peer's alive. While the
flag is set the monitor offers no forwarded command and clears every peer-busy bit. When
``cleanup_start_o`` shows the start of the clean-up it drops the peer nodes from its waiting set,
because the peer status words return to RESET there.

A revocation writes no status word. The monitor therefore ends the hold that the clean-up order
names next (the lowest lock with a peer hold, then its writer or its lowest peer reader) in the
cycle after ``revoke_take_o``. That is the revocation's S1, where a RELEASE would write IDLE, so
the holder sets and the hand-off bound treat a revocation as a RELEASE.

Under the specification's home clean-up rules most properties keep their form while the flag is
set, and the flag is free in every run that defines ``PEER_DOWN``, so those runs also contain
every trace in which it is never set. A peer node counts as expired while the flag is set, gets no
grant and no timeout wake, and waits until the clean-up starts. This changes four properties,
and three more check the flag itself:

.. list-table:: Lock properties while the peer-down flag is set
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Rule under the flag
   * - ``a_wait_bounded``
     - Peer nodes are left out while the flag is set, because their deadline no longer bounds
       their wait.
   * - ``a_semaphore_no_idle_unit``, ``a_move_sound``
     - A peer node is not live while the flag is set. A count above zero may therefore stand
       beside a waiting peer node, and a move must not take one.
   * - ``a_requeue_lands``
     - A moved peer node whose requeue S1 falls in a cycle with the flag set is queued expired
       and gets no grant wake, so it is left out.
   * - ``a_peer_down_no_grant``
     - No grant wake and no GRANTED status write of a peer node in a cycle that follows one with
       the flag set. The S1 of a forwarded command accepted in the last cycle before the flag
       can still grant at once, and a visit in that cycle shows its wake one cycle later, so
       both are allowed.
   * - ``a_peer_down_no_timeout``
     - No timeout wake of a peer node in a cycle that follows one with the flag set.
   * - ``a_peer_down_released``
     - In the cycle of ``cleanup_done_o`` no lock has a peer holder or peer reader in the
       monitor's view and no peer node waits, apart from those whose wait ends with
       ``cleanup_start_o`` in the same cycle. So the clean-up ends only after every peer hold
       has been revoked.

The other properties hold unchanged. ``a_one_writer``, ``a_writer_alone`` and
``a_handoff_bounded`` read the holder sets, which follow the revocations, and ``a_wake_owed``
fails for a wake of a peer node whose wait the clean-up has ended.

``lock_bmc`` checks every lock property in this environment (bounded, depth 11). It replaces
the former ``lock_peerdown`` task, which checked ``a_peer_down_no_grant`` alone. Because the
flag is free, it also contains every command trace of the former ``lock_bmc``, now with
``link_up_i`` high while the flag is clear, as at a home whose link is up. ``lock_mutex``,
``lock_cover``, ``lock_broadcast`` and ``lock_prove`` keep the flag clear. The
``lock_peerdowncover`` task (depth 13) shows the flag set while a peer node waits
(``c_peer_down_waiting``), cleared again (``c_peer_down_ended``) and a revocation accepted
(``c_peer_down_revoke``). The ``formal_lock_peerdown`` test runs the same monitor in the
simulator and in Verilator, with the flag set in one cycle in a thousand, and fails unless a
clean-up ends the wait of a peer node.

Bit-15 commands
---------------

With ``FORWARD`` defined a local command (``cmd_i.peer`` clear) can carry bit 15
(``cmd_i.forward``). Its kind, lock number, deadline and priority are as free as those of any
command, and its thread is 0 to 15, so the requester's BadThread check is reached. ``link_up_i``
is free in every cycle. The monitor keeps a peer-busy bit for each local thread, which is set from
the cycle after ``fwd_send_valid_o`` shows a bit-15 ACQUIRE, ACQUIRE_SHARED or WAIT of the thread
and cleared in a free later cycle. That cycle stands for the answer or the wake, whose timing the
engine must not rely on. ``peer_busy_i`` is this set.

The monitor also holds a second engine, the twin, with the same inputs except that every bit-15
command is taken out. In each cycle in which the engine is presented a bit-15 command the twin is
presented nothing, and the command source waits for the engine alone. Because a bit-15 command
changes no lock of this instance and holds no other command, the twin must show the same local
outputs in every cycle. Expected values therefore come from the twin and from the requester's
checks in the specification, never from the engine under test.

.. list-table:: Bit-15 properties
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Rule
   * - ``a_forward_no_local_effect``
     - Grant and timeout wakes (with the lock and the shared flag of each grant),
       ``lock_busy_o``, ``lock_count_o``, ``requeue_take_o``, ``revoke_take_o`` and the
       clean-up outputs equal the twin's in every cycle, and so does ``cmd_ready_o`` while a
       local command is presented. Done, status write and error capture equal the twin's, except
       in the S1 cycle of a bit-15 command, where the twin must show none of them.
   * - ``a_forward_sent_once``
     - ``fwd_send_valid_o`` is high exactly in the S1 cycle of a bit-15 command that passes the
       requester's checks, with ``fwd_send_o`` equal to the command, and ``fwd_drop_o`` exactly
       in the S1 cycle of one that fails them. Each command has one S1 cycle, so it is handed on
       once.
   * - ``a_forward_answered``
     - In the S1 cycle of a bit-15 command, done, an error capture and a status write come
       exactly when the command is rejected, and BadThread writes no status word. The code
       follows the order BadThread (thread at or above ``num_threads``), ThreadWaiting (waiting
       here or peer-busy), PeerDown (``link_up_i`` low). The status word is ERROR with the code
       and the lock number, for the thread's node. The capture has class SYNC, the code, the
       thread as source and the lock number as address, and the done has the command's tag and
       its error bit set.
   * - ``a_forward_not_held``
     - A presented bit-15 command is accepted, except in the cycle after the acceptance of a
       WAIT that runs here (local or forwarded), in a cycle in which S0 takes a moved node (``requeue_take_o``) and in one in
       which S0 accepts a revocation (``revoke_take_o``).

The simulator build splits ``a_forward_sent_once`` into S1 cycles of bit-15 commands and
``a_forward_not_sent`` for every other cycle.

The ``lock_forward`` task checks the four assertions (bounded, depth 11). To fit its time-out it
leaves out forwarded commands and LockMode writes, and the peer-down flag stays clear, so its holds
are the second WAIT cycle and the requeue. The twin's commands are local commands with idle
cycles between them, which ``lock_bmc`` also drives, so the other lock properties carry over to
the engine to depth 11, with one gap. ``lock_bmc`` has no peer-busy thread, whose local commands
S1 refuses with ThreadWaiting, so the properties are checked for such commands in simulation
only. The ``lock_forwardcover`` task (depth 11) shows a bit-15 ACQUIRE sent, one
refused for a peer-busy thread, one held by the second cycle of a WAIT and one by a requeue, and
one in S1 beside a grant wake.

The ``formal_lock_forward`` test defines both ``FORWARD`` and ``PEER_DOWN``, so every lock property
and every bit-15 property runs in the simulator and in Verilator with bit-15 commands, forwarded
commands, LockMode writes and clean-ups together. A quarter of the local commands carry bit 15,
but none on the semaphore, because with bit-15 commands there no semaphore walk ended with a
post in seeds 1 to 5 and the test's traffic check failed. The link is down in one cycle in
eight. The test fails unless bit-15 commands are sent, refused for a waiting or peer-busy
thread, and held at S0.

Progress bound
--------------

A waiter with a deadline wakes by D + 2 (``a_wait_bounded``). A waiter without one waits for a
release, so its bound is stated from the release. The monitor clears the holder at the IDLE
status of S1 (t + 1 for a release accepted at t) and sets the next one from ``grant_wake_o``
(t + 3 + k), so the lock shows no holder for 2 + k cycles, where k is the number of expired
nodes the hand-off visits. Each of the other NumNodes - 1 nodes is visited at most once,
because an expired node stays linked while its lock has a hand-off in progress and its thread
cannot queue again until it is unlinked. The bound is therefore 2 + 7 = 9 cycles. A lock that
is free with only expired waiters loses them by their D + 2.

With eight nodes a held lock has at most seven waiters. The eighth node of one queue appears
only when the former holder queues again behind a hand-off that is passing expired nodes, and
that is also the case that takes the full 9 cycles. Filling one queue to eight nodes and
draining it again needs about 28 steps from reset:

- reset at step 0, the first command accepted at step 2 and in S1 at step 3;
- one grant and seven waiters in S1 at steps 3 to 10, the release at step 11 and the former
  holder queued again at step 12, so eight nodes are linked from step 13;
- the hand-off visits the seven expired waiters at steps 12 to 18 and grants the eighth node at
  step 19, with its grant wake at step 20;
- the unlinker, which skips a lock while it is walked, removes the seven expired nodes one per
  cycle at steps 20 to 26.

The commands of steps 3 to 12 must all be on that lock, because the unlinker also skips the lock
of S1, and the waiters' deadlines must fall between their insertion and their visit.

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
     - Every accepted request is answered within 431 cycles of its acceptance.
   * - ``a_snoop_passes_once``
     - A snoop that holds T while the D queue holds an operation is followed by no snoop in T
       in the next cycle.
   * - ``a_head_waits_once``
     - The head of the D queue, passed over at T while K was empty or finishing, takes T in the
       next cycle.
   * - ``a_replay_passed_once``
     - A ready replay, one that waits only for items ranked above it or for a write-clean
       credit, is not passed over by a victim read or fill in two cycles in a row.
   * - ``a_d_queue_sane``
     - The D queue holds at most two operations, and its room flag agrees with its count.

The last four read the dispatcher's and the issue stage's own signals (the snoop in T, the D
queue's count and room flag, whether K is free, the ready replay and the selects at I) through
hierarchical names. For the proof the first three are written over a flag that the monitor
registers from the previous cycle, so they close by induction at depth 2, and
``a_d_queue_sane`` is the helper that keeps the induction from starting at a count of three. The cover ``c_second_response`` shows a second response on one line within
the proof depth, and ``c_snoop_passes_head`` shows a snoop passing over the head of the D queue
and the head taking T in the next cycle.

Response bound
--------------

The specification gives no memory latency, so the bound is built from its ordering rules and
the environment's limits. A request reaches K within seven cycles of acceptance (two older
entries in the D queue, then D and T, and a snoop passes over each head at most once). Every
operation in the op table needs at most one ownership of its line, because a line is snooped
away only after its fill has executed the first queued operation. Eight operations, each taking
one ownership in turn, bound the wait at 7 + 8 x 53 = 431 cycles. One ownership costs at most:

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
     - 17
     - Older candidates at I: three snoop reads, four victim reads and three other fills, and a
       replay holding the turn after each of those victim reads and fills
   * - Execution
     - 8
     - A write-clean credit (2), then R, A, X1, X2, W and the response register (6)

The testbench's longest wait in 20,000 cycles of random traffic is 50 cycles.

Induction helpers
=================

The lock monitor also holds invariants on the engine's own state, so that an induction step
starts only from states the engine can reach. They are compiled only when ``LOCK_HELPERS`` is
defined, which the ``lock_induct``, ``lock_pdr`` and ``lockstep`` trials and the ``formal_lock``
test do. No proof of ``make formal`` includes them (see One-step proofs and Induction below).
Every internal signal the helpers read is taken in the ``ENGINE STATE`` block of
``bfa_lock_formal.sv``. Pointers and lock numbers are compared against every node and lock
rather than used as indexes, which keeps wide multiplexers out of the proof.

.. list-table:: Engine state read by the helpers
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Unit
   * - ``nodes``, ``expired``, ``queued``, ``walks``, ``s1_valid_q``, ``s1_second_q``,
       ``s1_step_q``, ``s1_requeue_q``, ``s1_lock_q``, ``s1_alt_q``, ``s1_alt_mode_q``,
       ``s1_alt_held_q``, ``s1_alt_holder_q``, ``s1_cmd_q``, ``s1_thread_q``, ``s1_mode_q``,
       ``s1_held_q``, ``s1_holder_q``, ``s1_readers_q``, ``s1_reader_q``, ``s1_others_q``,
       ``s1_visited_q``, ``node_readers_q``, ``node_walked_q``
     - ``bfa_lock_engine``
   * - ``held_q``, ``holder_q``, ``readers_any_q``, ``readers_q``
     - ``bfa_lock_table``
   * - ``requeue_node``, ``requeue_mutex``, ``requeue_source``, ``s1_source``
     - ``bfa_lock_engine`` (outputs of ``bfa_lock_intake``)
   * - ``wait_ready_q``, ``index_q``
     - ``bfa_lock_intake``
   * - ``match_q``
     - ``bfa_waiter_pool``
   * - ``reached_q``, ``close_q``, ``time_q``, ``ahead_q``, ``deadline_q``, ``timed_q``,
       ``newly_expired_q``
     - ``bfa_deadline_sched``

Because ``formal_lock`` compiles the helpers, a change to any of these names in the engine stops
that test from building until the ``ENGINE STATE`` block is mended to match.

``walks`` is the engine's view of the three walk registers in ``bfa_lock_visitors``, after each
walker has applied the S1 insertion of the cycle before. The helpers constrain only that view,
because the next walk is computed from it alone.

.. list-table:: Induction helpers
   :header-rows: 1
   :widths: 24 76

   * - Assertion
     - Invariant
   * - ``h_descriptors_sound``
     - No descriptor has a writer and readers, the reader flag matches the reader set, a holder
       is a real thread, only reader-writer locks have readers, every lock has a mode and the
       condition variable a mutex that the monitor's writes allow, and neither the command
       source nor S1 holds an ARRIVE.
   * - ``h_holders_seen``
     - The monitor's holders equal the descriptors, apart from grants whose wake is in flight,
       and a queued thread holds nothing on its own lock.
   * - ``h_s1_current``
     - A command's S1 cycles (both cycles of a WAIT) hold the monitor's copy of the command, and
       a requeue S1 holds the moved thread's ACQUIRE of the mutex. S1 works on the mutex in a
       WAIT's first cycle and in a requeue, and on the named lock otherwise. Its descriptor
       copies equal the descriptor, it knows which visitors walk its lock, the pool's match is
       the node lock compare for every linked node, and a refused or close deadline is a real
       one. S1's second read, of the mutex, is current for a WAIT on the condition variable.
       No move, moved node or second WAIT cycle meets a WAIT in S1. S0 remembers a WAIT only
       while that WAIT is still presented, and the requeue slot and its S1 hold the moved node,
       the mutex and the condition variable it left.
   * - ``h_walks_sound``
     - A walk visits a linked node of its own lock, which has no writer, with an exact copy of
       the node and its expired bit, a resume point on another linked node of that lock at the
       recorded level, at most one walk per lock, and no more walks (with a RELEASE in S1)
       than walkers. Every node ahead of a walk's position is expired, except on a priority
       lock, where S1 can link a live node ahead of it.
   * - ``h_queues_sound``
     - Linked nodes form one doubly linked list per lock, reached from its only head, with the
       level, reader and run caches of each link current, link fields behind a clear valid bit
       zero, every writer its own run and every run named by its first node on the same lock,
       readers only on reader-writer locks, priority queues sorted, and the per-node reader and
       walk flags current.
   * - ``h_waits_sound``
     - A thread waits exactly while its node is linked and live, from expiry to its timeout
       wake, until its grant wake, or while its node is unplaced: in the requeue slot, in the
       requeue S1, or in the second S1 cycle of the WAIT that queues it. A grant wake goes to an
       unlinked live node, a newly expired node is linked or unplaced, a timeout wake never
       meets a new expiry, and the scheduler knows whether the thread queued with a deadline.
       An unplaced node is unlinked and has no grant wake, and only a node in its requeue S1 can
       time out.
   * - ``h_semaphore_sound``
     - A walk carries the semaphore flag exactly when its lock is a semaphore. At most one grant
       wake on the semaphore is in flight, and never during a walk on it. A count above zero
       never stands beside a linked node that the scheduler has not expired, during a walk as
       well. Neither a semaphore nor a condition variable has a holder or readers.
   * - ``h_moves_sound``
     - A walk is a move exactly when its lock is a condition variable, only a move is a
       BROADCAST, and a move carries the condition variable's mutex. ``requeue_take_o`` is high
       exactly when one moved node is in the requeue slot, and a node in the slot or its S1 is
       unlinked, carries the mutex's number and belongs to a thread that waits on the condition
       variable. A node three cycles after its move has its grant wake or is linked on the
       mutex, which its thread waits on. A linked node of a waiting thread is on the lock the
       thread waits on, and a move takes only a linked node of the condition variable that the
       scheduler has not expired. While the condition variable has nodes, a move or a moved
       node, ``lock_busy_o`` shows it busy and its mutex is a FIFO or priority lock.
   * - ``h_deadlines_sound``
     - From the second cycle after reset the scheduler's timebase copies lag and lead the
       timebase by one, its S1 checks agree with the deadline, its deadlines equal the ones the
       threads queued with, and expiry, timeout wake and grant fall on the cycles these give.

``formal/lock_tb.f`` defines ``LOCK_HELPERS``, so ``formal_lock`` checks every helper as
concurrent SVA in the simulator and in Verilator, with all five lock modes and every mutex. The
helpers that a move, the requeue slot and a WAIT's two S1 cycles had broken (``h_s1_current``,
``h_holders_seen``, ``h_waits_sound`` and ``h_deadlines_sound``) were rewritten for them, and
they held with the two new helpers in seeds 1 to 16 of the testbench in the simulator (20,000
cycles each). Seeds 10 and 15 then stop at the testbench's check for thin semaphore or
condition-variable traffic, with no assertion failed, and the registered seed is 1. A
holder is now taken only for FIFO, priority and reader-writer locks. Checked as assertions in
``lock_bmc`` the helpers make each step several times slower, so the bounded runs of
``make formal`` leave them out.

The testbench sends half of its commands from the peer threads and fails unless peer nodes get
grant wakes, timeout wakes and moves. With peer threads we ran seeds 1 to 8 in the simulator and
in Verilator with every helper. No assertion failed. Seed 1 (the registered one) passed in both,
with 234 peer grant wakes, 402 peer timeout wakes and 75 peer moves in the simulator's 20,000
cycles. Seed 3 in the simulator and seed 6 in Verilator stop at the check for thin semaphore or
condition-variable traffic, because no semaphore walk ended with a post. Two tries to steer the
posts from idle nodes made such walks rarer still, which we take to be because the count then
stayed higher, and were not kept.

One-step proofs
---------------

The properties that need no deadline arithmetic are tried unbounded with ``FreeTime`` set:
``a_one_writer``, ``a_writer_alone``, ``a_wake_owed``, ``a_queue_fresh``, ``a_one_wake_kind``,
``a_count_conserved``, ``a_semaphore_grants_first``, ``a_overflow_refused``,
``a_grant_not_waiting``, ``a_mutex_after_grant``, ``a_requeue_on_time`` and
``a_requeue_lands``. The timebase then takes a free value in every cycle, so any linked node
with a deadline can expire in any cycle and any timed acquire can be refused or written
expired. This contains every trace of the counting timebase, so a proof here holds for it as
well. The scheduler's deadline and look-ahead registers are cut (their outputs are free), which
leaves one free compare per node in place of 64-bit registers. The timing properties,
``h_deadlines_sound`` and the two properties that compare a deadline with the timebase
(``a_semaphore_no_idle_unit`` and ``a_move_sound``) are left out of this set. Their unbounded
forms, which read the scheduler's expired bits instead, are part of ``h_semaphore_sound`` and
``h_moves_sound``.

One induction step on the conjunction of the set does not close (see Induction below), so the
monitor also asserts each member of the set alone, after a cycle in which the whole set held
(``s_one_writer`` to ``s_moves``). ``formal/lockstep.sby`` proves each of these by one induction
step, and its ``base`` task checks the set in the first cycles after reset. Once every one of
these passes, they prove the set for every reachable state: it holds after reset, and from any
state in which it holds every member holds in the next cycle. Each query asks about one member
only, so it is far smaller than the step on the conjunction. The walk and queue helpers are also
asserted one fault bit at a time (``s_walk_bit`` and ``s_queue_bit``).

Each step task keeps its one target by removing every other ``s_`` and ``g_`` assertion. The two
groups must be joined (``%u``) before the target is subtracted. Without the join, Yosys 0.69
subtracts the target from the ``g_`` group only and removes it with the ``s_`` group, so the
task of every property and of every whole helper holds no assertion and passes as soon as its
model is built. We found this in the model of ``lockstep_onewriter``, which had no assertion
left. The earlier passes of those nine tasks (``onewriter`` to ``waits``) are therefore no
proofs. The walk and queue bit tasks kept their targets, which sit in the ``g_`` group. Every
step task now ends with ``select -assert-count 1`` on the remaining ``s_`` and ``g_``
assertions, so a task that loses its target fails with an error.

.. list-table:: One-step runs of the free-timebase set (``make -C formal lockstep``)
   :header-rows: 1
   :widths: 18 50 10 22

   * - Task
     - Member
     - Time
     - Result
   * - ``base``
     - whole set after reset (bmc, depth 3)
     - 24 s
     - PASS
   * - ``onewriter``
     - ``a_one_writer``
     - 15 s
     - PASS
   * - ``writeralone``
     - ``a_writer_alone``
     - 15 s
     - PASS
   * - ``wakeowed``
     - ``a_wake_owed``
     - 15 s
     - PASS
   * - ``queuefresh``
     - ``a_queue_fresh``
     - 15 s
     - PASS
   * - ``onewakekind``
     - ``a_one_wake_kind``
     - 14 s
     - PASS
   * - ``countconserved``
     - ``a_count_conserved``
     - 24 s
     - counterexample to the step
   * - ``grantsfirst``
     - ``a_semaphore_grants_first``
     - 16 s
     - PASS
   * - ``overflow``
     - ``a_overflow_refused``
     - 16 s
     - PASS
   * - ``grantnotwaiting``
     - ``a_grant_not_waiting``
     - 15 s
     - PASS
   * - ``mutexaftergrant``
     - ``a_mutex_after_grant``
     - 16 s
     - counterexample to the step
   * - ``requeueontime``
     - ``a_requeue_on_time``
     - 16 s
     - PASS
   * - ``requeuelands``
     - ``a_requeue_lands``
     - 17 s
     - counterexample to the step
   * - ``descriptors``
     - ``h_descriptors_sound``
     - 14 s
     - counterexample to the step
   * - ``holders``
     - ``h_holders_seen``
     - 15 s
     - counterexample to the step
   * - ``stage1``
     - ``h_s1_current``
     - 15 s
     - counterexample to the step
   * - ``waits``
     - ``h_waits_sound``
     - 16 s
     - counterexample to the step
   * - ``semaphore``
     - ``h_semaphore_sound``
     - 26 s
     - counterexample to the step
   * - ``moves``
     - ``h_moves_sound``
     - 27 s
     - counterexample to the step
   * - ``walkbit0``
     - ``h_walks_sound``, fault bit 0
     - 16 s
     - counterexample to the step
   * - ``walkbit1``
     - ``h_walks_sound``, fault bit 1
     - 16 s
     - PASS
   * - ``walkbit2``
     - ``h_walks_sound``, fault bit 2
     - 18 s
     - counterexample to the step
   * - ``walkbit3``
     - ``h_walks_sound``, fault bit 3
     - 15 s
     - counterexample to the step
   * - ``walkbit4``
     - ``h_walks_sound``, fault bit 4
     - 20 s
     - PASS
   * - ``walkbit5``
     - ``h_walks_sound``, fault bit 5
     - 15 s
     - counterexample to the step
   * - ``walkbit6``
     - ``h_walks_sound``, fault bit 6
     - 13 s
     - counterexample to the step
   * - ``walkbit8``
     - ``h_walks_sound``, fault bit 8
     - 18 s
     - counterexample to the step
   * - ``queuebit0``
     - ``h_queues_sound``, fault bit 0
     - 17 s
     - counterexample to the step
   * - ``queuebit1``
     - ``h_queues_sound``, fault bit 1
     - 17 s
     - counterexample to the step
   * - ``queuebit2``
     - ``h_queues_sound``, fault bit 2
     - 17 s
     - counterexample to the step
   * - ``queuebit3``
     - ``h_queues_sound``, fault bit 3
     - 18 s
     - counterexample to the step
   * - ``queuebit5``
     - ``h_queues_sound``, fault bit 5
     - 17 s
     - counterexample to the step
   * - ``queuebit6``
     - ``h_queues_sound``, fault bit 6
     - 10 s
     - PASS
   * - ``queuebit7``
     - ``h_queues_sound``, fault bit 7
     - 17 s
     - counterexample to the step
   * - ``queuebit8``
     - ``h_queues_sound``, fault bit 8
     - 16 s
     - counterexample to the step
   * - ``queuebit9``
     - ``h_queues_sound``, fault bit 9
     - 21 s
     - PASS
   * - ``queuebit10``
     - ``h_queues_sound``, fault bit 10
     - 14 s
     - counterexample to the step
   * - ``queuebit11``
     - ``h_queues_sound``, fault bit 11
     - 14 s
     - counterexample to the step
   * - ``queuebit12``
     - ``h_queues_sound``, fault bit 12
     - 17 s
     - PASS
   * - ``queuebit13``
     - ``h_queues_sound``, fault bit 13
     - 17 s
     - counterexample to the step
   * - ``queuebit14``
     - ``h_queues_sound``, fault bit 14
     - 32 s
     - PASS

These runs were made on the single-die monitor (eight local threads) and were not repeated with
peer threads. The last run of every task took 361 s of wall time, two tasks at a time
(``make -k -C formal -j2``) under a load of about 7, with each task bounded at 600 s by its
``timeout``, and ``walkbit6`` was run alone afterwards. The base case and 15 steps passed, 25
steps ended with a counterexample to the step (UNKNOWN), and none reached the bound. Such a
counterexample is a state in which every member holds but which is not known to be reachable,
so it shows that the set is not yet inductive rather than a fault in the engine, and it is no
pass. A passing step proves its member only together with every other step, so the set is not
proved, and all its members rest on the bounded runs.

``make -C formal lockstep`` runs the set. It stays outside ``make formal``, because its
counterexamples would stop the CI target although no run of the engine fails. The tasks
``walks``, ``queues``, ``walkbit2bz``, ``queuebit3bz``, ``timedbase``, ``grantintime``,
``timeoutontime``, ``waitbounded`` and ``deadlines`` stay in ``formal/lockstep.sby`` as trials
and were not run again.

Results
=======

.. list-table:: Proof runs (``make formal``, two at a time)
   :header-rows: 1
   :widths: 16 10 18 9 9 38

   * - Run
     - Mode
     - Engine
     - Depth
     - Time
     - Result
   * - ``lock_bmc``
     - bmc
     - ``smtbmc bitwuzla``
     - 11
     - 572 s
     - PASS, with the peer-down flag free
   * - ``lock_mutex``
     - bmc
     - ``smtbmc bitwuzla``
     - 14
     - 318 s
     - PASS
   * - ``lock_cover``
     - cover
     - ``smtbmc yices``
     - 13
     - 113 s
     - PASS, a post refused at a full count at step 4, a WAIT refused, a timeout wake, a peer
       node's timeout wake and a semaphore walk ending with a post at step 6, a hand-off grant
       and one to a peer node at step 7, a peer node moved by a SIGNAL and one moved by a
       BROADCAST and a moved node expired in the requeue slot at step 11, and a SIGNAL's requeue
       grant wake at step 12
   * - ``lock_broadcast``
     - cover
     - ``smtbmc yices``
     - 15
     - 43 s
     - PASS, the second node of a BROADCAST moved, at step 14
   * - ``lock_prove``
     - prove
     - ``smtbmc yices``
     - 1
     - 18 s
     - PASS, ``a_queue_fresh`` and ``a_grant_not_waiting`` unbounded
   * - ``lock_peerdowncover``
     - cover
     - ``smtbmc yices``
     - 13
     - 24 s
     - PASS, the flag cleared again at step 4, set while a peer node waits at step 5, and a
       revocation accepted at step 8
   * - ``lock_forward``
     - bmc
     - ``smtbmc bitwuzla``
     - 11
     - 200 s
     - PASS, the four bit-15 assertions
   * - ``lock_forwardcover``
     - cover
     - ``smtbmc yices``
     - 11
     - 21 s
     - PASS, a bit-15 ACQUIRE sent at step 4, a bit-15 command held at S0 (by the second cycle of
       a WAIT) and one refused for a peer-busy thread at step 5, one in S1 beside a grant wake at
       step 7, and one held by a requeue at step 10
   * - ``mem_bmc``
     - bmc
     - ``smtbmc bitwuzla``
     - 19
     - 231 s
     - PASS
   * - ``mem_cover``
     - cover
     - ``smtbmc yices``
     - 22
     - 131 s
     - PASS, a snoop passing over the D queue's head at step 5, eight requests outstanding at
       step 11, second response on one line at step 19
   * - ``mem_prove``
     - prove
     - ``smtbmc yices``
     - 2
     - 15 s
     - PASS, ``a_one_accept``, ``a_snoop_passes_once``, ``a_head_waits_once``,
       ``a_replay_passed_once`` and ``a_d_queue_sane`` unbounded

Every row comes from one ``make formal`` on the final state of the monitors, with the lock engine
at four local and four peer threads. The one exception is ``lock_forwardcover``, which was run
again alone after two covers of held bit-15 commands were added (29 s in ``make formal``). That
``make formal`` took 14 minutes 22 seconds with two runs at a time on the
shared 8-core machine under a load of 28 to 40, and every run ended in PASS. The runs took 784 s
of processor time together (``lock_bmc`` 211 s, ``lock_mutex`` 184 s, ``lock_forward`` 126 s),
which is about 6.5 minutes of two runs at a time on an idle machine. The peer-down flag in
``lock_bmc`` and the new ``lock_forward`` and ``lock_forwardcover`` runs add about 180 s of
processor time. Before these changes ``make formal`` took 5 minutes 54 seconds under a load of
about 19, with ``lock_bmc`` at 166 s and the former ``lock_peerdown`` (``a_peer_down_no_grant``
alone) at 14 s. An earlier run of the
same lock proof models, before the peer-down covers and the formatting were added, took 4 minutes
52 seconds under a load of about 12 and also passed. On the single-die monitor (eight local
threads) ``make formal`` took 5 minutes 4 seconds under a load of 4 to 7 and passed, with
``lock_bmc`` at 121 s, ``lock_mutex`` at 162 s and ``lock_cover`` at 27 s. An older single-die
run, with the mutex always lock 0 and initial counts 0 to 3, took 4 minutes 2 seconds under a load
of 10 to 15 and passed as well (``lock_bmc`` 100 s, ``lock_mutex`` 125 s, ``lock_cover`` 31 s,
``lock_broadcast`` 22 s, ``lock_prove`` 7 s, ``mem_bmc`` 43 s, ``mem_cover`` 67 s, ``mem_prove``
7 s). We take the longer single-die times since then to be the cost of the free mutex, the
near-full counts and lock 1 as the deeper run's mutex. The peer threads leave ``lock_mutex``
where it was and make ``lock_cover`` about twice as long, mostly for the four new covers, and
``lock_bmc`` is about a third longer under more than twice the load. Each run has a time-out in
its ``.sby`` file: 900 s for ``lock_bmc``, ``lock_mutex`` and ``lock_forward``, 600 s for
``mem_bmc``, 300 s for ``lock_cover``, ``lock_broadcast``, ``lock_peerdowncover`` and
``lock_forwardcover``, 120 s for ``lock_prove``, 600 s for ``mem_cover`` and 120 s for
``mem_prove``. The time-outs count wall time, and at this load ``lock_bmc`` used 572 s of its 900 s for
211 s of processor time, so a heavier load can stop it with TIMEOUT, which fails the target.

Deliberate test bugs were planted, each in a copy of the RTL and never in the design, to check that
the properties can fail. They ran on the single-die monitor (eight local threads) and were not
repeated with peer threads. The proofs of the helpers are bounded runs to depth 12 with
``LOCK_HELPERS`` defined and every assertion but the named helper removed. The simulator column
lists the monitor's assertions that ``formal_lock`` (seed 1) reported on the final monitor, leaving
out the engine's own. The helper proofs ran on the monitor before its last helper change, which
added the walk and requeue-source facts to ``h_walks_sound`` and ``h_s1_current`` and left
``h_semaphore_sound`` and ``h_moves_sound`` as they were. The first two rows come from the run
before these changes and were not repeated.

.. list-table:: Planted faults (deliberate test bugs)
   :header-rows: 1
   :widths: 40 30 30

   * - Fault
     - Proof
     - Simulator
   * - A semaphore walk that ends without a grant adds nothing to the count (lock table)
     - ``lock_bmc``, ``a_count_conserved`` at step 7
     - ``a_count_conserved``
   * - A requeue S1 grants the moved node without checking that the mutex is free (lock engine)
     - ``lock_mutex``, ``a_one_writer`` at step 13
     - ``a_one_writer`` on lock 0
   * - S1 never finds the semaphore's count full, so a post at 65,535 wraps it to 0 (lock
       checks)
     - ``lock_bmc``, ``a_overflow_refused`` at step 4
     - ``a_overflow_refused``
   * - An ACQUIRE of the semaphore granted at S1 also sets the lock's holder (lock checks)
     - ``h_semaphore_sound`` at step 5
     - ``h_semaphore_sound``, ``h_holders_seen``, ``h_walks_sound``
   * - S1 grants an ACQUIRE of the semaphore only above a count of one (lock checks)
     - ``h_semaphore_sound`` at step 5
     - ``h_semaphore_sound``, ``a_semaphore_grants_first``, ``a_semaphore_no_idle_unit``
   * - A move carries mutex 0, whatever mutex the condition variable names (lock checks)
     - ``h_moves_sound`` at step 9
     - ``h_moves_sound``, ``a_one_writer``, ``a_writer_alone``, ``a_requeue_on_time``,
       ``a_requeue_lands``, ``a_handoff_bounded`` and five other helpers
   * - A move also takes expired nodes (walker)
     - ``h_moves_sound`` at step 9
     - ``h_moves_sound``, ``a_move_sound``, ``a_wait_bounded``, ``a_handoff_bounded``,
       ``h_waits_sound``
   * - A requeue S1 that grants the mutex sends no grant wake (lock engine)
     - ``lock_mutex``, ``a_requeue_lands`` at step 12. ``h_moves_sound`` did not fail within
       depth 12 of the full environment.
     - ``h_moves_sound``, ``a_requeue_lands``, ``a_mutex_after_grant``, ``a_wait_bounded``,
       ``a_handoff_bounded``, ``h_holders_seen``, ``h_waits_sound``
   * - S0 keeps a WAIT marked as presented after accepting it (intake)
     - ``h_s1_current`` at step 5
     - ``h_s1_current``
   * - A walk goes on past a live node (walker)
     - not run
     - ``h_walks_sound`` (its bit for nodes ahead of a walk among others), ``h_semaphore_sound``,
       ``a_one_writer``, ``a_writer_alone``, ``a_count_conserved`` and three other helpers

.. list-table:: Planted faults for the peer-down flag and bit-15 commands (deliberate test bugs)
   :header-rows: 1
   :widths: 40 30 30

   * - Fault, at the engine's ports
     - Proof, the assertion alone
     - Simulator
   * - The engine sees the peer-down flag two cycles late
     - ``a_peer_down_no_timeout`` at step 6
     - ``a_peer_down_no_timeout``, ``a_peer_down_no_grant``
   * - ``cleanup_done_o`` is also raised with ``cleanup_start_o``
     - ``a_peer_down_released`` at step 5
     - ``a_peer_down_released``, ``a_wake_owed``
   * - Every timeout wake is dropped while the flag is set, local ones included
     - ``a_wait_bounded`` at step 7
     - ``a_wait_bounded``, ``a_handoff_bounded``
   * - A bit-15 command runs as a local command (bit 15 cleared at ``cmd_i``)
     - ``a_forward_no_local_effect`` at step 3
     - all four bit-15 assertions
   * - S0 holds every command for one cycle after accepting a bit-15 command
     - ``a_forward_no_local_effect`` at step 4
     - ``a_forward_no_local_effect``, ``a_forward_not_held``
   * - S0 holds a bit-15 command for one cycle after any acceptance
     - ``a_forward_not_held`` at step 4
     - ``a_forward_not_held``
   * - ``fwd_send_valid_o`` is repeated in the cycle after S1
     - ``a_forward_sent_once`` at step 5
     - ``a_forward_not_sent``, ``a_forward_sent_once``
   * - A bit-15 command rejected at S1 is not captured (``error_valid_o`` masked by ``fwd_drop_o``)
     - ``a_forward_answered`` at step 4
     - ``a_forward_answered``

Each fault sits in a wrapper around a copy of the engine under ``build/``, so the design itself
was not touched, and a copy of the monitor reads the wrapped engine's internal names. Each proof
ran to depth 11 in the environment of ``lock_bmc`` (the first three) or ``lock_forward`` (the
rest), with every other assertion removed. Both engines of a bit-15 run carry the fault, and only
the engine that sees bit-15 commands shows it. The simulator column lists the monitor's
assertions that failed in the simulator (seed 1) with ``PEER_DOWN``, and with ``FORWARD`` as well
for the bit-15 faults, leaving out the engine's own assertions. Every one of these runs also
failed as a test.

Depth
-----

Reset takes step 0, and the first command or request is accepted at step 2.

- ``lock_bmc`` at depth 11 lets eight commands reach S1. That is enough to grant a lock and
  queue seven waiters, or to queue a few waiters and run a hand-off that passes expired nodes,
  but not to fill one queue to eight nodes and drain it, which takes about 28 steps (see Lock
  engine, Progress bound). On the semaphore it reaches immediate grants, queued and refused
  ACQUIREs, posts with and without a walk, and a walk that ends with a post (step 5). On the
  condition variable it reaches a WAIT's two S1 cycles and the first visit of a SIGNAL's move
  (step 8), but not its requeue. A LockMode write of an initial count of 65,535 followed by a
  post reaches the CountOverflow refusal at step 4 (``c_count_overflow``). The mutex is free
  from reset and can be renamed by a write to lock 3, so every mutex from 0 to 2 is inside this
  run. Each further step costs two to four times the one before. Taken to depth 12 in an earlier
  run, step 11 alone ran for more than 10 minutes and was stopped, so depth 12 does not fit the
  900 s time-out.
- With the peer-down flag free, ``lock_bmc`` reaches the flag over a waiting peer node at step
  5, the end of a clean-up at step 4 and a revocation at step 8 (``lock_peerdowncover``).
  Its step 10 took about 4 minutes of wall time under a load of about 35.
- ``lock_forward`` at depth 11 reaches a bit-15 command sent at step 4 and one held at S0 at
  step 5 (``lock_forwardcover``). As in ``lock_mutex``, a WAIT accepted at step 4 and a SIGNAL at
  step 6 move a node at step 8 and S0 takes it at step 9, so the requeue hold of a bit-15
  command is inside this depth (``c_forward_requeue_held``, reported at step 10). Step 10 took about a minute and a half of wall time under the same load.
- ``lock_mutex`` runs the same checks with every command on the mutex or the condition variable
  and no LockMode writes, which lets it go to depth 14. Its mutex is lock 1. With a free first
  mutex (0 to 2) step 13 ran past the 900 s time-out, so this run names one mutex other than
  lock 0, and ``lock_bmc`` covers the others to depth 11. A WAIT accepted at step 4 uses S1 at
  steps 5 and 6, a SIGNAL accepted at step 6 moves the node at step 8, S0 takes it at step 9 and
  its requeue S1 at step 10 grants it, with the grant wake at step 11. So the requeue checks
  (``a_requeue_on_time``, ``a_requeue_lands``, ``a_grant_in_time`` of a moved node) are inside
  this depth, and so is the first move of a BROADCAST over two waiters (step 12), but not its
  second move (step 13). The semaphore, lock 0 and the reader-writer mode are outside this run
  and rest on ``lock_bmc``.
- The covers are reported by the solver in the step after the cycle that reaches them. The
  SIGNAL's requeue grant wake is reported at step 12 and the second move of a BROADCAST at step
  14, which needs the broadcast task's depth of 15. Because one cover run to depth 15 took
  217 s for all the covers, close to the 300 s time-out, that cover has a run of its own
  (``lock_broadcast``) in the environment of ``lock_mutex``. In the full environment the same
  run took 173 s under a load of about 20 and 219 s under a load of about 50.
- ``mem_bmc`` at depth 19 accepts a request per cycle from step 2, so all eight op-table
  entries can be taken by step 11 (``c_op_table_full``). The first fill cannot return before
  step 16, so the proof sees the first responses of each line and a second response on one
  line, but not the drain of a full op table, which needs about eight more steps. Step 19
  alone did not finish in 18 minutes with ``smtbmc bitwuzla``, and ``abc bmc3`` was slower
  (40 s for step 17, growing about 3.5 times per step).
- The progress bounds (9 cycles and 431 cycles) lie beyond these depths, so the bounded proofs
  cannot break them. The simulation runs check both.

Induction
---------

Without helpers, k-induction of the lock monitor fails at once from states the engine cannot
reach. After the helpers were rewritten for ``bfa_lock_visitors``, the base case passes, and the
counterexamples to one induction step that the solver found within a minute were closed one by
one: a head node whose stale prev field differed from the exact copy in a walk (link fields
behind a clear valid bit are now held at zero), a timeout wake meeting a new expiry of the same
thread, and an ARRIVE in S1's copy of the command. One step on the whole conjunction
(``lock_induct``) then did not finish: ``smtbmc yices`` and ``smtbmc bitwuzla`` were stopped
after 15 minutes, ``smtbmc boolector`` and Yosys's own ``sat -tempinduct`` after 10, and
restricting the search to states without commands in S0 and S1, or without walks, did not help.
``abc pdr`` on one output for the conjunction (``lock_pdr``) reached frame 6 in 26 minutes and
was stopped. Split into one query per member, the step closes for all members apart from the
two listed in Induction helpers, One-step proofs. These runs shared the 8-core machine at a load
of 35 to 50. That last finding rested on step tasks that held no assertion (see One-step
proofs).

With semaphores and condition variables, and the step tasks repaired, the counterexamples to one
step that we closed were: a semaphore or condition variable in a mode the monitor never writes, a
WAIT held at S0 with a different command presented, a WAIT's second S1 cycle beside a new command or
beside a move, a requeue S1 with no moved thread, a moved node that times out in the requeue slot, a
mutex that changes mode while the condition variable holds nodes, a requeue slot that names another
lock as its source, and S1's copy of the mutex that differs from the descriptor. We also added a
fact against a semaphore walk that posts its unit while a live node waits ahead of it, after which
the semaphore's step still ends with a counterexample that we did not study. Each new helper fact
was first run in the simulator. ``lock_induct`` and ``lock_pdr`` were run again with a 900 s bound
each (the ``timeout`` of their tasks), on the final monitor. ``lock_induct`` ended after 17 s with a
counterexample to the step of several walk and queue helpers (UNKNOWN). ``lock_pdr`` reached frame 4
and stopped at the 900 s bound (TIMEOUT). Neither is a pass. An earlier ``lock_pdr`` run found a
trace for ``s_deadlines``, a check of the counting timebase that the free-timebase tasks had not
removed, and those checks are now left out of both tasks.

The memory pipeline has no helpers in the proofs that run, and only ``a_one_accept``, which holds
in every state, closes. We also tried nine helper invariants on the pipeline's internal state,
with per-line order recorded as an acceptance-order matrix and the step split into two groups.
Both groups closed in about four minutes, but a planted fault in the dispatcher (K taking a hit
to a line that already has a tracker entry) also passed them, while ``formal_mem`` catches it in
simulation about 75 cycles after reset. The step admitted no state in which a hit and a join
issue together, although the simulation reaches one with every helper holding, so the proof
did not describe the design that the simulator runs. We did not find the cause and keep that
monitor out of the project until it is found.

Not covered
===========

- An untimed waiter has no wake bound of its own, because its wake depends on the holder
  releasing. ``a_handoff_bounded`` bounds the wait once the release is accepted. An untimed
  waiter on the semaphore or the condition variable waits for a post or a signal, and has no
  bound at all.
- A count reaches 65,535 only from an initial count of 65,532 to 65,535. The counts in between
  and the wrap of the shadow count are not reached, and a count near its maximum meets few
  waiters within the depth.
- Only lock 3 is a condition variable and only lock 2 a semaphore. A mutex change is reached
  only while lock 3 is idle, because the write is refused otherwise.
- ``lock_mutex`` leaves out the semaphore, lock 0 and LockMode writes, so its deeper traces say
  nothing about them.
- Evictions never happen, because three lines fit in eight line slots.
- Data values, write-through messages and snoop response data are not checked.
- Barrier waits are not modelled, so ``thread_waiting_i`` never shows one.
- The link's latency, the forward table and the answers are outside the engine's proof. The
  peer-busy bits of local threads are cleared at free times rather than by answers and wakes.
- ``lock_forward`` has no forwarded commands, no LockMode writes and no peer-down flag, and
  ``lock_mutex`` keeps the flag clear (see Bit-15 commands and Peer-down flag).
- A clean-up is reached only as far as depth 11 allows, so a clean-up that revokes several
  holds while local waiters pass expired peer nodes is left to the simulation runs.
- Reset is applied only at the start of each trace.
