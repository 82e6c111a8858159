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
  - the issue stage's snoop and acquire pick (-690 ps at its ports).

  The register block, the barrier unit and the thread-status unit now meet 1,667 ps in their
  own runs with 0.40-period port delays (``make synth-unit``, worst slack +2 ps, +9 ps and
  +7 ps). The register block's margin is on the error count's add from its inputs, which come
  from flops in the full design. ``make synth`` on the full design has not been rerun since.

  The lock engine meets 1,667 ps by its own high-effort run with 300 ps port delays, with 6 ps
  to spare; the default-effort run misses by 29 ps.

Checks not yet built
--------------------

- **Formal proofs.** ``make formal`` runs bounded proofs only: the lock invariants to depth 11
  and per-line order and one response per request to depth 19 (``doc/formal.rst``). Neither
  closes unbounded, because induction needs invariants on the units' internal state. The proofs
  are not run by CI yet. Their monitors also run as the simulation tests ``formal_lock`` and
  ``formal_mem``.
- **Murphi counterexamples.** The three counterexamples of ``make model`` have no dedicated
  directed test yet (see the protocol models section of the specification). Their cases are
  reached only by random traffic.
- **Busy at access.** No test yet reaches a LockMode or barrier write refused only by the
  access-cycle busy check. ``make coverage`` fails on the two cover points of these cases
  (``lock_mode_write_busy_at_access`` and ``barrier_write_busy_at_access`` of ``race_cg``).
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
  ``bfa_thread_status`` (-157 ps on its read mux, before its read index was registered) were
  taken through the stock flow by hand.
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
- A timebase that wraps past 2^64 is not handled. The deadline and release-time compares are
  unsigned, so ``timebase_i`` must not wrap while the unit is out of reset.
- Every top-level test predicts error capture and ``irq_o``, and reads the error registers back
  at its end. An error is only known to be visible within its window (up to 4 cycles after its
  handshake), so while windows overlap the testbench accepts every record, count and sticky bit
  that some order of arrival gives, and it checks ``irq_o`` only in cycles in which no error
  may or may not be visible yet.
- The testbench accepts AXI and coherence READYs that are already high in the first cycle after
  reset, and APB transfers without a wait state, as well as the registered behaviour that the
  specification now gives. It therefore does not fail a unit that answers one cycle earlier
  than specified at these points.
- Verilator puts no line point on a continuous assignment and measures no expressions or
  toggles, so the line and branch figures of ``make coverage`` say nothing about logic written
  as plain ``assign`` statements (about 560 of them in ``rtl/``).
- ErrCount saturation (``bfa_regs``) is the one RTL block that no test reaches, because it needs
  2^32 errors. It is counted as missed, not excluded.
- Two cover points approximate their case from the ports. A snoop between two queued
  operations of one line is counted when a snoop is answered with data while the reference
  model still holds operations to that line and the line is acquired again within 256 cycles.
  Two atomics on one word count when both are in flight together, whatever the cycles in which
  they issue. DR-05 has no cover point, because the ports do not show it.
- Area is above the plan's budget in a few places: the reader sets of the reader-writer locks
  (256 x 128 flops), the per-ID tail tables of the ports (about 3,600 flops per port), the fill
  buffer (eight 64x64 macros, half their rows unused) and the barrier release times. Setting
  reader bits through one lock decoder per thread's column and reading only the holder, reader
  and other-reader bits at acceptance took ``bfa_lock_table`` from 184,298 to 165,398 cells
  (area 28,873 to 26,163, ``make synth-unit UNIT=bfa_lock_table``). About half of the area left
  is the 32,768 reader-set flops, and about a sixth of the gates the 256-way row read at
  acceptance.
