============
Known issues
============

Each line is an open item with its reason. A release needs this list free of missing features,
data corruption and hangs. No test is marked as a known failure in ``dv/tests.txt`` today.

Missed targets
--------------

- **Clock.** The requirement is one clock near 600 MHz (1,667 ps) on ASAP7. ``make synth`` on
  the full design misses it at the slow corner, after two rounds of fixes. The best top-level
  figure is a worst negative slack of -488 ps by gatesyn's layout estimate (before the fixes,
  -573 ps and a least period of 2,714 ps). The paths that still miss:

  - the memory pipeline, but only when it is synthesized alone. In ``make synth`` of the full
    design it meets the clock. That run meets with 2 ps to spare by the layout estimate, its
    worst path lying in the waiter pool, and none of the memory pipeline's paths is among the
    four worst of each kind. The op table's search for the next free entry missed by 97 ps
    before it was built as a tree of pairs. In ``bfa_mem_pipe`` alone (``make synth-unit
    UNIT=bfa_mem_pipe``, with 0.40 of the period on every port) the worst figures by the layout
    estimate are -150 ps from the replay pick to the write-clean take output, -107 ps from the
    port heads to ``req_ready_o``, and -99 ps between registers, from the line store's eviction
    state to the issue item;
  - the barrier's status write (-207 ps) and R + P add (-54 ps), and the thread-status read mux
    (-135 ps).

  On the sync side, ``make synth`` of the full design no longer lists the three lock paths that
  missed before the lock pipeline was retimed (sync lane to the walkers -603 ps, timebase to
  the deadline check -585 ps, S1 to the APB response -592 ps). The only sync path among its
  worst is now the sync lane's register through ``lock_busy_o`` into the registers'
  combinational PSLVERR (-454 ps), where ``lock_busy_o`` settles by about 830 ps and the rest
  lies in ``bfa_regs``. The run lists only the four worst paths of each kind, so the lock
  engine's own register-to-register slack is known only to lie above the run's worst of that
  kind (-331 ps, in the memory pipeline). A run made before the reader-row read at acceptance
  was shortened listed that read at -335 ps and the waiter pool's unlink and insertion updates
  at -305 ps. The goal of no negative slack on the lock path is therefore not yet shown.

  ``make synth-unit UNIT=bfa_lock_engine`` misses at its ports by construction. A hold is decided
  in the acceptance cycle from the command, so ``cmd_ready_o`` is combinational from ``cmd_i``
  (-365 ps with 0.40 of the period at each port), and the S1 status outputs, which at the top
  end in the thread-status flops, miss by 211 ps. Its register-to-register worst is -58 ps, in
  the unlinker's choice feeding a walker load, with the whole clock relaxed to the port path.

Checks not yet built
--------------------

- **Coverage.** The ``coverage`` target (90% of lines and branches from the Verilator runs, and
  the test plan's cover points) is not written. The testbenches carry covergroups, and the sync
  tests fail when a listed race is not reached, but nothing reads the covergroups yet.
- **Formal proofs.** Only the memory pipeline's one-accept rule is proved unbounded. The
  other safety properties are bounded: the lock properties to depth 11 and per-line order and
  one response per request to depth 19 (see Formal proofs, Results). The lock depth lets eight
  commands reach S1, which fills at most seven nodes and never drains a full queue, and the
  memory depth fills the op table but does not drain it. k-induction of the lock ownership
  properties with the helper invariants did not finish within 15 minutes, and the helpers
  still name the engine's internals from before S2 and the walkers moved into their own
  module.
- **Progress bounds.** ``a_handoff_bounded`` (9 cycles) and ``a_response_in_time``
  (372 cycles) lie beyond their proof depths, so only the simulation runs of ``formal_lock``
  and ``formal_mem`` check them.
- **Murphi counterexamples.** The three counterexamples of ``make model`` have no dedicated
  directed test yet (see the protocol models section of the specification). Their cases are
  reached only by random traffic.
- **Busy at access.** No test yet reaches a LockMode or barrier write refused only by the
  access-cycle busy check.
- **Mutants.** Two rows of the mutant table survive their tests: m010 in the dispatcher and
  m028 in the response slots. The ``mem_pipe`` test now kills m007 (a snoop every other cycle
  must be taken at once) and m012 (a burst of primary misses must send at least one
  ACQUIRE_UNIQUE every two cycles). We believe m010 is equivalent. It changes the reset value
  of ``k_last_valid_q``, which is read only with an operation or snoop in K, and K is empty in
  the first cycle after reset. No equivalence proof has been run for it. Until m010 and m028
  are settled, CI leaves out the mutant rows of ``bfa_dispatch``, ``bfa_execute`` and
  ``bfa_resp_slots``. Rows m013 and m014 are waived with their reasons in the table.
- **Pipeline model pick.** The pipeline model picks fills and replays from the state at the
  start of the cycle, while the RTL picks them a cycle ahead and checks the pick again at I.
  That check, and any issue order that only the one-cycle-old pick gives, are covered by
  simulation alone (see the protocol models section of the specification, Pipeline model).
- **Formal response bound.** The memory proof's environment answers every request within 48
  cycles. The align stage and the D queue lengthen the worst case in the formal configuration
  to 50 cycles, so ``formal_mem`` fails on that bound until the environment allows for them.
- **Place and route.** ``make pnr`` is not written. Only ``bfa_atomic_alu`` (met, +68 ps) and
  ``bfa_thread_status`` (-157 ps on its read mux) were taken through the stock flow by hand.
  The full block is about 716,000 cells, so it must go unit by unit or at reduced sizes.
- **Equivalence and gate-level simulation.** Neither the routed-netlist equivalence check nor the
  gate-level top-level test and X-start reset check has been run.

Weaknesses
----------

- ``req_ready_o`` of the memory pipeline follows the port heads through the age pick in the same
  cycle. It meets the clock only because the ports present their heads from registers.
- The issue stage still chooses among its candidates in one cycle from the live K decision and
  the live slot and tracker state. Its paths into the R register, the tracker state and the
  coherence agent's take and read signals are the memory pipeline's longest.
- A pop frees its op-table entry one cycle late, so with the table nearly full a join or miss
  can wait one more cycle for an entry.

- The miss-rate margin is small: 0.354 per cycle on write-through pages against 0.35. Each extra
  cycle of tracker lifetime costs about 0.004, and the coherence agent's two cycles from the
  pipeline's acquire to ``coh_req`` count against it.
- An acquire held at S0 (its thread's expired node still linked) holds the whole sync lane,
  barrier commands included, until the unlinker removes that node.
- An atomic's R beat is ordered only among atomics of its ID, not against plain reads of the same
  ID. AXI5 forbids a manager to reuse the ID of an outstanding transaction for an atomic, and the
  port relies on that rule.
- A timebase that wraps past 2^64 is not handled. The specification forbids the wrap while the
  unit is out of reset, because deadlines and release times are compared as unsigned numbers.
- Error capture is checked by ``sync_regs`` only. The other tests do not check the error record
  or ErrCount.
- Area is above the plan's budget in a few places: the reader sets of the reader-writer locks
  (256 x 128 flops), the per-ID tail tables of the ports (about 3,600 flops per port), the fill
  buffer (eight 64x64 macros, half their rows unused) and the barrier release times. Setting
  reader bits through one lock decoder per thread's column and reading only the holder, reader
  and other-reader bits at acceptance took ``bfa_lock_table`` from 184,298 to 165,398 cells
  (area 28,873 to 26,163, ``make synth-unit UNIT=bfa_lock_table``). About half of the area left
  is the 32,768 reader-set flops, and about a sixth of the gates the 256-way row read at
  acceptance.
