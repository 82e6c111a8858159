============
Verification
============

The tests in ``dv/tests.txt`` run in the simulator and, where they carry the ``v`` flag, in
Verilator 5.052. Every Verilator build is made with ``--coverage-line --coverage-user``, and each
run writes its ``coverage.dat`` into its own run folder under ``build/test``. ``make coverage``
then only merges and checks that data, so ``make test`` must run first.

Coverage
========

``make coverage`` merges the data files of every ``v`` test whose Verilator run passed, and
fails when a run is missing, failed or left no data file. A test marked ``xfail`` is left out.
The merge is written by ``verilator_coverage --write`` to ``build/coverage/merged.dat``, and the
check reads that file line by line and fails on any line it cannot parse. Only points in
``rtl/`` count, and the points of one source position add up over every instance and every
bench, unit benches included. The target fails when either figure is below 90% or when any
cover point is missed, and it names each missed point. Missed lines and branches are listed in
``build/coverage/missed.txt``.

What the figures measure
------------------------

Verilator 5.052 writes two kinds of code point under ``--coverage-line``.

- A line point stands for a block of statements and lists the source lines it holds. Blocks
  are the bodies of processes and functions, of case items and of ``else if`` arms. The arms
  of an ``if`` nested inside an ``else if`` arm are also line points, not branches. The line
  figure counts source lines, and a line is hit when every point that lists it was hit at
  least once.
- A branch point is one arm of an ``if`` statement or of a ``?:`` operator, continuous
  assignments included. An ``if`` without ``else`` still has two arms, so its not-taken side
  must be seen too. Case items are line points, not branches, and conditions inside
  expressions are not split further.

Continuous assignments and declarations carry no line point, so an ``assign`` without ``?:``
is outside both figures. Expression, toggle and FSM coverage are not measured.

Exclusions
----------

Every exclusion is listed in ``dv/coverage/exclusions.txt`` with its reason. An entry names a
file pattern and either a piece of text from one source line or a region given by its opening
and closing text. Keying on text keeps an entry in place while lines move.

- A region holds code that is not part of the design. The one region in use is the assertions
  section at the end of every module (```ifndef SYNTHESIS`` to its ```endif``), with the
  checker functions and monitor state that only the assertions read. Its points are dropped
  whether they ran or not.
- A line entry names code that no legal stimulus can reach at the configuration the tests run.
  It drops only the points of that line that were never hit, so a reachable arm on the same
  line still counts.

The check fails when an entry drops nothing, which is what happens when its code has changed or
has become reachable. Three line entries are in use. The barrier's bad-thread code and the
coherence agent's unknown-tracker code are unreachable because their fields have exactly as many
values as there are threads and trackers at the default configuration, and no bench runs those
units smaller. The header of the node-set class in the lock package carries a point for the
class's implicit constructor, and the class only holds static functions, so no object of it is
ever made.

Figures
-------

We measured these in a CI run (``.ci/run`` in a clean clone, with an empty HOME) on the RTL with
lock forwarding and the ports' own zero answers for bit-15 status reads that find the link down,
in which the data files of all 162 Verilator runs were merged.

.. list-table:: Coverage of the RTL
   :header-rows: 1
   :widths: 30 20 25 25

   * - Figure
     - Target
     - Measured
     - Make target
   * - Lines
     - at least 90%
     - 99.8% (1,954 of 1,957)
     - ``make coverage``
   * - Branches
     - at least 90%
     - 100.0% (1,207 of 1,207)
     - ``make coverage``
   * - Cover point bins
     - every bin
     - 501 of 501 in 18 covergroups
     - ``make coverage``

The four forwarding covergroups of the dual-die bench are among them (see `Forwarding cover
points`_). Two of the three missed lines are the saturation of ErrCount, which needs 2^32
errors. The third is the default arm of the home clean-up's revoke-slot state, which no state
value reaches. The missed lines
and branches are listed in ``build/coverage/missed.txt`` after each run.

Two branches that earlier runs missed are now taken. A closing ARRIVE whose release time is
forwarded from a write in the same cycle (``bfa_barrier``, the ``release_forward`` arm) is taken
by ``sync_release_write_at_close`` when two episodes of a timed barrier of one close in
consecutive cycles, so the second uses R as the first close advanced it by P. A
BarrierReleaseHigh write next to a closing ARRIVE never takes it, because the Busy rule refuses
every such write from the ARRIVE's acceptance to its release. A walker applying S1's insertion
ahead of its own position (``bfa_lock_walker``, the ``insert_ahead`` arm) is taken in the whole
suite since the walkers were retimed and the walk tests were added. We did not find out which
test takes it.

Cost
----

Coverage is built into every Verilator run of ``make test``, and the mutant runs, which use the
simulator, do not pay for it. Building the top-level testbench took 382 s of compiler CPU time
with coverage and 255 s without it (226 s and 193 s of wall time on two jobs of a busy machine),
and a run of ``mem_throughput`` took 30.3 s instead of 27.7 s. ``make coverage`` itself merges
and checks in about 5 s.

Test stage time
===============

``make test`` runs ``JOBS`` jobs at a time (every core unless set), one for each simulator run
and one for each Verilator run. Tests of one bench and start-state option share one Verilator
build, which the first of them makes while the others wait on a lock. The runner puts one
Verilator run of each bench first, benches with the most tests ahead, so that every build starts
at once. The simulator runs follow, and the other Verilator runs come last. Before, the jobs ran
in registry order, so a Verilator run queued behind its bench's build held a job slot while it
waited, and the dual-die build started only when the last tests were reached. In one such run of
the top-level tests, ``sync_traffic_walks`` waited 820 s for the build and then ran for 116 s.

Each run folder holds a file ``seconds`` with the wait for and time of the build, then the run's
own time. The runner ends by printing the stage's wall time and its ten longest runs.

.. list-table:: Verilator wall times of the dual-die runs (``dv/run_tests.sh`` on a shared 8-core machine)
   :header-rows: 1
   :widths: 40 30 30

   * - Runs
     - Before
     - After
   * - ``dual_revoke_lane``, ``dual_double_home_reset``, ``dual_double_requester_reset``
     - out of time at 600 s each
     - 7 s each (load about 30)
   * - ``lock_engine_peer``, the whole sequence
     - out of time at 600 s in CI, and unfinished after 22 minutes at a load of about 45
     - split into the tests below
   * - The six dual-die parts of ``lock_engine_peer``
     - not run
     - 74 s to 128 s each, 553 s in all (load 15 to 20)
   * - ``lock_engine_peer_small``
     - not run
     - 4 s
   * - Build of ``tb_bfa_lock_engine_peer``
     - not built
     - 822 s (load 15 to 20)
   * - Build of ``tb_bfa_lock_engine_peer_small``
     - not built
     - 74 s

Most of the build of ``tb_bfa_lock_engine_peer`` is one C++ function of about 150,000 lines,
because Verilator inlines every task of the bench into the initial block that calls it. Built
with ``-O0`` in place of Verilator's default ``-Os`` it took 121 s, but
``lock_engine_peer_directed`` then ran for 440 s instead of 74 s. With ``-O1`` the build took
687 s. The builds therefore keep Verilator's default flags. Verilator refuses to keep a task out
of line when it reads variables of its module, as every task of this bench does.

We did not run the whole of ``make test``, because other work shared the machine. As an
estimate, we scheduled every job of the registry on eight slots in the runner's order, with the
shortest time seen for each run in earlier runs (the median of its bench where none was seen)
and builds of 400 s for the top level, 300 s for the dual-die bench, the measured times above
for the two peer lock engine benches and 120 s for the other unit benches. For the registry and order before these changes the schedule takes 28 minutes, near
the 31 minutes of the last CI run's test stage. After them it takes 16 minutes. In registry
order the new registry would still take 28 minutes, because the Verilator runs of the peer lock
engine would wait behind its build, so most of the gain comes from starting the builds first.

The CI run on the final RTL measured it. Its test stage took 1,264 s (21 minutes) with 163
tests, at a load of 5 to 25 from other work, and the whole ``.ci/run`` took 1,824 s.


Cover points
============

The covergroups sit in the top-level testbench (``dv/top/bfa_tb_coverage.svh``,
``dv/top/sync_coverage.svh`` and the protocol checker ``dv/top/bfa_tb_checker.sv``), and the
dual-die bench adds four of its own (see `Forwarding cover points`_). Verilator
5.052 ignores ``binsof`` and returns 0 from ``get_coverage()``, so every bin is a legal case
written out by name, and a cross is used only where all its combinations are legal. The check
reads the bins from the merged data file.

.. list-table:: Covergroups
   :header-rows: 1
   :widths: 22 78

   * - Covergroup
     - Bins
   * - ``access_cg``
     - Each AXI access class: atomic region, malformed, sync command or status read, refused
       sync access, unmapped.
   * - ``operation_cg``
     - Plain reads and writes by size (1 to 16 bytes) and by burst type.
   * - ``atomic_cg``
     - AtomicStore and AtomicLoad by operation, endianness and size (1 to 8 bytes), 128 bins.
   * - ``compare_cg``
     - AtomicSwap by size, and AtomicCompare by size and placement of the compare value: 2 to
       16 bytes in one beat in the lower or upper half, and 32 bytes in two beats with INCR or
       WRAP. AtomicSwap and AtomicCompare have no endianness in AXI5.
   * - ``snoop_cg``
     - Each legal snoop response to each snoop kind, and each snoop kind against the home's
       record of the line (not held, owner, sharer).
   * - ``memory_race_cg``
     - A snoop answered with data while operations to its line were still queued, followed by
       the re-acquire of the line. A snoop crossing an eviction (RSP_I from the recorded owner,
       or an ACQUIRE_UNIQUE that carries the eviction of a line with a snoop waiting for it). A
       WRITE_CLEAN taken while a snoop of its line is open or after the snoop took the line. A
       two-beat AtomicCompare and a plain write to the same line in flight together.
   * - ``design_review_cg``
     - The design-review cases seen at the coherence and AXI ports: a dirty eviction in an
       ACQUIRE_UNIQUE (DR-01), two partial WRITE_CLEANs of one line within four cycles (DR-02), a
       WRITE_CLEAN right after req was held back (DR-03), a line acquired again soon after its
       eviction (DR-04), an ACQUIRE_UNIQUE for a line the home records as shared (DR-06), a snoop
       parked on queued operations (DR-07), two atomics to one word in flight (DR-08), a
       tracker number reused before the COMP_ACK of its previous use (DR-13), a write burst whose
       first two beats reach a line in consecutive cycles while that line is acquired (DR-20), a
       snoop offered while ack is held back (DR-21), a fill whose line has at least three
       operations waiting (DR-22), an ACQUIRE_UNIQUE within 16 cycles of a snoop answered while
       operations waited on its line (DR-23), an eviction sent while operations executed in
       each of the four cycles before (DR-24), and a snoop taken while a write or atomic has
       waited at its port head since the cycle before (DR-51).
   * - ``w_offer_cg``
     - A W beat offered while no AW owes one, alone and in the cycle of its own AW handshake.
       The checker fails a port that takes such a beat, because a port takes W beats only in a
       cycle after their AW, and these bins show that the stimulus gives it the chance.
   * - ``command_cg``
     - Lock mode by command kind and outcome (granted at once, queued, refused by its deadline,
       released, rejected), with only the legal combinations, and ARRIVE accepted or rejected.
   * - ``error_cg``
     - Each rejection code with each command kind that can raise it at the default
       configuration. Bad thread numbers and bad lock numbers cannot reach the top there.
   * - ``handoff_cg``
     - Hand-offs by lock mode and by the number of expired nodes skipped (none, one, two or
       three, four or more), and hand-offs started by the unlinker.
   * - ``race_cg``
     - The sync races by name, among them a release accepted 3 or 2 cycles before, in, and 2
       cycles after the head waiter's deadline cycle, all 128 threads expiring in one cycle,
       a reset while threads wait, and the second round's cases 1 and 6.
   * - ``sync_review_cg``
     - The sync-side design-review cases: an acquire queued with its deadline at most two cycles
       after S1 (DR-09), a RELEASE in S1 while two hand-offs make visits (DR-10), the unlinker
       removing the node of an acquire held at S0 (DR-11), a reader run woken together (DR-12),
       a rejected RELEASE on a reader-writer lock (DR-14), a RELEASE in the cycle of a walk's
       last visit (DR-30), a node queued during a walk and granted after expired visits (DR-31),
       an ARRIVE held behind its thread's acquire (DR-35), BarrierState read in the cycle after
       an ARRIVE and in the cycle of its release (DR-36), and an error register read in the
       transfer right behind a refused one (DR-37).

Every design-review case has a bin apart from three. DR-05 (an operation in T while its entry
releases) depends on the internal T and K timing and has no effect that the ports show, so no
covergroup observes it. ``top_release_join_race``, the memory pipeline bench and the pipeline
model cover it. DR-32 and DR-38 need a timebase that wraps, which the specification forbids
while the unit is out of reset, so no legal stimulus reaches them. The deadline scheduler's
assertion ``a_timebase_counts`` checks that rule in every test.

Bins judged from the ports stand for their case without proving it. DR-20 counts a burst, not
the two dispatcher acceptances, DR-23 and DR-07 can be hit by the same snoop, and DR-24 counts
an eviction under a full pipeline, not the victim choice itself, which the ports do not show.

AXI5 gives AtomicCompare no endianness, so the race of a two-beat AtomicCompare with a plain
write is covered in both placements of the compare value (INCR and WRAP), and the endianness of
the other atomics is covered by ``atomic_cg``.

Directed tests for cover points
-------------------------------

These tests were added because random traffic reached their cases rarely or never. Each is
checked by the reference models like every other top-level test.

.. list-table:: Directed tests
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus
   * - ``top_compare_write_race``
     - A two-beat AtomicCompare and a plain write to the same line, the write from 4 cycles
       ahead to 12 cycles behind the compare, in both placements and both halves of the line.
   * - ``top_snoop_between_ops``
     - Two to eight operations queued on a missing line, and a snoop 0 to 5 cycles after the
       COMP_ACK of its fill.
   * - ``top_write_clean_snoop``
     - Writes to write-through lines with req held back 75% of the time while the home snoops
       the same lines.
   * - ``top_tracker_reuse``
     - Primary misses only, with ack held back 85% of the time.
   * - ``sync_cover_cases``
     - Commands from a thread asleep on a barrier, hand-offs past two and three expired nodes in
       every mode, a release and an acquire while expired nodes are still linked, a reader run
       with an expired member, and rejected commands whose status write meets a TIMEOUT wake.
   * - ``sync_error_collisions``
     - APB transfers at offsets that are not word aligned, and a rejected sync command whose
       error capture meets that of a refused APB transfer.
   * - ``sync_release_write_at_close``
     - A timed barrier of one closes while APB writes its release time. The write's first access
       cycle runs from six cycles before the closing ARRIVE's acceptance to five cycles after
       it, with the new time later and earlier than a + 3. Then two episodes of a timed barrier
       of one close in consecutive cycles or up to three apart, so the second uses R as the
       first advanced it. Besides the model, the test checks the wake cycles and PSLVERR against
       the rules for a register write meeting a barrier command.
   * - ``sync_walk_insert``
     - A priority waiter queued ahead of the next node of a running hand-off, with its S1 from
       the walk's first visit to five visits later, at the head of the queue and behind expired
       nodes of a higher level, and two waiters queued ahead of the walk in consecutive cycles.
   * - ``sync_walk_join``
     - A waiter joining at the tail of a queue of expired nodes in every mode, from the first
       visit to after the last, and at the tail of a walk that the unlinker started. Random
       rounds vary the queue, the mode, up to three waiters joining during the walk and a second
       walk on another lock.
   * - ``sync_walk_end``
     - Waiters queued around the visit that ends a walk with a grant, at the head of a priority
       lock from three visits before the granting one to two after it, and at the tail in every
       mode.
   * - ``top_burst_to_missing_line``
     - Write bursts of two to four beats to lines the unit does not hold, their W beats back to
       back. The test checks that each burst makes exactly one ACQUIRE_UNIQUE (DR-20).
   * - ``sync_review_cases``
     - A reader's RELEASE around the last visit of a walk that the unlinker started (DR-30),
       BarrierState reads around an ARRIVE and its release (DR-36), error registers read right
       after a refused write (DR-37), and a BarrierConfig write whose first access cycle moves
       across an ARRIVE held behind its thread's acquire (DR-35).

Sync tests from the specification
---------------------------------

These tests aim at sync rules of the interface specification that the other tests reach rarely
or only in one mode. They were written from the specification alone, and the sync reference
model checks every wake, status read, response, register read and hold at S0 in them. Where a
test must reach a case, it fails when the case was not reached.

.. list-table:: Sync tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus
   * - ``sync_storm``
     - Four rounds on six locks (two in each mode) and two barriers, with full memory traffic on
       all four ports. In each round 112 threads acquire with deadlines bunched within three
       cycles of one cycle and release near it, and retry at once after a timeout. Status reads
       of random threads run on every port, and APB writes any mode value to the storm's locks,
       busy or idle. Each barrier gets a new type, count, release time and period between rounds.
   * - ``sync_walk_positions``
     - A release whose walk reaches a waiter one cycle before, in, or one cycle after its
       deadline, with the waiter at queue positions 0 to 5 in every mode (a reader run in
       reader-writer mode). Priority waiters queued at each level while a walk visits its first
       to seventh node, some of them expiring in the cycle of their visit. Acquires and
       ACQUIRE_SHARED with deadlines from one below to three above the timebase of their S1.
   * - ``sync_barrier_phases``
     - A barrier taken through counting, timed, disabled and counting again with its sense kept,
       a period of all ones and of 2^63, timed releases at a + 1 to a + 5, two closed episodes
       with an ARRIVE of the first sense just before, in and after the first release, a closing
       ARRIVE around a BarrierReleaseHigh write, a configuration write while an ARRIVE is held
       behind its thread's acquire, and all 128 threads at one timed barrier, released at R and
       then at the last arrival + 3.
   * - ``sync_busy_edges``
     - APB reads of status words, BarrierState and the release time from one cycle before to
       one after the cycle in which each changes. A LockMode write around the unlinker's removal
       of the last node of a free lock, and one while an acquire of that lock is held at S0.
       Barrier writes in the cycles before, in and after a pending release.
   * - ``sync_same_cycle``
     - The last reader's RELEASE in each cycle around a walk that the unlinker started, a second
       ARRIVE of a thread up to four cycles after its first, a RELEASE held at S0 behind a
       refused RELEASE or a reader's RELEASE while two walks visit, an acquire held at S0 while a
       walk passes over its thread's expired node, an acquire whose S1 meets the visit that
       grants the last node or reader run in every mode, and commands that several checks
       refuse, among them the RELEASE of a held lock by a thread waiting for another.
   * - ``sync_pivot_random``
     - Thirty rounds on one lock of a random mode, each with one or two holders, three to ten
       waiters of random kind and priority, and deadlines, releases, late acquires, a status
       read and a LockMode write placed at random within a few cycles of one pivot cycle.
   * - ``sync_reset_sweep``
     - Reset asserted in each cycle from one before a RELEASE's acceptance to seven after it,
       while its walk passes six expired nodes in each mode and a timed barrier release is
       pending, and the same lock and barrier used again after the reset.
   * - ``sync_walk_positions_high_timebase``, ``sync_timeout_high_timebase``
     - The same tests with the timebase starting just below 2^63, so deadlines and their
       comparisons cross bit 63 during the run.
   * - ``sync_busy_edges_random_start``
     - ``sync_busy_edges`` from a random start state of every flop of ``bfa_top``.

Besides their own seeds, we ran the random sync tests in the simulator on other seeds, and all
of them passed, so no seed was added: ``sync_random`` on ten (two with twice the iterations),
``sync_handoff`` on five, ``sync_reset`` on four, ``sync_modes``, ``sync_barrier``,
``sync_timeout`` and ``sync_cover_cases`` on two or three, and ``sync_storm`` on six with ten
rounds. ``sync_timeout``, ``sync_random``, ``sync_modes``, ``sync_barrier`` and ``sync_storm``
also passed with the timebase starting just below 2^63 or 2^64.

Tests from the interface specification
--------------------------------------

These tests were written from the interface specification alone, for rules that no earlier test
reached or checked. The reference models check them as they check every other test, and each
names the cases it must reach.

.. list-table:: Specification tests
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus
   * - ``top_refused_access``
     - Every plain burst, atomic and sync aperture access that the decode rules refuse, and
       accesses outside both apertures, one of each error code, mixed on all four ports with
       random traffic to the same lines. Plain writes with AWATOP[3:0] not zero, and atomics with
       random strobes.
   * - ``top_long_bursts``
     - INCR bursts of 17 to 256 beats, more than a port's response slots, read and written on
       all four ports while atomics hit the same lines.
   * - ``top_id_order``
     - Two IDs per port for all traffic, so that fast DECERR and SLVERR answers, sync commands and
       status reads share an ID with slow misses from an 80-cycle home.
   * - ``top_page_flip``
     - Page attributes flipped every 30 to 160 cycles under traffic to those pages, with snoops,
       home changes and req held back. An operation stamped more than 4 cycles after a flip
       must follow it.
   * - ``top_page_flip_edge``
     - A page flips while each port sends a write or atomic to its own owned line of that page,
       the data completing from 6 cycles before to 20 cycles after the flip, with a stream of
       single-beat misses keeping the issue stage busy ahead of the hits.
   * - ``top_word_storm``
     - Every atomic type, size, byte order and offset, plain writes and reads, on two words (one
       on a write-through page) from all four ports with no gaps, while the home snoops both
       lines.
   * - ``top_data_not_acquiring``
     - DATA_UNIQUE for a tracker that is not acquiring, with the unit quiet and beside an open
       acquire. The capture is checked, and the open miss must complete on its own data.
   * - ``top_data_duplicate``
     - DATA_UNIQUE again for a tracker whose fill data waits for an ack credit, with ack held
       low behind 120 misses.
   * - ``top_second_snoop``
     - A second snoop to a line one cycle after the first, with the first answer held on ack.
   * - ``top_dirty_evictions``
     - Lines that are only read, hit only by failed compares and empty strobes, written with
       an unchanged value, written through, or dirty when their page turns write-through, then
       evicted by 256 misses. Each eviction must carry the dirty flag the page rules give.
   * - ``top_stalled_port``
     - Each manager in turn holds BREADY and RREADY low for 800 cycles under random memory,
       lock and barrier traffic. The other ports must finish at least 40 transactions each in
       that time.
   * - ``sync_barrier_high``
     - ``sync_barrier`` with the timebase starting 512 cycles below 2^63, so release times
       straddle the top bit of the unsigned compares.
   * - ``mem_random_clear_race``
     - ``mem_random`` with a seed in which an error is stored in an empty record and cleared by
       a write to ErrInfo[31] within its window, so a later read sees its fields with the valid
       bit clear.
   * - ``top_all_pressure``
     - Memory traffic on four ports, lock and barrier threads, rejected and malformed sync
       commands, and back-to-back APB transfers with every kind of refusal, with BREADY, RREADY,
       req, ack and rsp all held back at random.

We ran each of them with ``dv/run_test.sh`` in the simulator and in Verilator on a shared machine
at a load of about 30. ``top_refused_access`` and ``top_second_snoop`` first failed on two design
faults, a refused atomic with AWLEN above 0 that returned one R beat and a second snoop that was
answered, and pass since both were fixed. A simulator run took 5 to 44 s (``top_stalled_port`` the
longest) and a Verilator run 0.4 to 14 s once the shared bench was built. We also ran
``mem_random``, ``mem_reset``, ``mem_snoop_race``, ``sync_regs``, ``top_reset_everywhere``,
``top_tracker_reuse``, ``top_write_clean_snoop`` and ``top_write_through_burst`` in both, and
``mem_smoke``, ``mem_atomics``, ``tb_checker``, ``top_victim_race``, ``top_snoop_hammer``,
``top_compare_meets_write``, ``top_release_join_race``, ``top_snoop_shared_write`` and
``top_fill_replay_next_word`` in the simulator, against the changed home model, memory model
and protocol checker. All passed. The rest of the suite was not run.

Snoop storm
-----------

``top_snoop_storm`` checks the rules of Coherence, Progress under snoops, in the interface
specification with a home that snoops in every cycle that its rules allow. The home offers a new
snoop in the cycle after each handshake, to a line with no open transaction and with a snoop
number not in use. About half of the snoops go to lines that the ports have acquired and the
rest to 96 lines that no port uses, and about half are SNP_SHARED. All four ports keep eight transactions each in
flight: plain accesses and every atomic type, as hits and secondary misses on nine hot lines and
as primary misses on 360 cold lines, on write-back pages and on three write-through pages. The
home answers each acquire after 20 cycles and never holds req or ack back. The ports stop
issuing after 5,000 cycles of the storm, and the storm goes on until every transaction has been
answered, so a unit that lets snoops starve operations never ends it, and the cycle watchdog
(40,000 cycles) fails the run.

Besides the reference model, the test checks these rules while the home keeps req and ack
ready:

- Every operation executes (``u_mem_pipe.resp_valid_o`` with its tag) by cycle
  t + (Q + 1) x (H + G), with G = 3,288. Q is counted from the acceptance and execution points.
  H is the home's longest own time for DATA_UNIQUE so far, acquires not yet answered included,
  without the cycles in which a snoop of the line is open. An operation that passes its bound
  fails the run at once, executed or not. The beats of a write burst share a tag, so each
  execution is given the waiting beat of its tag whose bound ends first.
- Every snoop is answered on ack within 172 cycles (2 x ``num_lines`` + ``ack_queue_depth`` +
  36) of its handshake on snp.
- The snoop input (``u_mem_pipe.snoop_valid_i && u_mem_pipe.snoop_ready_o``) takes no snoop in
  a cycle that starts with a snoop in T and an operation in the D queue. The bench knows only a
  floor on the D queue. An operation accepted in cycle c is there at the start of c + 1, a cycle
  in which a port offers and no port is ready starts with two, and T takes at most one
  operation per cycle and none while a snoop holds it.
- At most 10 snoops are open at the unit.

``top_snoop_storm_ack_held`` runs the same test with every snoop to the ports' lines and with
ack held back in half of the cycles. The progress bound and the answer time do not apply there,
so the test checks that every transaction completes, with the reference model, the snoop input's
limit and the count of open snoops. It aims at fills that need the last free ack entry while
snoops hold the others, but the ports do not show whether that case was reached.

The specification bounds the wait from acceptance on, and gives no bound for the wait between a
port queue and the dispatcher, so the test prints that wait without checking it. It also prints
how many snoops the unit took, which is not a target.

.. list-table:: Figures of ``top_snoop_storm`` in the simulator (``make test``)
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Measured
   * - Snoops taken at the port, per cycle of the storm
     - 0.502 (2,584 in 5,147 cycles)
   * - Operations accepted by the dispatcher, per cycle of the storm
     - 0.460
   * - Longest wait from acceptance to execution
     - 172 cycles, 0.011 of its bound
   * - Longest wait from a port queue to acceptance
     - 37 cycles
   * - Longest time from a snoop to its answer
     - 19 cycles
   * - Most snoops open at the unit
     - 9

On the design before the snoop input's limit was built, the test fails on that limit early
in the storm and stops at its 50th error. An earlier form of the test, with G then
3,112 and no limit on errors, also found seven operations past their bound there, and the
watchdog ended that run after 40,000 cycles.

Semaphores and condition variables
==================================

The sync reference model (``dv/top/sync_model.svh``) was extended from the interface
specification by verifiers who did not read the lock engine's RTL. It predicts the semaphore
count and every LockCount read, the acceptance cycle of each command under the new holds (mutex
read, moves, the second WAIT cycle, requeues, semaphore posts and the walker count), the exact
wake cycle of semaphore posts (t + 4 + k), moves and requeue grants (t + 6 + k for a SIGNAL onto
a free mutex) and of timeouts anywhere along a move, the new error codes, and the LockMode fields
with their Busy and BadValue rules. The thread models clear their wake-pending bit before WAIT,
and read TIMEOUT after a WAIT with no wake as a refused WAIT that still holds the mutex.

Directed tests check cycles computed by hand from the specification as well as the model's
checks.

.. list-table:: Directed tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Cases
   * - ``sync_cv_semaphore``
     - Both alternatives of the example in the specification, CV-01 with LockCount read in
       every cycle, the count at 65,535 and CountOverflow, the count Busy rule
   * - ``sync_cv_wait``
     - SIGNAL and BROADCAST onto free and held mutexes, ACQUIRE and ARRIVE held in requeue
       cycles, the mutex-read and second-WAIT-cycle holds, WAIT right behind its own BROADCAST,
       CV-02 with and without B held back, CV-03 (D zero to four cycles after acceptance)
   * - ``sync_cv_deadline``
     - SIGNAL from D - 5 to D + 3 against the head waiter's deadline, with expiry in the
       requeue slot
   * - ``sync_cv_review``
     - CV-04 (walkers full with a SIGNAL and an unlinker start), the unlinker in a WAIT's first
       S1 cycle, CV-05 (ARRIVE one and two cycles behind a WAIT)
   * - ``sync_cv_registers``
     - Every wrong-mode rejection, the count and condition-variable Busy rules, LockMode writes
       in every cycle around a move, BadValue, the field layout
   * - ``sync_wait_busy_cycles``
     - LockMode writes in each S1 cycle of refused, rejected and queued WAITs
   * - ``sync_cv_unlinker``
     - Unlinker candidates around a moved node's requeue S1 (CV-08) and a WAIT held by its own
       expired node (CV-12)
   * - ``sync_cv_reject_capture``
     - Every wrong-mode and not-holder rejection of the error table and CountOverflow, each
       checked for SLVERR, status ERROR and the error capture (class, code, source, address,
       ErrStatus and ErrCount), which is cleared after each
   * - ``sync_cv_busy_capture``
     - LockMode writes refused with PSLVERR and a CONFIG capture for a semaphore count off its
       initial value, a condition variable with a waiter and its free mutex, and in each cycle
       where the Busy rule starts or ends: a semaphore post's walk (busy to t + 2), a SIGNAL's
       move and requeue (CV-07, busy to s + 4) and an ACQUIRE's count change (CV-09)
   * - ``sync_cv_timeout_edges``
     - A semaphore post from D - 4 to D + 2 against its head waiter's deadline, a moved node
       that expires on the queue of a held FIFO or priority mutex with the holder's RELEASE from
       D - 4 to D + 60, the moved thread's own ARRIVE two to four cycles after the SIGNAL (CV-06),
       and the unlinker in a WAIT's second S1 cycle (CV-13)
   * - ``sync_cv_broadcast_arrivals``
     - BROADCAST over 127 waiters onto a free mutex, with the first moved thread's second WAIT
       and the broadcaster's WAIT on another condition variable held to s + 130 and s + 132, and
       the 126 grants in FIFO order
   * - ``sync_cv_reset_first_cycle``
     - Three resets with threads asleep on a condition variable, on a semaphore and in a
       BROADCAST's requeues. In the first cycle after each, a command or status read on every
       port and an APB transfer (a status read, a LockMode write, an ErrInfo read). ``wake_o``
       is all ones in that cycle and zero in the next, and every status word reads RESET.

The scenario and random tests run thread models that follow the wake-pending rule and keep
their own record of mutex holders and semaphore units.

- ``sync_semaphore_traffic``: a semaphore posted and taken by many threads while all four ports
  run memory traffic.
- ``sync_producer_consumer`` (and ``_2`` with another quota): producer and consumer pairs on
  condition variables over contended mutexes in FIFO and priority mode, with a shared FIFO count
  that must stay within its bounds.
- ``sync_broadcast_waiters``: BROADCAST over 127 waiters while further WAITs arrive.
- ``sync_sleeper_reset``: reset while threads sleep on a condition variable, on a semaphore and
  in a requeue.
- ``sync_post_timing``: semaphore posts and SIGNALs with k expired nodes ahead, measured against
  t + 4 + k and t + 6 + k.
- ``sync_five_mode_random`` (three seeds and settings): all commands over all five modes with
  deadlines, priorities, rejected commands and mode writes.

In the runs of these tests, semaphore posts woke their waiters at exactly t + 4 + k for k from 0
to 5, and SIGNALs at exactly t + 6 + k for k from 0 to 3. Under memory traffic, 529 post
hand-offs were all on target, but k reached only 1 there. One five-mode run had 1,915
hand-offs, 670 timeouts and 60 barrier wakes, none off its cycle. These figures come from the
test logs of the verifiers' runs on the integrated design. Longer walks under traffic are
measured by ``sync_traffic_walks`` (see Long walks under memory traffic).

The covergroup ``cv_race_cg`` in ``dv/top/sync_coverage.svh`` has a bin for each race of the new
commands (a command meeting a walk or a move on its lock, SIGNAL meeting a timeout, a semaphore
post whose first visit falls on the head waiter's deadline, a node expiring in the requeue slot
or on the mutex's queue after it was queued live, WAIT behind a move, a post during a walk,
counts 0 and 65,535, the Busy cases and resets), and the command and rejection bins of the sync
covergroups take the three-bit kind and all five modes.

Long walks under memory traffic
-------------------------------

``sync_traffic_walks`` measures walks over several expired nodes while all four ports carry
the memory traffic of ``sync_handoff`` (eight transactions outstanding on each port, plain
accesses and atomics, four in five of them to 12 hot lines and the rest to 120 cold lines that
miss), and the commands that start the walks use the same ports. Each of its 20 rounds takes fresh locks and lets the expired
nodes of every case expire within two cycles of one cycle D:

- a FIFO lock and a priority lock, each held by one thread, with 4 to 7 expired nodes ahead of
  two live waiters (on the priority lock the expired nodes are at levels 1 to 3 and the live
  ones at 0 or 1)
- a reader-writer lock held by a writer, with 2 to 5 expired writers ahead of a run of two live
  readers, which in about three rounds of four also holds an expired reader
- a semaphore at count 0 with 5 to 8 expired nodes ahead of two live ones, posted twice from
  one port, the second post up to three cycles after the first so that it is held while the
  first walk visits
- a condition variable on a free FIFO mutex with 3 to 6 expired waiters ahead of two live ones,
  signalled twice
- a condition variable on a free priority mutex with 3 to 5 expired waiters ahead of three live
  ones, broadcast once

The expired nodes are queued before the live ones, and each walk is started by a command sent
between D - 8 and D, so most are accepted after D and visit every expired node, and a few meet
the head's deadline. The unlinker would remove the expired nodes before late commands arrive,
so 64 threads with lower numbers queue on another lock with deadline D - 2, and the unlinker,
which takes the lowest-numbered candidate, spends its first 64 cycles on them.

A sync command queued behind writes whose beats the unit holds back can take over a hundred
cycles to reach the lock engine. The test therefore sends each walk's command on a port with
no request waiting for its AW or W handshake when one turns up within 12 cycles, and
otherwise on the port with the fewest. The memory traffic keeps its eight transactions per
port throughout. In the runs below the commands took 39 and 40 cycles on average and at most
117 and 182 from their port to acceptance, and about two of three were sent behind a queue.

The scoreboard checks the cycle of every wake against the reference model, and the status
that each thread reads after its wake against the model's status word. The test sorts every
hand-off that the scoreboard timed by kind and prints, for each kind, how many woke on target
and the range of k. It fails when a kind reaches its k fewer than three times (k of 5 for posts
and for FIFO and priority hand-offs, and 3 for reader runs and for SIGNAL and BROADCAST moves).
A move counts when the moved node is granted at its requeue (t + 6 + k). The node of the
second SIGNAL and the other nodes of a BROADCAST queue on the held mutex and count as mutex
hand-offs (t + 4 + k). The second hand-off on the FIFO and priority locks comes after the
unlinker has removed the expired nodes, so half of their hand-offs have k = 0.

.. list-table:: Figures of ``sync_traffic_walks`` (``make test``)
   :header-rows: 1
   :widths: 22 14 32 32

   * - Kind
     - Required
     - Simulator
     - Verilator
   * - Semaphore posts
     - k of 5 or more, three times
     - 40 of 40 on target, k 0 to 8, k of 5 or more in 33
     - 40 of 40 on target, k 0 to 8, k of 5 or more in 34
   * - FIFO hand-offs
     - k of 5 or more, three times
     - 40 of 40 on target, k 0 to 7, k of 5 or more in 10
     - 40 of 40 on target, k 0 to 7, k of 5 or more in 12
   * - Priority hand-offs
     - k of 5 or more, three times
     - 40 of 40 on target, k 0 to 7, k of 5 or more in 14
     - 40 of 40 on target, k 0 to 7, k of 5 or more in 13
   * - Reader runs (one wake per reader)
     - k of 3 or more, three times
     - 40 of 40 on target, k 0 to 5, k of 3 or more in 26
     - 40 of 40 on target, k 0 to 5, k of 3 or more in 22
   * - SIGNAL moves
     - k of 3 or more, three times
     - 21 of 21 on target, k 0 to 6, k of 3 or more in 18
     - 22 of 22 on target, k 0 to 6, k of 3 or more in 19
   * - BROADCAST moves
     - k of 3 or more, three times
     - 20 of 20 on target, k 0 to 5, k of 3 or more in 16
     - 20 of 20 on target, k 0 to 5, k of 3 or more in 13
   * - Mutex hand-offs
     - no k
     - 168 of 168 on target, k 0
     - 178 of 178 on target, k 0 to 1

Across the run the scoreboard checked 2,269 wakes in the simulator and 2,293 in Verilator,
1,899 and 1,913 of them timeouts, alongside about 13,000 memory transactions. The simulator
run also timed one writer hand-off on the reader-writer lock, on target. No hand-off was started
by the unlinker. On a shared machine at a load of about 13, a run took 16 s in the simulator,
compile included, and 30 s in Verilator once the bench was built.

We checked that the test fails on planted faults, each in a copy of the repository, with
``dv/run_test.sh sim sync_traffic_walks``:

- A model that expects every hand-off grant one cycle later fails at the first grant and stops
  at its 50th error.
- A model that expects a post one cycle later only when its walk made five or more visits
  before the grant fails at the first such post. ``sync_semaphore_traffic`` passes on the same
  copy, because its posts never pass more than one expired node.
- A model that expects a move grant one cycle later only after three or more visits fails at
  the first such SIGNAL.
- A bench whose nodes expire 2,000 cycles after D fails on the k of every kind and on the
  missed case ``move_skipped_expired``.

No fault was planted in the RTL, because the test was written without reading it.

Peer nodes in the lock engine
=============================

The lock engine works in node space. Own thread n is node n, and thread t of the peer die is
node num_threads + t. The lock engine bench (``dv/unit/lock``) and its model count nodes in the
same way, and the bench sends every node past the own threads as a command with the peer bit
set, so peer nodes are checked exactly as own ones. At a single-die configuration the bench
sends the same commands as before.

``tb_bfa_lock_engine_peer`` runs the bench at two configurations side by side, the dual-die
sizes (``dual``, 128 own and 128 peer threads, 256 locks) and the proof sizes with 8 peer
threads (``small_peer``, 16 nodes, 4 locks). At the dual-die sizes one Verilator run of the
whole sequence passed the 600 s limit of ``dv/run_test.sh`` on a loaded machine, so the
sequence is split into six tests of one build, each taking one part with ``+part``. A run
without ``+part`` takes the whole sequence of both configurations in its old order, as
``lock_engine`` does at the single-die sizes. In each part the small configuration is idle, and
its clock and cycle loop are stopped. ``lock_engine_peer_small`` runs the small configuration
alone in a top of its own (``tb_bfa_lock_engine_peer_small``), because Verilator evaluates the
logic of an idle dual-die engine in every cycle, and beside it the small run took as long as a
dual-die part.

.. list-table:: Parts of the peer lock engine bench (simulator runs of ``make test``)
   :header-rows: 1
   :widths: 26 12 44 18

   * - Test
     - Build
     - Traffic
     - Checks and cycles
   * - ``lock_engine_peer_directed``
     - ``dual``
     - Every directed case of ``lock_engine``, then peer and own threads of one number on one
       lock, hand-offs both ways between the sets, an expired peer node skipped ahead of an
       own waiter, and the bit-15 and clean-up cases below. 256 timeout wakes in one cycle.
     - 38,022 in 9,336
   * - ``lock_engine_peer_random_a``
     - ``dual``
     - Random phases 0 to 3 (24 threads on 4 locks)
     - 73,178 in 16,505
   * - ``lock_engine_peer_random_b``
     - ``dual``
     - Random phases 4 and 5 (24 threads on 4 locks) and 6 (128 threads on 2 locks)
     - 58,318 in 12,767
   * - ``lock_engine_peer_burst``
     - ``dual``
     - Random phases 7 to 10, with deadline bursts on 64 threads
     - 54,442 in 12,726
   * - ``lock_engine_peer_nodes``
     - ``dual``
     - Random phases 11 to 14 over all 256 nodes
     - 60,470 in 14,119
   * - ``lock_engine_peer_bit15``
     - ``dual``
     - Random traffic with bit-15 commands, peer-busy bits, link changes and peer falls
     - 77,583 in 17,916
   * - ``lock_engine_peer_small``
     - ``small_peer`` alone
     - Random traffic over both sets, with thread numbers out of range, then random traffic with
       bit-15 commands and peer falls
     - 223,109 in 50,381

The seven tests hold every case and phase of the whole sequence and run the same checks in
every cycle. The six dual-die parts differ from it in three ways:

- Each random part starts from reset, not from the state that the cases before it left. Every
  random phase already begins with fresh lock modes and ends with every lock released.
- The events that the run must reach are checked in ``lock_engine_peer_directed`` alone, which
  reaches every one of them. The random parts have no list of events. In Verilator
  ``lock_engine_peer_bit15`` revoked 3 holders and no reader, where the simulator's run revoked
  7 holders and 3 readers.
- A part needs at least 20,000 checks, where the whole sequence needed 60,000.

The whole sequence made 357,030 checks in 82,725 cycles at the dual-die sizes, and the six
dual-die parts together make 362,013 checks in 83,369 cycles in the simulator.

We checked that the whole sequence, before it was split, fails on two faults planted in copies
of ``rtl/``, with ``dv/run_test.sh -r COPY sim lock_engine_peer``:

- A peer command decoded to the own node of its thread number fails at cycle 27.
- A status write that names the thread number in place of the node fails at cycle 11.

Both cycles lie in the first directed case, which is now in ``lock_engine_peer_directed``. These
faults and the four below were not planted again in the parts.

Bit-15 commands and the home clean-up
-------------------------------------

The bench drives the link's inputs of the lock engine itself (peer-busy bits, link up and the
peer-down flag) and its model follows the requester and home clean-up rules of the
specification. A bit-15 command is checked at S1 against the model's outcome: passed to the link
with the command unchanged, or rejected with done, status word and capture. The model predicts
the cycles g and e of each clean-up from its own state. The revoke slot's ready cycle is not
specified, so the bench takes each offered revocation from ``u_lock_engine.revoke_valid`` and
``u_lock_engine.revoke``, as the dual-die testbench will, and the model checks it. It must be
the lowest lock with a peer hold, and on it the peer holder or the lowest peer reader. It must
come within ``num_locks`` cycles, and ``revoke_ready`` must match the RELEASE holds. The model
then runs it as a RELEASE, and the wakes that it lets in are checked for t + 4 + k from its
acceptance.

The directed cases are:

- every command kind passed to the link, and the three requester checks (a thread waiting
  locally, a peer-busy thread, the link down), with a local command of a peer-busy thread
  rejected and then granted once the bit clears,
- one S1 cycle, with a local command accepted right behind a bit-15 WAIT, a bit-15 command held
  through a local WAIT's second cycle, and two bit-15 commands accepted while three walks hold
  every local RELEASE,
- a peer fall with peer holders, peer readers on two reader-writer locks, peer and local nodes
  queued on exclusive, priority and reader-writer locks and on a condition variable, a
  forwarded ACQUIRE granted at once in its S1 after the flag and a forwarded RELEASE dropped at
  S0,
- a BROADCAST over two peer and two local waiters with a peer holder on the mutex and two walks
  running, with the fall in three places of the move and local commands on the lane during the
  clean-up.

The random phases send bit-15 commands of any kind, flip peer-busy bits and the link, and
raise a peer fall about every 250 cycles, so clean-ups meet every kind of traffic.
``lock_engine_peer_directed`` fails when one of these events is never reached in its run, and
``lock_engine_peer_small`` when one of them other than the last is missed: each requester check,
a dropped forwarded command, a started and an ended clean-up, a holder and a reader revoked, a
hand-off started by a revocation, a lane command held for a revocation, and a peer node unlinked
ahead of a local one.

We checked that the whole sequence fails on faults planted in copies of ``rtl/``, with
``dv/run_test.sh -r COPY sim lock_engine_peer``. The two directed cases named below are now in
``lock_engine_peer_directed``, and ``small_peer`` runs in ``lock_engine_peer_small``.

- A local command of a peer-busy thread let through the S1 checks fails at cycle 37,044 of
  ``small_peer``.
- A walker that does not apply the peer-down flag at its visit grants a peer node in the first
  cycle of the flag and fails ``a_no_peer_grant_while_down`` in the directed clean-up case. The
  random traffic alone did not reach this fault, which is why that case visits a live peer node
  in exactly that cycle.
- An unlinker that takes the lowest candidate during a clean-up, local or peer, fails
  ``a_peer_candidate_first`` and the busy bits at cycle 38,121 of ``small_peer``.
- A revoke slot that ignores the walker guarantee takes S0 in the directed case that offers a
  revocation beside three walks and fails on ``cmd_ready`` and ``revoke_take``. Before that case
  was added, this fault survived the bench.

``barrier_peer`` runs the barrier bench at ``BfaDualDieCfg``. Its model adds the one-cycle hold
of an ARRIVE behind a bit-15 ACQUIRE, ACQUIRE_SHARED or WAIT of the same thread and the
peer-busy rejection, with directed cases for each kind (queued at the peer and not), no hold
behind a bit-15 RELEASE, SIGNAL or BROADCAST or another thread's command, and a quarter of the
random lock commands sent with bit 15.

Link unit bench
===============

The link unit has a bench of its own (``dv/unit/peer_link``), because the top-level dual-die
tests reach its corner cases only rarely. Two units at ``BfaDualDieCfg`` face each other through
an adapter model with one fixed latency L on every signal, and the bench plays both lock
engines, the lanes, the ports and the thread status around them. ``peer_link`` runs with L = 3
and ``peer_link_l9`` with L = 9, both under the configuration's ``link_latency`` of 16.

The model is written from `Lock forwarding between dies` of the interface specification. It
predicts in every cycle the two levels, the link-up state and the peer-down flag of each side,
whether a forward-table entry is free, every peer-busy bit and every bit of the wake vector
handed to the thread status, including the clean-up pulses in f + 2. It also checks:

- that each answer taken on fwd rsp belongs to a message that its requester still has open, with
  the tag it was sent with, and that it becomes the port's done or read answer in the next cycle
- that forwarded commands leave in S1 order with their fields, and that a read takes an entry
  exactly when the lane and older reads leave one free. Reads are ordered by the stamp that the
  port gives them, and some carry the stamp of an AR up to three cycles before they show, as a
  read that waited behind another at its port does
- the home's intake (presence, order, fields and stamp h + 1), the answer FIFO's contents and the
  S1 order of command answers, and that both are emptied when the flag is set
- one SLVERR answer for every entry open at a requester's clean-up, no read taken while the
  link is down (the bench withdraws such a read, as its port does), and one PEER capture per
  setting of the flag with the count of those answers
- that no home runs a command that its requester has already answered or lost, except the ones
  accepted before the home saw the requester's alive fall, and that no clean-up answers a
  command that the home's current life has run.

Each message carries a bench-side id through the adapter model, which is how the last two checks
tell a stale message from a current one. The adapter drops what is in flight while either
side's alive is low, and in two phases it learns of a reset only from the levels it carries, so
messages then reach a unit whose link is down and are dropped there.

The phases run random traffic both ways with backpressure on both channels, fwd rsp held low at
one side for 300 cycles with many bit-15 commands (no free entry, early wakes, a full answer
FIFO), a home reset and a requester reset shorter than L, two resets of one side within 2L,
a reset longer than 12L, one-cycle resets under the late adapter and sixteen random rounds of
resets of either side. The run fails unless it has seen no free entry, a peer wake before its
answer, a WAITING answer before its wake, a clean-up with open entries, a read withdrawn while
the link is down, a full answer FIFO, a message dropped while the link is down and at least five link-ups
after resets at each side.

We checked by hand on copies of the RTL that the bench fails on a requester that forgets a
wake before its answer, on the alive hold of the earlier specification (two cycles), and on an
answer FIFO that the flag does not empty. A copy whose link-up rule counts the peer's low ready
also before its own alive rose passes: with the alive hold, the peer's ready is always seen low
again after alive rises, so we found no sequence that tells the two rules apart.

Lock forwarding between two dies
================================

The dual-die bench (``dv/dual``, top ``tb_dual``) runs two ``bfa_top`` instances at
``BfaDualDieCfg``. Each die has its own clock, in phase with the other, its own reset, its own
four AXI managers and home model, and its own APB driver, and both see one timebase. Each die
keeps the whole single-die environment, so its memory model, sync model and scoreboard run as in
``tb_top``. The dual-die tests pass in the simulator and in Verilator.

A flag that a test sets for workers it has forked must be a member of the test object, not a
local variable of ``body()``. Verilator gives a forked process its own copy of a local that only
the parent writes, so workers that poll such a local never see it change. Before the stop flags
of ``dual_revoke_lane``, ``dual_double_home_reset`` and ``dual_double_requester_reset`` were made
members, their workers never stopped in Verilator and each run passed the 600 s limit, while the
simulator ran them in seconds. A pattern search of ``dv/`` for other locals read by a forked
process and written later by its parent found none.

The die-to-die adapter is a bench module. Each direction is in order with the latency L given
by ``+link_latency`` (3 unless set), fwd req and fwd rsp carry seeded random backpressure toward
the sender, and fwd wake and the two levels cross after L cycles without backpressure. While
either side's alive is low the adapter drops every message and wake in flight. Tests can also
hold one side's fwd req or fwd rsp ready low.

Link checks
-----------

``dual_link_checker`` is bound to each die's link ports.

.. list-table:: Link checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Fails when
   * - ``link_known_a``
     - a link output is unknown out of reset
   * - ``link_quiet_in_reset_a``
     - a valid, ready or level output is not low in reset
   * - ``link_ready_alive_a``
     - ready is high without alive
   * - ``req_held_a``, ``rsp_held_a``
     - an offered message is dropped or changes before its handshake while both readies are
       high, which is when the specification lets the sender withdraw it
   * - ``link_takes_all_a``
     - fwd req or fwd rsp ready is low after the first cycle out of reset
   * - ``req_tag_a``
     - a tag is at or above F
   * - ``requester_credit_a``
     - more than F messages are open at the requester
   * - ``answer_fifo_a``, ``answer_without_command_a``
     - the home owes more than F answers, or sends one that nothing asked for

Package model
-------------

The package model (``dv/dual/dual_model.svh``) sits on top of the two sync models. Each die's
sync model holds both node sets, with node ``num_threads + t`` for peer thread t, and runs the
fifth source of the sync lane, the bit-15 commands at the requester's S0 and S1, the forward
table, the peer-busy bits, the peer-node drop and the revocations. The package model takes the
link handshakes and levels from the ports and does the rest:

- it matches each fwd req to the command that the requester's S1 passed on, in S1 order, and
  each message taken at the home to the one in flight, and enters forwarded commands into the
  home's lane with stamp h + 1,
- it checks each answer against the status word and error that the home's S1 gave, and makes
  the requester's done and B follow the answer,
- it checks ``fwd_wake_o`` of each home in every cycle, one cycle after the local wake of each
  peer node, and expects the requester's ``wake_o`` one cycle after ``fwd_wake_i``, which
  together give L + 2 after the local cycle,
- it gives each port's offered bit-15 status read its forward-table entry after the lane's,
  and predicts its R word, RESET or the SLVERR of a clean-up,
- it checks ``link_alive_o`` and ``link_ready_o`` in every cycle and LinkStatus at every read,
  keeps the link-up state of each die, and runs both clean-ups from the fall of the peer's alive: the SLVERR answers and the
  wakes of peer-busy threads in f + 2 at the requester, and the flag, the intake and answer flush,
  the node drop, the RESET words at g, the revocations and the end e at the home.

The revocations are taken from the revoke-slot observation point, whose cycles the
specification does not predict. The model checks their order and holds, and fails a clean-up
whose next revocation is not accepted within ``num_locks`` cycles.

Tests
-----

.. list-table:: Dual-die tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus
   * - ``dual_smoke``
     - LinkStatus of both dies, a bit-15 ACQUIRE granted at once, the word read through bit 15 and
       over the home's APB, and its RELEASE, in both directions
   * - ``dual_handoff_chain``
     - FIFO and priority hand-off chains and a reader run with members of both dies, every wake
       at its exact cycle
   * - ``dual_peer_modes``
     - Semaphore units handed from a peer holder to a peer and a local waiter, and WAITs of both
       dies moved by SIGNAL and BROADCAST and granted through their mutex
   * - ``dual_timeout_peer``
     - One peer waiter timing out at D + 2 + L + 2, then all 128 threads of die A timing out
       together at die B
   * - ``dual_one_wait``
     - A peer-busy thread refused locally, at the barrier unit and for a second bit-15 command,
       and a locally waiting thread refused for bit-15 commands, in both directions
   * - ``dual_arrive_refused``
     - ARRIVE with bit 15 refused as a malformed write, with both barriers left as they were
   * - ``dual_answer_state``
     - Review cases LF-01 and LF-15: bit-15 ACQUIREs from peer threads 0 and 127, ACQUIREs
       granted at once, queued and refused at once, each followed by a local and a bit-15
       command, and a WAITING answer held on fwd rsp until after its peer wake
   * - ``dual_requester_reset``
     - Review case LF-02: requester resets at eight offsets while its forwarded commands meet a
       release and a walk at the home, with a revoked hold
   * - ``dual_short_reset``
     - Review cases LF-03 and LF-06: resets shorter than L and back-to-back resets of each side
       under memory traffic, with bit-15 commands in every cycle around each reset and
       LinkStatus of the other side read throughout, then forwarding both ways
   * - ``dual_rsp_stall``
     - Review case LF-04: fwd rsp held low for 400 cycles with twelve bit-15 commands waiting
       for eight entries, while local hand-offs at the same home run
   * - ``dual_revoke_broadcast``
     - Review case LF-05: a requester reset during a BROADCAST over waiters of both dies, with
       peer holds to revoke
   * - ``dual_long_reset``
     - Review case LF-07: each die held in reset for more than ten times L while the other's
       threads sleep on its locks
   * - ``dual_table_full_both``
     - Review case LF-08: both forward tables full of bit-15 commands, with and without a stall
       of fwd rsp, while local hand-offs run on both dies
   * - ``dual_busy_answer_order``
     - Review case LF-09: a thread's IDLE answer taken while the WAITING answer of its next
       bit-15 command is held, then local ACQUIREs of the thread
   * - ``dual_cleanup_remembered_wake``
     - Review case LF-10: a home reset while a remembered peer wake waits for its answer and
       while a WAITING answer waits for its wake
   * - ``dual_revoke_lane``
     - Review case LF-11: a peer reset with holds to revoke while local commands are presented
       in every cycle
   * - ``dual_peer_holds``
     - Review case LF-12: each bit-15 kind followed in the next cycle by each local kind on the
       same index
   * - ``dual_thread_edges``
     - Review case LF-13: thread 127 of both dies forwarding, waiting, timing out and reading
   * - ``dual_cleanup_s1_edges``
     - Review case LF-14: bit-15 commands and reads around the cycle in which the requester sees
       the home's reset, at eight offsets
   * - ``dual_status_read_link_change``
     - Review case LF-16: bit-15 status reads in every cycle around a reset of the peer
   * - ``dual_cleanup_unlinker``
     - Review case LF-17: a peer reset under a stream of expiring local nodes
   * - ``dual_lane_stamp_wrap``
     - Bit-15 heads at two ports of die A held for more than 32,768 cycles behind a full
       forward table, then local commands queued on the other ports as the answers return. Both
       heads are capped and go first, port 0 and then port 2 (review case LN-01).
   * - ``dual_lane_capped_rotation``
     - Review cases LN-02 and LN-03: capped bit-15 heads at ports 0 and 1 of die A, with one
       entry freed at a time, go in turn (threads 20, 21, 22, 23), and a local command on port 2
       passes them while no entry is free
   * - ``dual_double_home_reset``, ``dual_double_requester_reset``
     - Review case LF-18: two resets of one die within 2L cycles under bit-15 traffic, at
       L = 16
   * - ``dual_forward_cases``
     - Bit-15 commands with each outcome that their lock mode has at the home (an ACQUIRE of a
       held lock, try-locks refused on priority, reader-writer and semaphore locks, a semaphore
       post, a WAIT rejected and one refused with the mutex kept, SIGNAL and BROADCAST without
       waiters), then every kind and a status read sent while the link is down after a home
       reset, and again with their answers held at a home that resets. Then a home reset after
       two of four revocations, a reset of the home and of the requester right after a peer
       wake left the home, and requester resets starting one to four cycles after a fwd req handshake
   * - ``dual_down_reads``
     - Review cases SR-01 and LD-02: bit-15 status reads on all four ports of die A in every
       cycle in which ARREADY is high, up to 12 open per port, across eight resets of die B of 2
       to 8 cycles, each after the link is up again. Before each reset die B holds its answers
       for 2L + 30 cycles, so that reads wait for an entry at every port when the link goes down,
       which the test checks. Every read that finds the link down or still waits when it goes
       down must return zero with RRESP OKAY and never leave on fwd req.
   * - ``dual_down_read_alone``
     - Review case LD-01: die B held in reset for 3,000 cycles. A bit-15 status read of port 1
       alone, and then one ten cycles after port 0 has started a bit-15 status read in every
       cycle, which it keeps up for 1,000 cycles more. Both return zero with RRESP OKAY, with the
       same number of cycles from AR to R.
   * - ``dual_random``
     - 48 threads of both dies working on the locks of both homes (FIFO, priority,
       reader-writer and a semaphore of two units) with memory traffic on all eight ports and
       random link backpressure

``dual_smoke``, ``dual_handoff_chain``, ``dual_peer_modes``, ``dual_timeout_peer``,
``dual_one_wait`` and ``dual_random`` run at L = 3 and again at L = 9 (the ``_l9`` entries). ``dual_requester_reset`` and
``dual_short_reset`` run at L = 9, so that resets shorter than L are reached, and the others at L = 3.
``dual_forward_cases`` also runs at L = 1 (``dual_forward_cases_l1``), and ``dual_down_reads`` at L = 8
(``dual_down_reads_l8``).

Forwarding cover points
-----------------------

The dual-die bench samples four covergroups (``dv/dual/dual_coverage.svh``) once per cycle, after
the package model has taken the cycle. They read the link ports, the forward tables and answers
that the package model matched to them, and each die's sync model. Every bin is a case that the
specification allows, and its name says which. As in the top-level groups, each bin is written out
by name and only the link-state cross is a ``cross``, because all its combinations are legal.

.. list-table:: Forwarding covergroups
   :header-rows: 1
   :widths: 22 78

   * - Covergroup
     - Bins
   * - ``forward_cg``
     - Each bit-15 command kind by the lock mode at its home and the outcome that its answer
       carries (granted at once, queued, refused by its deadline, released or signalled, rejected
       at the home), with only the combinations that the mode allows. Each kind rejected with
       SyncErrPeerDown at the requester and each kind answered SLVERR by the requester's clean-up,
       which the PEER capture counts under SyncErrPeerReset. ACQUIRE and RELEASE rejected at the
       requester for a waiting or peer-busy thread. A bit-15 status read answered by the home,
       returning RESET because the link was down, and answered SLVERR by the clean-up.
   * - ``link_state_cg``
     - Each die in reset, with alive still low after reset, alive without ready, with its
       peer-down flag set, ready without the link up, and up, crossed with the die.
   * - ``link_event_cg``
     - The link coming up after the first reset, after the die's own reset and after the peer's
       reset. A home reset seen by a requester with forward-table entries open, and a requester
       reset seen by a home that holds peer nodes or holds. A reset shorter than L, a reset
       that starts before the link is back up at both dies after the previous one, and a reset
       of a die whose own peer-down flag is set.
   * - ``peer_race_cg``
     - The clean-up races: an entry answered by the clean-up, among them one whose S1 was in the
       cycle f of the fall, and a command rejected with SyncErrPeerDown at S1 in f + 1. A
       peer-busy thread woken by the clean-up, and a clean-up after a remembered peer wake. A
       peer wake that came before its WAITING answer, and a WAITING answer that kept the bit. A
       home's ``fwd_wake_o`` pulse still on the link when the home or its requester resets. A home
       reset with a revocation waiting in the revoke slot. A forwarded command in S1 while the
       flag is set, and one removed at S0. A fall that finds commands in the intake, answers not
       yet sent or peer nodes queued. A revoked holder, a revoked reader and a revocation that
       starts a hand-off. A bit-15 command waiting at its port for a forward-table entry.

``dual_forward_cases`` was written for the bins that the other dual-die tests left unhit. Its run
at L = 1 lets a forwarded command reach the home's S0 in the cycle in which the home sees its
requester's alive fall, and its run at L = 3 keeps a peer wake on the link long enough for a reset
to meet it.

What is weak
------------

- The bench has not yet run against a link unit, so faults of its own may remain. With the link
  outputs forced low it ran local hand-offs, a timeout, memory traffic on all eight ports and a
  reset of one die at ``BfaDualDieCfg`` to a pass, and no bit-15 work.
- The review-case tests drive their stimulus and leave every check to the model. Their timing
  around a reset is a sweep of offsets, not a set of cycles shown to be reached.
- ``dual_revoke_broadcast`` and ``dual_revoke_lane`` do not arrange for every walker to be busy
  when the revocations arrive.
- The bench's adapter drops every message and wake in flight while either side's alive is low,
  and in the dual-die runs no message or ``fwd_wake_i`` pulse reached a die whose link was down.
  The block's own drop of such messages is therefore not reached, and ``peer_race_cg`` has no
  bin for it.
- A second fall of the peer's alive that joins a clean-up in progress has no bin. It needs a
  clean-up that lasts until the peer has reset, come out of its alive hold and reset again, and
  no test holds a clean-up that long.
- Review cases LF-06 and LF-15 have no test of their own. ``dual_short_reset`` sends bit-15
  commands in every cycle around its resets, and ``dual_answer_state`` forwards from peer
  threads 0 and 127.

Mutants
=======

``make mutants`` runs every row of ``dv/mutants/table.tsv``. A row names one RTL line by its
text (the line number is only a hint, so a row follows its line when the file changes), the
faulty text that replaces it and the test that must catch it. Rows were drawn by
``dv/mutants/draw.sh``, which picks lines with ``shuf`` from a fixed seed, half of them in
control logic, and applies one operator from a fixed list. A row leaves the table only when
its line is gone or it does not build, and later draws only add rows.

Each row is applied to a copy of ``rtl/`` under ``build/mutants`` and its test runs there in the
simulator. A test failure, the testbench's cycle watchdog included, is a kill. A build error
or a run past five times the test's own time (60 s at least) is not.

A survivor either gets a test that kills it, or is shown to be equivalent, or is waived with a
reason (two at most). An equivalent row says so in its last column, and ``make mutants`` proves
it again on every run with ``dv/mutants/prove.sh``. The script builds the unit as it is and
with the faulty line, holds reset in the first cycle and starts every flop without a reset at
zero in both, and has eqy prove with PDR, unbounded, that the unit's outputs never differ.
Plain equivalence checking matches registers by name and cannot prove a changed reset value,
so only the ports are matched and the whole unit is one partition. The response slots are too
large for that, so there every register is matched except the need-B and busy bits and the B
requests built from them, which are proved from reset together. An output that its
consumers sample only under a valid bit is compared only while that bit is high (five data
outputs of the dispatcher and three of the lock intake). The lock intake's presented mutex is
compared while a WAIT is ready or when S0 accepted a command in the cycle before with no reset
since, because a WAIT's second step and a SIGNAL or BROADCAST in S1 are its only readers. The
home clean-up's lock number (``read_lock_o``) selects the lock table's revoke read, which the
clean-up latches only in a cycle that is always followed by the revoke offer, so it is compared
one cycle late while the offer is valid. The proofs run at the formal sizes of the
specification, the response read path at 8 slots, and the home clean-up, which needs peer
threads, at the dual-die sizes. A proof that fails or cannot run fails the target. As a check of the setup, the same script
finds a counterexample for m036, m008 and m038, which the tests kill, the third with the
registers of the response slots matched.

A row whose faulty value does reach its unit's ports, but is never read by the unit that takes
it, cannot be proved at either unit's ports alone. Such a row has an SBY file of its own beside
the script (``dv/mutants/ID.sby``), which ``prove.sh`` runs in place of eqy. The file binds a check
into the lock monitor of the formal proofs, which records whether the changed value differs
from the real one and asserts that its only reader never acts while it does. Once that holds,
the two designs run in lockstep, because they differ in that value alone. No row in the table
has one now. m053, the only row that had, has left it (see below).

Results
-------

The table holds 55 rows, and ``make mutants`` in CI runs all of them. The last full run was
part of ``.ci/run`` in a clean clone of the final RTL with lock forwarding, and gave 47 killed,
6 proved equivalent and 2 waived. Rows m016 and m031 left the table earlier, because the lock
engine's split rewrote their lines. Row m043 left it because the S1 timing change removed its line (the unlinker no longer masks
S1's match with the S1 valid bits). Row m029 left it because thread status now holds a word
per node, m041 because a bit-15 command in S1 no longer counts as a change of lock state, and
m045 because the lock intake's hold now also covers revocations, all three lines being gone.

Rows m039 to m050 were drawn later, with ``-s 39 -c 482504a``, from the lines that semaphores
and condition variables added or changed since release 1.0 in the lock engine's files, the
waiter pool, the deadline scheduler, the barrier unit, the registers, the thread status, the
top and the AXI write path. The lock files map to the lock engine's own bench, ``lock_engine``
(22 to 48 s on the loaded machine), which compares every output of the engine with its model in
every cycle. Top-level sync tests take 4 to 41 s, but each reaches fewer cases. The registers
map to ``sync_cv_registers`` (5 s). The draw fell on the lock
checks (4 rows), the lock intake (3), the registers (2), the lock engine, the lock table and the
waiter pool (one each). We ran those twelve rows and m017, the older lock-table row whose test
changed, with ``JOBS=2 dv/mutants/run.sh -i 'ID...'``, before the CI run above ran all rows.

Rows m051 to m060 were drawn with ``-s 51 -c 49b1f95``, from the lines that thread status and
registers for both thread sets and the lock engine in node space added or changed since the
CI run on that commit. Lines were drawn from the thread status, the registers, the lock engine, the waiter pool,
the deadline scheduler and the lock table, checks, intake, node flags, S1 registers, visitors and
walker. The lock files map to ``lock_engine_peer`` (about 70 s), which runs the lock engine's
bench at the dual-die size with its directed cases and at the proof size with peer threads. The
registers map to ``regs_peer`` and the thread status to its own bench, ``thread_status``. The draw
fell on the thread status (5 rows), the lock table (2), the lock checks, the registers and the
waiter pool (one each), five of them in control logic. We ran the ten rows with
``JOBS=2 dv/mutants/run.sh -i 'ID...'``. Nine were killed, and m053 survived. We ran the ten
rows again on the RTL with the link unit, with the same result. m052, m053 and m058 have since
left the table (see below).

Rows m061 to m072 cover the lines of lock forwarding. Rows m061 to m070 were drawn with
``-s 61 -c 90265a8`` from the lines that the link unit, the lock engine's bit-15 path and home
clean-up, and the ports' bit-15 path added or changed since the dual-die testbench was merged.
The draw covered the link unit, the lock engine, its checks, intake, clean-up, S1 registers,
table, walker and visitors, the AXI read and write paths, the response slots and the write
return. The link unit's intake, answer, taken and send queues were left out with
``-x '(intake|answer|taken|send)_(q|head_q|tail_q|count_q)|next_entry|intake_(push|pop)|s1_pop'``,
because they are to be replaced by ``bfa_fifo``. The link unit maps to its own bench,
``peer_link``, the lock files to ``lock_engine_peer`` and the port files to ``axi_port_peer``. Rows m071 and m072 were
drawn with ``-s 71 -c d5307a2 -x '^default:'`` from the register lines that the link status
register, the peer status range and the link error class added (the excluded line only changed
its spacing), and map to ``regs_peer``. The draw fell on the lock checks (3 rows), the link
requester (3), the registers (2), the link home, the clean-up, the read path and the response
slots (one each), six of them in control logic.

We ran the twelve rows with ``JOBS=2 dv/mutants/run.sh -i 'ID...'``. Ten were killed by their
tests. m061 survived ``axi_port_peer`` because its line sits in the read path's single-die
branch, which a bench with peer threads does not build. Its test is now ``axi_port``, the
single-die port bench, which kills it. m065 survived and was proved equivalent. Once the lock
engine's peer bench was split, the lock rows took its parts as their tests: m051 the small
configuration (``lock_engine_peer_small``) and the others ``lock_engine_peer_bit15``.

.. list-table:: Mutant rows
   :header-rows: 1
   :widths: 40 15 45

   * - Outcome
     - Rows
     - Rows by id
   * - Killed by its test
     - 47
     - every row not listed below
   * - Proved equivalent
     - 6
     - m010 (dispatcher), m028 (response slots), m037 (response read path), m044 and m046
       (lock intake), m065 (home clean-up)
   * - Waived
     - 2
     - m013 and m014 (issue stage), with their reasons in the table

m010, m028 and m037 each set a control flop to the other value at reset, where nothing reads
that flop before it is written. m028 (``need_b_q`` all ones at reset) also survives the port
bench's check that no B or R beat appears without a transaction behind it, and the top-level
``mem_reset`` test with the same check in the protocol checker, because a B is only issued from
a busy slot. Rows m007 and m012, which survived earlier suites, are now killed by ``mem_pipe``.

m044 and m046 set the lock intake's requeue source and presented lock number to all ones at
reset. The source is read only beside the requeue slot's valid bit, and the lock number is
rewritten in every cycle, so neither reset value is read. Both were proved at the lock intake's
own ports, in 8 s and 2 s. A proof from the lock engine's ports was not tried.

m065 sets the home clean-up's lock register to all ones at reset. The clean-up writes it in its
pick state, which always comes before the read state that latches the lock table's revoke read,
and the revoke leaves only while it is offered. It was proved at the clean-up's own ports in
6 s. As a check of the qualifiers, the same proof fails when either the revoke or the lock
number is compared in every cycle.

Rows m052 and m053 left the table when the lock table's S0 reads were re-pipelined for the
dual-die clock, and m058 when ``fwd_wake_o`` came to be driven straight from its register, because
their lines are gone. m053 had survived its test. It turned ``granted_i[v] & ~read_node_hit_i &
~s1_node_hit_i`` into ``granted_i[v] | ~read_node_hit_i & ~s1_node_hit_i``, which differs only while
S1 holds another node's passing reader RELEASE of the lock and every node the visitor grants is
the S0 or S1 node, or none. An induction in the lock monitor closed only at the formal sizes,
whose two walkers hold a RELEASE at S0 in the cycle that matters, and with four walkers it failed
at depths 3 and 6 while PDR ran past 38 minutes. So m053 was never proved equivalent at the
product's sizes. The rewritten line (``run_granted_i[v] & ~node_hit & ~s1_node_hit_i``) has no
row of its own, and the same question stands for it.

m043, which has since left the table, widened the set of cuts that a new node's insertion
reads from the visits on its own lock to every visit. It survived the lock engine bench's random traffic, because the fault shows
only when a node is queued behind a node granted in the same cycle while another lock's walk
grants a node that still has an expired node before it. The bench now has that case
(``acquire_beside_other_grant``, one to three expired nodes), and the model finds the wrong
thread woken and the new node never granted.

Cost
----

We timed ``JOBS=3 make mutants`` on a shared 8-core machine. Before any row carried a proof, the
run took 174 s: the seven baselines run one after another, then the 30 rows three at a time.
The proofs, each run alone with ``dv/mutants/prove.sh``, took 64 s (m037) and 95 s (m010) on
one job at a load of about 6, and 259 s (m028, 58 partitions) on three jobs at a load of
about 45. The whole target, with three jobs for the rows and three for each proof
(``JOBS=3 PROOF_JOBS=3 make mutants``), took 434 s at a load of about 35, so mutants cost a
quarter of the half hour that CI aims at. ``PROOF_JOBS`` defaults to one job.

On a loaded machine m011 once ran past its time limit and so counted as a survivor. Its test
had already reported the fault, but the mutant leaves snoops unanswered with nothing else
outstanding, which the ``mem_pipe`` bench's stall check did not count, so the run went on to the
600,000-cycle watchdog. The stall check now also fails after 6,000 cycles with a snoop open,
and the bench stops at its 21st error, so the row ends in a failure after about 7,000 cycles
(``dv/mutants/run.sh -u dispatch``: 4 killed, m010 proved equivalent).

The lock engine bench now stops at its 21st error as well, fails when a presented command waits
2,000 cycles (the longest wait in a passing run is 30), and has a watchdog of 120,000 cycles,
about two and a half times a passing run. The new rows and m017 took 123 s together on two jobs
at a load of about 16, with the baselines of ``lock_engine`` and ``sync_cv_registers`` and the
two proofs included. Before the bench stopped early the twelve new rows took 331 s.

Rows m051 to m060 took 117 s together on two jobs at a load of about 12, with the baselines of
``lock_engine_peer``, ``regs_peer`` and ``thread_status``. Every killed row failed within a few
seconds of its start, and the survivor ran its whole test.

Rows m061 to m072 took 392 s together on two jobs at a load of about 30, with the baselines of
``peer_link``, ``lock_engine_peer``, ``axi_port_peer`` and ``regs_peer``. The proof of m065 takes
6 s and that of m053 about 15 s.

Gate level and equivalence
==========================

Three sign-off checks run outside CI, beside ``make pnr``. ``make equiv`` proves each routed
netlist equal to its RTL, and ``make gates`` runs the synthesized netlist of the full design
in two benches that read only the ports. Each fails on anything but a proof or a passing run,
and a missing netlist fails too.

Equivalence
-----------

For every line of ``syn/layouts.txt``, ``make equiv`` takes the routed netlist that
``make pnr`` leaves in the flow's results folder (``6_final.v``) and proves it equal to the RTL
of the same top, wrapper sources included, so a reduced layout is compared at its own
configuration. Registers are matched freely, not one to one, and the register files are
compared at their pins. An unknown value of the RTL must be matched whatever it holds. The
checker is guided by the inner stages of a fresh synthesis of the same top. That run's
netlist is not the one compared, so a layout whose RTL has since changed in function fails. Each proof has
``EQUIV_WALL`` seconds (1,800 by default), and a run out of time counts as a failure.

We ran ``make -k equiv`` on the routed netlists of the ``make pnr`` run given in Layout,
Results, against the same RTL. All ten layouts were proved, in 284 s together. The times are
wall times of each ``make equiv-NAME``, synthesis for the hints included, on a machine shared
with other jobs. The cells are the instances of the routed netlist. The references of
``coh_agent``, ``axi_port`` and ``barrier_half`` hold one or two unknown values, the unreached
defaults of FIFO counters' if-else chains, and the netlists were proved to match whatever these
hold.

With lock forwarding we proved the two new layouts, ``peer_link`` in 10 s and ``lock_dual`` in
38 s, and ``lock`` (192 s), ``thread_status`` (46 s), ``coh_agent`` (13 s), ``axi_port`` (47 s),
``regs_all_locks`` (32 s) and ``barrier_half`` (19 s) again on the final RTL, one at a time with
``make equiv-NAME``. The table below is the earlier run of all ten, and ``doc/layout.rst`` gives
the new layouts.

.. list-table:: Equivalence of routed netlists (``make equiv``)
   :header-rows: 1
   :widths: 18 22 12 12 22 10

   * - Layout
     - Top
     - Cells
     - Register files
     - Result
     - Time
   * - ``atomic_alu``
     - ``bfa_atomic_alu``
     - 7,552
     - 0
     - proved
     - 7 s
   * - ``snoop_intake``
     - ``bfa_snoop_intake``
     - 2,927
     - 0
     - proved
     - 2 s
   * - ``thread_status``
     - ``bfa_thread_status``
     - 23,065
     - 0
     - proved
     - 15 s
   * - ``execute``
     - ``bfa_execute``
     - 30,716
     - 0
     - proved
     - 14 s
   * - ``regs_all_locks``
     - ``bfa_layout_regs``
     - 56,422
     - 0
     - proved
     - 52 s
   * - ``coh_agent``
     - ``bfa_coh_agent``
     - 48,976
     - 8
     - proved
     - 17 s
   * - ``axi_port``
     - ``bfa_axi_port``
     - 45,166
     - 2
     - proved
     - 71 s
   * - ``barrier_half``
     - ``bfa_layout_barrier``
     - 50,222
     - 0
     - proved
     - 29 s
   * - ``lock``
     - ``bfa_layout_lock``
     - 44,112
     - 0
     - proved
     - 45 s
   * - ``issue``
     - ``bfa_layout_issue``
     - 36,131
     - 13
     - proved
     - 32 s

As a check of the setup, a copy of the routed ``atomic_alu`` netlist with one AND gate changed
to an OR gate failed ``make equiv-atomic_alu`` (with ``PNR_DIR`` naming a folder that held the
copy) as not equivalent. That check was not repeated on the netlists above.

Netlist in the testbench
------------------------

``make gates`` runs on ``build/synth/bfa_top/bfa_top.v`` from ``make synth``,
with the kit's cell models and the register files' simulation models. A netlist older than any
file in ``rtl/`` fails the target. The netlist stands in for ``rtl/`` in two entries of
``dv/tests.txt``:

- ``gate_smoke_ports`` builds the top-level testbench with ``GATE_LEVEL`` defined. The netlist
  keeps no internal names, so the acceptance probes of the memory pipeline and the sync lane
  rest. The memory model then checks every read, atomic result and line at the home as before,
  but not the order in which the dispatcher takes the ports. The sync model takes its own
  prediction of the sync lane for the acceptance points, so every wake, status and response is
  still predicted to the cycle from the ports. A command whose hold depends on a grant in the
  same cycle cannot be told from the ports, and the model fails the test there. The test
  ``gate_smoke`` writes and reads a line, runs an AtomicLoad add and an AtomicCompare, times
  out one waiter behind a lock holder and hands the lock to the next. ``gate_smoke`` also runs
  with the probes on.
- ``reset_x`` (``dv/gate/tb_reset_x.sv``) starts with every register unknown, holds ``rst_ni``
  low for 4 cycles with all inputs idle, and then checks in each of 500 cycles that every
  VALID and READY of the AXI ports, the valids and readies of the coherence port, PREADY,
  PSLVERR, ``wake_o`` and ``irq_o`` are 0 or 1.

``make test`` runs both entries on the RTL in the simulator. Neither runs in Verilator in CI,
because the bench without probes would need a build of its own and the reset check means
nothing in two states. The bench without probes built and passed in Verilator once. Any new
internal probe in ``dv/top/tb_top.sv`` has to sit in the branch without ``GATE_LEVEL``, with a
resting value in the other.

Both passed on the netlist of the released RTL (742,242 cells). ``make gates`` took 19 s, of
which ``gate_smoke_ports`` took 11 s and ``reset_x`` 8 s, compile included. ``make synth``
before it took 351 s on three threads on a machine that ran the CI checks beside it. As checks of the benches, a netlist with the inverter
that drives ``wake_o[5]`` changed to a buffer failed ``gate_smoke_ports`` already in reset,
and ``reset_x`` with reset never asserted failed all 500 cycles on the netlist.

``make gates`` also runs the dual-die netlist of ``make synth-dual``, which must be newer than
``rtl/`` and the wrapper ``syn/bfa_dual_die_top.sv``. ``dual_smoke_ports`` builds the dual-die
testbench with ``GATE_LEVEL``, two netlist instances in place of the two tops, and runs
``dual_smoke`` with its package model's checks unchanged, and ``reset_x_dual`` is the reset
check on one dual-die netlist. On the RTL with the ports' own zero answers for bit-15 status
reads that find the link down and the waiter pool's change for the dual-die paths (817,244 and
1,286,629 cells) the four entries passed: ``gate_smoke_ports`` (734 checks) and ``reset_x`` in
3 s each, ``dual_smoke_ports`` (2,425 checks) in 18 s and ``reset_x_dual`` in 3 s. On the RTL
before those changes (837,331 and 1,305,404 cells) they had passed in 11 s, 5 s, 44 s and 8 s. A netlist with the inverter that drives ``fwd_req_valid_o`` changed to a
buffer failed ``dual_smoke_ports``. ``doc/layout.rst`` says more of the dual-die part.

Beyond ``make gates``, three longer tests passed with the probes off on the netlist of an earlier
form of the RTL (738,629 cells), before the snoop fairness change. They ran one at a time with
``dv/run_test.sh -r build/gate/rtl`` from a registry written for that run and not kept in the
project. ``sync_fifo_smoke`` took 19 s, ``mem_random`` (600 random transactions on four ports)
89 s and ``sync_handoff`` (every hand-off under full traffic on four ports) 81 s.
