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

  - the memory pipeline's K-stage accept path to the ports' READY (-244 ps in ``bfa_mem_pipe``),
    which needs a skid entry per port in the dispatcher;
  - the dispatcher's K hit through the issue select into R (-484 ps at the top), which needs
    the issue stage to work from the R registers with forwarding;
  - the issue stage's snoop and acquire pick (-690 ps at its ports);
  - the barrier's status write (-207 ps) and R + P add (-54 ps), and the thread-status read mux
    (-135 ps).

  The lock engine meets 1,667 ps by its own high-effort run with 300 ps port delays, with 6 ps
  to spare; the default-effort run misses by 29 ps.

  The AXI and coherence ports now drive every output from a register and take READY from
  registers that reset low. In ``make synth`` of the full design (worst -541 ps, on paths inside
  the lock engine, memory pipeline and registers) no AXI or coherence output path is among the
  layout estimate's worst, which leave at least 125 ps on every such output, and no port input
  is among its four worst input paths (-419 ps and below, all from ``rst_ni`` into the register
  block). The estimate lists no more, so the input paths have no figure of their own. Timed on
  the synthesized netlist without buffering, two input paths still miss: WVALID to the
  registered WREADY (-82 ps) and ``coh_req_ready_i`` to the enable of the 660-bit req register
  (-616 ps, a fan-out that layout buffers). Both end in a register after a few gates.

Checks not yet built
--------------------

- **Coverage.** The ``coverage`` target (90% of lines and branches from the Verilator runs, and
  the test plan's cover points) is not written. The testbenches carry covergroups, and the sync
  tests fail when a listed race is not reached, but nothing reads the covergroups yet.
- **Formal proofs.** ``make formal`` runs bounded proofs only: the lock invariants to depth 11
  and per-line order and one response per request to depth 19 (``doc/formal.rst``). Neither
  closes unbounded, because induction needs invariants on the units' internal state. The proofs
  are not run by CI yet. Their monitors also run as the simulation tests ``formal_lock`` and
  ``formal_mem``.
- **Murphi counterexamples.** The three counterexamples of ``make model`` have no dedicated
  directed test yet (see the protocol models section of the specification). Their cases are
  reached only by random traffic.
- **Busy at access.** No test yet reaches a LockMode or barrier write refused only by the
  access-cycle busy check.
- **Mutants.** Four rows of the mutant table survive their tests: m007 and m010 in the
  dispatcher, m012 in the execute stage and m028 in the response slots. Until each has a test
  that kills it or an equivalence proof, CI runs the mutant rows of every other unit and leaves
  out those of ``bfa_dispatch``, ``bfa_execute`` and ``bfa_resp_slots``. Rows m013 and m014 are
  waived with their reasons in the table.
- **m028.** The ``axi_port`` bench now fails any BVALID or RVALID with nothing owed since reset,
  and m028 (``need_b_q`` reset to all ones) still survives it. We believe it is equivalent:
  ``need_b_q`` is read only together with ``busy_q``, which resets to zero, and every allocation
  writes it. It needs an equivalence proof before it can be waived. The split of the response
  slots moved the lines of m022 to m025 into ``bfa_resp_read_return``, the lines of m026 and
  m027 now occur more than once away from their drawn line, and the write path no longer has the
  line of m002, so those seven rows now report their line as gone.
- **Place and route.** ``make pnr`` is not written. Only ``bfa_atomic_alu`` (met, +68 ps) and
  ``bfa_thread_status`` (-157 ps on its read mux) were taken through the stock flow by hand.
  The full block is about 716,000 cells, so it must go unit by unit or at reduced sizes.
- **Equivalence and gate-level simulation.** Neither the routed-netlist equivalence check nor the
  gate-level top-level test and X-start reset check has been run.

Weaknesses
----------

- The miss-rate margin is small: 0.354 per cycle on write-through pages against 0.35. Each extra
  cycle of tracker lifetime costs about 0.004, and the coherence agent's two cycles from the
  pipeline's acquire to ``coh_req`` count against it.
- An acquire held at S0 (its thread's expired node still linked) holds the whole sync lane,
  barrier commands included, until the unlinker removes that node.
- An atomic's R beat is ordered only among atomics of its ID, not against plain reads of the same
  ID. AXI5 forbids a manager to reuse the ID of an outstanding transaction for an atomic, and the
  port relies on that rule.
- A timebase that wraps past 2^64 is not handled.
- A port gives its operation lane to the write side a cycle ahead, so WREADY can come from a
  register. The write keeps the lane whether or not WVALID comes, and a read that was kept
  waiting gets the next cycle, so a manager that stalls W halves the port's read rate for as
  long as its burst lasts.
- The sync fast path still runs from the lock engine's and barrier unit's done signals through
  the per-ID order lists to the B slice in one cycle, because B must leave one cycle after done.
  It is the deepest path left in the port adapter (about -110 ps with ideal clocks in
  ``make synth-unit UNIT=bfa_axi_port``, met by the layout estimate).
- R beats now pass a read stage and a register slice, so they leave one cycle later than before.
  The port's 64 response slots hide that from the throughput targets, which are unchanged.
- Error capture is checked by ``sync_regs`` only. The other tests do not check the error record
  or ErrCount.
- Area is above the plan's budget in a few places: the reader sets of the reader-writer locks
  (256 x 128 flops), the per-ID tail tables of the ports (about 3,600 flops per port), the fill
  buffer (eight 64x64 macros, half their rows unused) and the barrier release times.
