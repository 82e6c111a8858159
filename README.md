# Baitfish-AMU

Baitfish-AMU is a far-atomics and synchronization unit for a 32-core, 128-thread DSP cluster. It
sits beside the cluster's home node, executes AXI5 atomics where the data lives, queues sleeping
threads on hardware locks and barriers, and wakes them on cycles that software can predict.

```
 AXI5 x4 --> bfa_axi_port x4 --mem--> bfa_dispatch (D queue, T, K) --> bfa_issue (I) --> bfa_execute (R, A, X1, X2, W)
   ^          register slices,   \                    |      ^                            bfa_line_store, bfa_atomic_alu
   |          decode, bursts,     \        bfa_line_tracker <-> bfa_op_table
   +--- R/B   compare assembly,    \                  |
              response order        \         bfa_coh_agent <--> home node (req, rsp, snp, ack)
                                     +-sync lane-> bfa_lock_engine (S0, S1, bfa_lock_visitors, bfa_waiter_pool,
                                                   bfa_deadline_sched)                  <-- timebase_i
                                                   bfa_barrier                          <-- timebase_i
                                                   bfa_thread_status --> wake_o[127:0]
 APB4 --> bfa_regs (lock modes, pages, barriers, status, error capture) --> irq_o
```

The specification is `doc/interface.rst`. Design-review findings and their tests are in
`doc/design_review.rst`, and open items are in `doc/known_issues.rst`.

## Features

- Four AXI5 subordinate ports (44-bit address, 128-bit data, 8-bit ID) with plain bursts of every
  legal kind, AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare (including the two-beat 32-byte
  compare), per-ID response order and 64 response slots per port. Every port output leaves a
  register, and READY rises in the second cycle after reset.
- One memory operation per cycle in arrival order, 32 line trackers, a 128-entry operation table,
  64 owned lines with write-back or write-through per 4 KB page, and a two-stage atomic ALU behind
  an align stage, with 32-bit halves and the carry registered between them.
- A coherence port with ACQUIRE_UNIQUE (carrying the victim's eviction), WRITE_CLEAN, DATA_UNIQUE,
  snoops and their races.
- 256 locks in exclusive FIFO, priority or reader-writer mode, 128 waiter nodes, deadlines with
  mass expiry and background unlinking, and 64 counting or timed barriers.
- APB4 registers with one wait state, per-thread status words and error capture, and a C header
  in `sw/bfa_regs.h`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Atomics on owned lines | 1 per cycle | 1.000 per cycle | `make test` (mem_throughput) |
| Atomics on one word | 1 per 2 cycles | 0.500 per cycle | `make test` (top_same_word_rate) |
| Primary misses, 80-cycle home, write-back pages | at least 0.35 per cycle | 0.360 per cycle | `make test` (top_miss_rate_wb) |
| Primary misses, 80-cycle home, write-through pages | at least 0.35 per cycle | 0.354 per cycle | `make test` (top_miss_rate_wt) |
| Release to wake of the next waiter, full traffic on four ports | exactly 4 cycles, 4 + k with k expired nodes ahead | 360 of 360 hand-offs on target, k up to 16 | `make test` (sync_handoff) |
| Timeout wake | timebase D + 2, all 128 in one cycle | every timeout on target, 128 in one cycle | `make test` (sync_timeout) |
| Timed and counting barriers | all participants in one cycle at max(R, a + 3) | 157 of 157 wakes on target, 128 in one cycle | `make test` (sync_barrier) |
| Clock, ASAP7 slow corner | about 600 MHz (1,667 ps) | met with 6 ps to spare by the layout estimate of synthesis (738,629 cells) | `make synth` |
| Line and branch coverage of `rtl/` | at least 90% each, every cover point | 99.9% of lines, 100% of branches, all 323 cover bins hit | `make coverage` |
| Formal proofs at 4 trackers, 8 operations, 4 locks, 8 nodes | the four invariants and a progress bound | two rules unbounded (one-accept, no second queueing of a waiting thread), the rest bounded (depth 11 locks, 19 memory) | `make formal` |
| Mutants | 30 rows, each killed or proved equivalent, at most two waived | 25 killed, 3 proved equivalent, 2 waived | `make mutants` |
| Place and route | every net routed, no DRC, no negative slack at both corners | not run | none yet |
| Equivalence of each routed netlist to its RTL | proved | 8 of 9 layouts proved in 265 s, `issue` waits for a layout of its committed configuration | `make equiv` |
| Synthesized netlist, short top-level test with the scoreboard | passes | passed, 19 s | `make gates` |
| Synthesized netlist started from X, control outputs after reset | known in every cycle | known in all 500 cycles checked, 12 s | `make gates` |

The clock figure is the synthesis tool's estimate of the layout, not a routed result. The
coverage figures count only procedural code and `?:` operators, as Verilator measures them, and
`doc/verification.rst` says what that leaves out. Open items are in `doc/known_issues.rst`.

## Using it

`make lint test elab coverage formal mutants` is the check that CI runs (`.ci/run` installs what it
needs and calls it). `make coverage` reads the Verilator runs that `make test` leaves behind, so it
runs after it. `make model` runs the Murphi models of the coherence messages and the memory
pipeline (43 minutes on a heavily loaded machine), `make synth` synthesizes the full design and
`make synth-unit UNIT=name` one unit. `make equiv` proves the routed netlists of `make pnr` equal
to their RTL, and `make gates` runs the netlist of `make synth` in a short top-level test and a
reset check from unknown state. Their times are in `doc/verification.rst`. The tools behind each
step, and their versions, are listed in `tools/README.rst`.
