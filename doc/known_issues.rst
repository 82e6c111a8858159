============
Known issues
============

Each line is an open item with its reason. A release needs this list free of missing features,
data corruption and hangs. Tests marked ``xfail`` in ``dv/tests.txt`` are listed under
Testbench with the fault they show.

Timing margins
--------------

- **Full design: 40.4 ps of margin by the estimate only.** ``make synth`` of the single-die
  design with the link inert meets the clock at the slow corner with 40.4 ps (817,244 cells), by
  the synthesis estimate of the layout (wires, clock tree and port buffers), on a lock engine
  path from ``u_intake.index_q`` into ``s1_alt_holder_q``. Before the waiter pool's change for
  the dual-die paths it met with 46.2 ps (837,331 cells) on a barrier path, and one trial form of
  that change missed by 14.0 ps on the same barrier path, which it does not touch. Before the
  lock engine was re-pipelined for
  the dual die it met with 46.9 ps (832,512 cells) on a walker's ``walk_q`` into the waiter
  pool's node update. With semaphores and condition variables alone
  it met with 38.5 ps (821,044 cells) on a memory-pipeline path from the line tracker's slot
  into the issue stage's R register. Intermediate states of the forwarding work gave between
  18.2 ps and 50.3 ps, so the margin moves by tens of picoseconds with small edits.
  Before the lock engine's S1 timing change the design missed by 11.0 ps (818,404 cells), and
  after it met with 35.0 ps (814,787 cells) on a walker's ``walk_q`` into the waiter pool's node
  update. Runs of similar logic move the estimate by about 30 ps, so the margin is small. The
  lock engine is laid out only at 24 threads and 8 locks (``make pnr-lock``), where its worst
  full-size paths are far shallower, so the full-size margin is unconfirmed after layout.
- Before repair, with ideal clocks and wires by fan-out alone, the worst path misses by a few
  hundred picoseconds, and the figure moves from run to run, because the unrepaired netlist
  drives some high-fan-out nets with weak cells. Three runs before semaphores and condition
  variables gave -313 ps, -488 ps and -586 ps, the worst of them on a lock path (a walker's
  insertion flag into the waiter pool's node update). With them the run gave -398 ps (S1 into
  the waiter pool), after the S1 timing change -389 ps (a walker's insertion flag into the lock
  table's reader sets), and on the final RTL -386 ps (the issue stage's R register into its own
  slot state).
- The unit runs carry 0.40 of the period on every port, which is harsher than the units see
  inside the top. ``make synth-unit UNIT=bfa_mem_pipe`` misses by 132 ps (the tracker's line
  through the page attribute to the write-clean take output). Its worst path between registers
  misses by 2 ps by the estimate and by 92 ps with ideal clocks. ``make synth-unit
  UNIT=bfa_lock_engine`` misses at its ports by construction (-414 ps), because a hold is
  decided in the acceptance cycle, so ``cmd_ready_o`` is combinational from ``cmd_i``. With a
  port path out of reach, synthesis stops aiming at the clock for the rest of that run, and its
  worst path between registers then misses by 108 ps, on the path that meets with 35.0 ps in
  ``make synth``. The register block, the barrier unit and the
  thread-status unit meet in their own runs by 2 ps, 17 ps and 7 ps.
- An earlier form of the issue layout's wrapper (``bfa_issue`` and ``bfa_mem_tables`` behind
  input registers), synthesized at the full configuration, missed by 87.3 ps between registers
  (the tracker's wait slot into the line store state) and by 123.3 ps at ``hit_issue_o``, by the
  estimate. The issue layout (``make pnr-issue``, all 32 trackers but 16 lines) meets with
  55.7 ps at the slow corner, and before the replay turn was added it had 303.0 ps between
  registers. Its slot decode is two levels shallower than at full size.
- **Whole top at a reduced configuration: not laid out.** No configuration of the struct brings
  the whole block under the 40,000 cells that one layout may hold. The best figure is 87,239
  cells (``make synth-unit UNIT=bfa_layout_top`` at ``BfaLayoutTopCfg``, one port and every
  table at its smallest macro size), because the 512-bit line paths and the 256-entry per-ID
  tables of a port do not shrink with the configuration struct. The block is laid out unit by
  unit, so no layout covers the paths between units or the top's own port boundary as one
  piece. The units at the port boundary (``axi_port``, ``coh_agent``, ``regs_all_locks``,
  ``thread_status``) are laid out with the same SDC.
- At ``BfaLayoutTopCfg`` Verilator reports width warnings in ``bfa_barrier``, ``bfa_regs`` and
  ``bfa_coh_agent`` (bit selects whose indexes are wider than 8 threads, 4 locks and 2 barriers
  need, and compares that are constant with one ack entry and one write-clean credit), so that
  configuration is not a lint build.

Semaphores and condition variables
----------------------------------

- The full-design clock is met by the synthesis estimate only (see Timing margins). The lock
  engine is laid out at 24 threads and 8 locks, so no layout holds its full-size S1 and walker
  paths.
- ``sync_traffic_walks`` reaches long walks under memory traffic on four ports (posts with k up
  to 8, SIGNAL moves up to 6), but no hand-off in it is started by the unlinker, and on FIFO and
  priority locks the second hand-off of a round always has k = 0, because the unlinker has
  removed the expired nodes by then. A command is sent on a port with nothing queued when one
  frees up within 12 cycles, because a command sent behind a port's queued writes often arrives
  after the expired nodes are gone.
- m044 and m046 (reset values of the lock intake's requeue source and presented lock number) are
  proved equivalent at the lock intake's own ports, with three outputs compared only in the
  cycles in which the lock engine reads them. Those cycles were found by reading the lock
  engine's RTL, and a proof from the lock engine's ports was not tried. m043 left the table,
  because the S1 timing change removed its line.
- BadValue for a mutex number at or above ``num_locks`` cannot occur with 256 locks and an
  8-bit field, so no top-level test has it.
- ``rtl/bfa_lock_engine.sv`` holds 637 lines before its assertions, a little over the 600 lines
  at which a module is split. The S1 checks, the S1 registers, the intake stage and the node
  flags are already modules of their own, and what remains is mostly instances and their glue.
- The node-set functions (``decode`` and ``pick``) sit in a class of ``bfa_lock_pkg``
  parameterized by the node count, because a package function cannot take a parameter. The
  synthesis, lint, formal and equivalence flows of the project read it, but a tool that refuses
  classes in synthesizable code would need them moved back into each module.
- In the cycle in which ``rst_ni`` falls, Verilator and the simulator disagree on ``wake_o``
  at the falling clock edge (low in Verilator, all ones in the simulator), because the reset is
  asserted between edges. ``sync_cv_reset_first_cycle`` checks ``wake_o`` from the first whole
  cycle of reset onward, which the specification's rule covers in both.

Checks not yet built
--------------------

- **Register block at full size.** ``bfa_regs`` synthesizes to 53,830 cells with 23,046 ports,
  over the 40,000 cells that one layout may hold, so it is laid out with every lock and 8 of its
  64 barriers (``regs_all_locks``). The LockMode busy check and commit, its worst path at full
  size, keep their full depth there, and the barrier select is three levels shallower.
- **Units left out of layout.** ``make pnr`` lays out the units with registered ports at full
  size (see Layout, Units laid out). Units with a combinational path from an input port to an
  output port miss the SDC's port budgets by construction and are not laid out on their own,
  and neither are the units over 40,000 cells. Layout, Units not laid out lists each with its
  figure.

Formal proofs
-------------

- Of the memory properties only the dispatcher's one-accept rule and the three turn rules at T
  and I (with the D queue's count as a helper) are proved unbounded. Per-line order and one
  response per request are bounded to depth 19 (see Formal proofs, Results), which fills the op
  table but does not drain it. An induction with nine helper invariants closed, but
  also passed a planted dispatcher fault that simulation catches, so it is not used (see Formal
  proofs, Induction).
- Of the lock properties only ``a_queue_fresh`` and ``a_grant_not_waiting`` are proved
  unbounded. The others are bounded to depth 11 (``lock_bmc``), which lets eight commands reach
  S1 and fills at most seven nodes, while filling one queue to eight nodes and draining it takes
  about 28 steps. The induction step for the untimed properties, split into one query per
  helper with a free timebase (``make -C formal lockstep``, 41 queries, 600 s each), passed for
  15 and ended in a counterexample to the step for 25, so the set is not inductive and not
  proved. ``lock_induct`` ended with a counterexample after 17 s and ``lock_pdr`` reached its
  900 s time-out, so neither is a pass. The one-step passes recorded for these queries before
  the semaphore and condition-variable helpers proved nothing, because the selection that kept
  each query's target also removed it. Each query now fails unless exactly one assertion is
  left.
- The requeue checks of condition variables are bounded (``lock_mutex`` to depth 14 with the
  mutex fixed at lock 1, ``lock_broadcast`` to depth 15). With a free mutex the 13th step of
  ``lock_mutex`` ran past 900 s, so the other mutex choices are proved only to depth 11 in
  ``lock_bmc``. The fault of a requeue grant that sends no wake escapes ``h_moves_sound`` within
  depth 12 and is caught by ``a_requeue_lands`` at step 12 of ``lock_mutex``.
- The progress bounds ``a_handoff_bounded`` (9 cycles) and ``a_response_in_time`` (431 cycles)
  lie beyond their proof depths, so only the simulation runs of ``formal_lock`` and
  ``formal_mem`` check them.
- The lock properties under a set peer-down flag are bounded to depth 11 (``lock_bmc``). A
  clean-up with revocations is reached within that depth, but ``lock_mutex`` keeps the flag
  clear, so a moved peer node's requeue during a clean-up is checked in simulation only
  (``formal_lock_peerdown`` and ``formal_lock_forward``).
- ``lock_forward`` leaves out forwarded commands and LockMode writes and keeps the peer-down
  flag clear, so a bit-15 command held by a revocation, and bit-15 commands beside forwarded
  ones, are checked in simulation only (``formal_lock_forward``). The other lock properties are
  not proved with peer-busy local threads, whose commands S1 refuses, and rest on the same test.

Models and coverage
-------------------

- The pipeline model has the fill and replay pick made a cycle ahead with its check at I, the
  D queue and the replay turn, but snoops still act between its edges without passing T and K,
  the ack credit of a fill is left out, and the order among fills or replays is fixed (fills
  first, lower entry first). The rule that keeps snoops from passing over an operation at T
  more than once in a row, and the rule that alternates the last ack entry between snoops and fills, are therefore
  not modelled, and no model can show starvation, because none has a liveness check that
  covers it. The model keeps one pick where the specification has a fill pick and a replay pick,
  and it picks anew in every cycle, where the specification keeps a pick on an entry that did
  not issue. Those cases are covered by simulation alone (see Protocol models, Pipeline model).
- At the three operations of ``make model`` the second D queue entry is never filled. The run
  with a fourth operation there found no error but took 48 minutes on a loaded machine, so it
  was made once by hand and is not part of ``make model``.
- ``make model`` was measured only on a loaded machine. At a load average near 40 the pipeline
  model took 934 s with two checker threads, and at 5 to 16 it took 677 s with one. Whether it
  stays under five minutes on a quiet machine is estimated from its state count, not measured.
- Verilator puts no line point on a continuous assignment and measures no expressions or
  toggles, so the line and branch figures of ``make coverage`` say nothing about logic written
  as plain ``assign`` statements (about 560 of them in ``rtl/``).
- ErrCount saturation in ``bfa_regs`` needs 2^32 errors, so no test reaches it. It is counted as
  missed, not excluded.
- Several cover points judge their case from the ports. A snoop between two queued operations
  of one line is counted when a snoop is answered with data while the reference model still
  holds operations to that line and the line is acquired again within 256 cycles. Two atomics on
  one word count when both are in flight together. The bins of DR-20 to DR-24 stand in the same
  way for cases inside the memory pipeline (see Verification, Cover points). DR-05 has no cover
  point, because the ports do not show it, and DR-32 and DR-38 have none, because they need a
  timebase that wraps.

Mutants
-------

- Six rows (m010, m028, m037, m044, m046 and m065) only change a register's reset value that
  nothing reads before it is written. Each is proved equivalent by ``dv/mutants/prove.sh``,
  which ``make mutants`` runs. The proofs start registers without a reset at zero in both
  designs, rather than at arbitrary equal values, and run at reduced sizes (the home clean-up's
  at the dual-die sizes).
- m053 is proved equivalent only at the formal sizes, whose two walkers hold a RELEASE at S0
  in the cycles that matter. At four walkers the induction stops on a reader grant with no node
  granted, which the walker's copy assertions rule out but which is not proved unreachable.

Lock forwarding between two dies
--------------------------------

Lock forwarding is specified, reviewed, model-checked, built and laid out in part, and the
dual-die tests pass.

- **Dual-die timing by the estimate only.** ``make synth-dual`` meets 1,667 ps with 34.7 ps
  (1,286,629 cells) by the layout estimate of synthesis, on the path from the link unit's
  peer-down flag to a walker's ``walk_q``. The RTL before the waiter pool's change for the
  dual-die paths met with 1.4 ps (1,305,404 cells), and with the ports' own zero answers for
  reads that find the link down it missed by 9.0 ps on a walker's ``walk_q`` into the waiter
  pool's nodes, a path that change did not touch. Runs of similar logic move the estimate by
  about 30 ps, so the margin is not large either. The dual-die top is not laid out as one piece.
- **Reduced layouts only.** The dual-die lock engine is laid out at 12 own and 12 peer threads
  (``lock_dual``), 24 nodes against 256, so its layout does not confirm the full-size margins.
  With 16 and 16 threads it is 46,260 cells, over the 40,000-cell limit. The link unit is laid
  out at full size behind a wrapper that registers the ports' peer reads
  (``make synth-unit UNIT=bfa_peer_link`` misses by 144.6 ps on its port-to-port path from
  ``read_stamp_i`` to ``read_ready_o``, which lies inside the top's timed paths). No layout holds
  the path from the link unit's answer register to a port's response order.
- **No mutant rows on the link unit's queues or the top's sync lane.** Rows m061 to m072 cover
  the rest of the forwarding lines. The link unit's queues were left out of the draw because
  they were being replaced by ``bfa_fifo``, and the top was not drawn. Rows m052, m053 and m058
  left the table because their lines were rewritten, and m053, which had survived its test, was
  never proved equivalent at the product's four walkers (see Verification, Mutants). Its
  rewritten line has no row.
- The bench's die-to-die adapter drops every message and wake in flight while either side's alive
  is low, and in the dual-die runs no message or ``fwd_wake_i`` pulse reached a die whose link was
  down, so the block's own drop of such messages is not covered. No test holds a home clean-up
  long enough for a second fall of the peer's alive to join it.
- **Formal.** The peer-down and bit-15 proofs are bounded and leave some cases to simulation
  (see Formal proofs).
- A forwarded command presented at S0 while the peer-down flag is set is removed twice over, by
  the lock intake and by the top's gating of the sync lane. The top's gating must stay, because
  the acceptance observation point must not show the drop, so in the top the intake's copy is
  dead. It was left in because its removal changes the lock engine bench and the lock proofs.
- The home's answer FIFO is still written by hand, because it takes two answers in one cycle,
  which ``bfa_fifo`` does not. The link unit's other queues are ``bfa_fifo`` instances with a
  flush.
- Found by reading, not run: the bit-15 status reads that the ports offer to the forward table
  are ranked by their 16-bit stamps with no age cap. A read that is still waiting more than
  32,768 cycles after its AR handshake, counting its wait behind its own port's older reads (fwd
  rsp held low with a full forward table), looks younger than it is, so younger reads of other
  ports can take entries ahead of it.
- The dual-die tests hold a port's later bit-15 status reads behind its oldest one, but none
  gives an entry to a younger read of another port while a port's later read waits, or leaves
  an entry free because a port's next read is not offered yet. No test therefore tells the
  one-at-a-time offer of each port from a single AR order over all waiting reads.
- The sync lane's age cap for local commands held by a clean-up longer than 16,384 cycles is not
  tested (review case LN-05). Such a test needs more than 16,384 reader bits of peer nodes, set
  by forwarded ACQUIRE_SHARED commands, and was not written.
- The lane's cap for an intake command is exact only when the command reaches the front of the
  intake less than 65,536 cycles after its stamp. A port head and a capped intake head are
  flagged exactly however long they wait, but an intake command queued behind a head that the
  lane holds for more than about 49,000 cycles reaches the front with a wrapped 16-bit age. The
  intake presents nothing during a home clean-up, and we know of no hold that long while the
  link is up, so no test ages an intake command past 16,384 cycles.
- The review-case tests sweep timing offsets around a reset rather than reaching cycles shown
  to be reached, and ``dual_revoke_broadcast`` and ``dual_revoke_lane`` do not arrange for every
  walker to be busy when the revocations arrive.
- A clean-up has no bound on its length, because local commands can delay it (see the
  specification's home clean-up), and a bit-15 status read can wait as long as bit-15 commands
  keep the forward table full, because the lane is served first.
- The package model takes 16 for the hold of alive after a reset, which is the ``link_latency``
  of ``BfaDualDieCfg``, and does not read the field.

Testbench
---------

- In Verilator a fixed seed repeats a test's stimulus only for one build of the testbench.
  Adding a test class to the package changed the stream of ``top_all_pressure``, which then
  reached a testbench fault: its APB writer could enable the barrier that the lock workers'
  stray ARRIVE relies on being disabled, so the ARRIVE was accepted and the worker, which does
  not clear its wake-pending bit before a stray command, read WAITING after an older wake. The
  writer now leaves that barrier alone. Other tests may hold faults that their present streams
  do not reach.
- While error windows overlap (an error is visible from one to four cycles after its
  handshake), the testbench accepts every record, count and sticky bit that some order of
  arrival gives, and it checks ``irq_o`` only in cycles in which every error is known to be
  visible or not.
- WREADY after reset is not checked for its first rising cycle, because the specification says
  only that it rises after AW has been taken. The protocol checker fails a W handshake that no
  AW taken in an earlier cycle owes a beat to, which covers the first two cycles after reset.
- ``top_write_clean_victim`` needs its miss to evict the line it has just written, and the
  specification leaves the victim free. The test writes the held line whose ACQUIRE_UNIQUE is
  oldest, which the present victim order evicts in every round. Another order would leave the
  case unreached, and the test would then fail.
- The fill-after-hit counterexample of the pipeline model cannot occur in the RTL, because a hit
  waiting at issue holds K. ``top_shared_read_before_fill`` drives its stimulus and checks that
  the older read returns the old line, but no test can show the overtaking itself.
- ``mem_snoop_race`` never lands a snoop between two secondary operations, because its snoop
  after COMP_ACK comes after all of them have executed. ``top_snoop_between_secondaries`` and
  ``top_snoop_between_ops`` reach that case.
- ``top_data_duplicate`` needs a fill whose data waits for an ack credit. It holds ack low and
  sends 120 misses, so that COMP_ACKs fill the ack queue, and fails if no fill is left waiting,
  which would happen only with an ack queue of about 90 entries or more.
- An operation stamped up to 2,000 cycles before a change of its page's attribute, and not
  answered before it, may follow either attribute, because the ports do not show when it issues.
  Only operations stamped more than 4 cycles after the change are held to the new one. The
  model gives each WRITE_CLEAN to the first operation of its line that could have sent it, so an
  unsure operation with the same mask and data as a later one can take that one's WRITE_CLEAN
  and make the later one look silent.
- ``dv/run_test.sh`` keeps one Verilator build for each RTL folder, bench top and file list,
  and rebuilds it only when that folder is deleted, not when a source file changes. After an
  edit, a test run in the same working tree can therefore run the old build. CI starts from a
  clean clone and is not affected.
- No test drives WLAST wrong. AXI requires it on the last beat only, and the port's assertion
  ``LastMatchesLength`` fires on a manager that breaks that rule. In a trial run of
  ``mem_random`` with a quarter of the beats' WLAST inverted, the data path ignored WLAST as the
  specification says, and every other check passed.

Weaknesses
----------

- The progress bound under snoops in the specification is loose. At the default sizes it allows
  H + 3,288 cycles per older operation, where the snoop storm phase of ``mem_pipe`` saw at most
  21. It shows that no operation starves, not how long one waits. Its table of steps and the
  snoop's answer time were added up by hand and are checked only by the storm tests.
- After a snoop passes over a waiting operation at T, the next snoop is kept out for a cycle
  even when K is stalled and the operation cannot move. While operations wait, a home that
  snoops in every cycle gets at most one snoop into the pipeline every two cycles.
- A replay that holds the turn at I and then cannot issue (a stall or a missing write-clean
  credit) keeps victim reads and fills waiting for that cycle.
- The miss-rate margin is small: 0.354 per cycle on write-through pages against 0.35. Each extra
  cycle of tracker lifetime costs about 0.004.
- The memory lane orders port heads by their 16-bit stamps with no age cap, on both
  configurations. A home that holds ``coh_req_ready_i`` low for more than 32,768 cycles lets a
  waiting head's stamp wrap, so it can be ordered behind younger operations. The lane is signed
  off and is left as it is.
- ``req_ready_o`` of the memory pipeline follows the port heads through the age pick in the same
  cycle. It meets the clock only because the port adapters present their heads from registers.
- The issue stage still chooses among its candidates in one cycle from the K decision and the
  slot and tracker state. Its paths into the R register, the tracker state and the coherence
  agent are the memory pipeline's longest.
- A pop frees its op-table entry one cycle late, so with the table nearly full a join or miss
  can wait one more cycle for an entry.
- A port gives its operation lane to the write side a cycle ahead, so that WREADY can come from a
  register. A manager that stalls W halves the port's read rate for as long as its burst lasts.
- The sync fast path runs from the lock engine's and barrier unit's done signals through the
  per-ID order lists to the B slice in one cycle, because B must leave one cycle after done. It
  is the deepest path left in the port adapter.
- R beats pass a read stage and a register slice, so they leave one cycle later than before. The
  64 response slots hide that from the throughput targets.
- A sync command shares its port's AW channel with memory traffic. Under full traffic on all
  four ports in ``sync_storm``, a command took about 40 cycles on average and up to 180 from
  the testbench's issue to its AW handshake, against 3 from its data handshake to acceptance.
  The first figure includes the wait behind earlier bursts of the same manager. An acquire
  whose deadline is a few dozen cycles ahead can therefore be refused as a failed try-lock.
- An acquire held at S0 (its thread's expired node still linked) holds the whole sync lane,
  barrier commands included, until the unlinker removes that node.
- An ARRIVE that follows an ACQUIRE or ACQUIRE_SHARED of the same thread by one cycle is held
  for a cycle, even when the acquire is granted at once.
- An atomic's R beat is ordered only among atomics of its ID, not against plain reads of the same
  ID. AXI5 forbids a manager to reuse the ID of an outstanding transaction for an atomic, and the
  port relies on that rule.
- A timebase that wraps past 2^64 is not handled. The specification forbids the wrap while the
  unit is out of reset, because deadlines and release times are compared as unsigned numbers.
- Area is above the plan's budget in a few places: the reader sets of the reader-writer locks
  (256 x 128 flops, about half of ``bfa_lock_table``), the per-ID tail tables of the ports (about
  3,600 flops per port), the fill buffer (eight 64x64 macros, half their rows unused) and the
  barrier release times. Setting reader bits through one lock decoder per thread's column took
  ``bfa_lock_table`` from 184,298 to 165,398 cells (``make synth-unit UNIT=bfa_lock_table``).
