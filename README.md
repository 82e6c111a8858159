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
                                                   bfa_peer_link <--> peer die (fwd req, fwd rsp, fwd wake, alive, ready)
 APB4 --> bfa_regs (lock modes, pages, barriers, status, error capture) --> irq_o
```

Release 1.0 had every feature of the first release in the RTL, tested at the top level, and
each unit in `syn/layouts.txt` placed, routed and proved equal to its RTL. Counting semaphores
and condition variables have been added since. They are tested at the top level, the full
design with them meets the clock in `make synth`, and every layout of `syn/layouts.txt` is
placed, routed and proved equal to its RTL again.

Lock forwarding between two instances on a dual-die package has been added since. It passes its
dual-die tests, the top at the dual-die configuration meets the clock in `make synth-dual` by
34.7 ps, the link unit and a reduced dual-die lock engine are placed, routed and proved equal to
their RTL, and two netlists of the dual-die top pass a short test together in `make gates`. Open
items are in `doc/known_issues.rst`. The single-die configuration is unchanged in behaviour, with
the link inert.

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
  snoops and their races. A home that snoops in every cycle slows memory operations but never
  stops them, with a progress bound given in the specification.
- 256 locks in exclusive FIFO, priority or reader-writer mode, 128 waiter nodes, deadlines with
  mass expiry and background unlinking, and 64 counting or timed barriers.
- Any lock can instead be a counting semaphore (16-bit count, posts that hand a unit straight to
  the first live waiter) or a condition variable with WAIT, SIGNAL and BROADCAST, which move
  waiters onto the queue of an exclusive mutex and wake each one only once it holds the mutex.
- APB4 registers with one wait state, per-thread status words and error capture, and a C header
  in `sw/bfa_regs.h`.
- A die-to-die link for a dual-die package (`BfaDualDieCfg`, 128 threads on each die). Offset
  bit 15 of the sync aperture sends a lock command or status read to the peer die's instance,
  which queues the peer's threads on its own locks in every mode and returns their wakes over a
  fixed-latency wake channel, L + 2 cycles after a local waiter would wake. A reset of either
  die alone is cleaned up on both sides, and the link comes back up by itself.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Atomics on owned lines | 1 per cycle | 1.000 per cycle | `make test` (mem_throughput) |
| Atomics on one word | 1 per 2 cycles | 0.500 per cycle | `make test` (top_same_word_rate) |
| Primary misses, 80-cycle home, write-back pages | at least 0.35 per cycle | 0.360 per cycle | `make test` (top_miss_rate_wb) |
| Primary misses, 80-cycle home, write-through pages | at least 0.35 per cycle | 0.354 per cycle | `make test` (top_miss_rate_wt) |
| Release to wake of the next waiter, full traffic on four ports | exactly 4 cycles, 4 + k with k expired nodes ahead | 367 of 367 hand-offs on target, k up to 28 | `make test` (sync_handoff) |
| Timeout wake | timebase D + 2, all 128 in one cycle | every timeout on target, 128 in one cycle | `make test` (sync_timeout) |
| Semaphore post to wake of the first live waiter | exactly 4 + k cycles, as a hand-off | every post on target, k from 0 to 5 without traffic, 40 of 40 under traffic on four ports with k up to 8 | `make test` (sync_post_timing, sync_traffic_walks) |
| SIGNAL to wake of the moved waiter, free mutex | exactly 6 + k cycles | every SIGNAL on target, k from 0 to 3 without traffic, 21 of 21 under traffic on four ports with k up to 6 | `make test` (sync_post_timing, sync_traffic_walks) |
| Timed and counting barriers | all participants in one cycle at max(R, a + 3) | 157 of 157 wakes on target, 128 in one cycle | `make test` (sync_barrier) |
| Peer hand-off and timeout across two dies, link latency L of 3 and 9 | the local cycle of each rule + L + 2 | every wake on target in the dual-die tests, 157 of 157 hand-offs in one random run | `make test` (dual_handoff_chain, dual_timeout_peer, dual_peer_modes, dual_random) |
| Progress while the home snoops in every cycle its rules allow | every operation within the bound of the specification | every operation executed, longest wait 172 cycles, at most 0.011 of its bound | `make test` (top_snoop_storm) |
| Clock, ASAP7 slow corner, full design | about 600 MHz (1,667 ps) | met with 40.4 ps by the layout estimate of synthesis (817,244 cells); before the waiter pool's change for the dual-die paths 46.2 ps (837,331 cells); before the lock engine's re-pipelining for the dual die 46.9 ps (832,512 cells); with semaphores and condition variables 38.5 ps (821,044 cells); release 1.0 met with 4.6 ps (742,242 cells) | `make synth` |
| Clock, dual-die configuration | 1,667 ps | met with 34.7 ps by the layout estimate of synthesis (1,286,629 cells); before the waiter pool's change for the dual-die paths 1.4 ps (1,305,404 cells), and -9.0 ps once the ports returned zero themselves for status reads that find the link down; the lock engine's re-pipelining alone gave 11.5 ps, and the unchanged lock engine missed by 376.9 ps | `make synth-dual` |
| Clock after layout, WC and BC, twelve unit and reduced layouts | every net routed, no DRC, no negative setup or hold slack at 1,667 ps | all twelve met, worst setup 40.2 ps (WC, `barrier_half`), worst hold 10.5 ps (BC, `issue`); the register block is laid out with 8 of its 64 barriers, and the dual-die lock engine (`lock_dual`) with 12 own and 12 peer threads; every layout whose RTL changed with lock forwarding laid out again on the final RTL, one at a time, and `peer_link`, `axi_port`, `lock` and `lock_dual` again after the ports began to return zero for status reads that find the link down | `make pnr` |
| Whole top at a reduced configuration | laid out under 40,000 cells | not laid out, smallest configuration 87,239 cells | `make synth-unit UNIT=bfa_layout_top` |
| Line and branch coverage of `rtl/` | at least 90% each, every cover point | 99.8% of lines (1,954 of 1,957), 100% of branches (1,207 of 1,207), all 501 cover bins in 18 covergroups hit, the forwarding groups included | `make coverage` |
| Formal proofs at 4 trackers, 8 operations, 4 locks, 8 nodes | the four invariants and a progress bound | one-accept, the snoop and replay turns, fresh queue nodes and no grant or second queueing of a waiting thread unbounded, the rest bounded (depth 11 locks, 14 and 15 for condition-variable moves, 19 memory); the lock runs with four local and four peer threads, every lock property also with the peer-down flag set at a free time, no peer node granted or timed out once it is set, and bit-15 commands that change no local state and are sent or refused exactly once (depth 11); 11 of 11 runs passed in 8 minutes at a load of about 20, in 14 minutes at 28 to 40, and in 4 minutes in the last CI run | `make formal` |
| Mutants | 30 rows, each killed or proved equivalent, at most two waived | 55 rows: 47 killed, 6 proved equivalent, 2 waived, 12 of them on the forwarding lines | `make mutants` |
| Equivalence of each routed netlist to its RTL | proved | all twelve proved: the ten earlier layouts in 284 s, `thread_status`, `coh_agent`, `regs_all_locks` and `barrier_half` again with lock forwarding, 110 s together, and `peer_link` (8 s), `axi_port` (55 s), `lock` (29 s) and `lock_dual` (30 s) on their latest layouts | `make equiv` |
| Synthesized full netlist, short top-level test with the scoreboard | passes | passed, 3 s | `make gates` |
| Synthesized full netlist started from X, control outputs after reset | known in every cycle | known in all 500 cycles checked, 3 s | `make gates` |
| Two synthesized dual-die netlists, short dual-die test with the package model | passes | passed, 18 s | `make gates` |
| Synthesized dual-die netlist started from X, control outputs after reset | known in every cycle | known in every cycle checked, 3 s | `make gates` |

The full-design clock figure is the synthesis tool's estimate of the layout. The block is about
820,000 cells, so it is routed unit by unit, each layout under 40,000 cells as synthesized, and
`doc/layout.rst` gives each layout's figures. We lay out at full size the units whose ports are
registered and that fit: `bfa_axi_port`, `bfa_coh_agent`, `bfa_execute`, `bfa_thread_status`,
and `bfa_atomic_alu` and `bfa_snoop_intake` as short flow checks. The barrier unit is laid out
with 32 of its 64 barriers, since each barrier has the same logic, and the register block with
all 256 locks and 8 barriers, which keeps its lock-mode path whole. The lock engine (24 threads,
8 locks, all four walkers, and at the dual-die configuration 12 own and 12 peer threads) and the
issue stage with its tables (32 trackers, 16 operations, 16 lines) hold the worst paths of the
full synthesis and are laid out at reduced sizes, behind wrappers in `syn/` that register their
inputs. The link unit is laid out at full size behind a wrapper that registers the ports' peer
reads. No configuration brings the
whole top under 40,000 cells, so it is not laid out as one piece.

The coverage figures count only procedural code and `?:` operators, as Verilator measures them,
and `doc/verification.rst` says what that leaves out. Open items are in `doc/known_issues.rst`.

## Using it

`make lint test elab coverage formal mutants` is the check that CI runs (`.ci/run` installs what it
needs and calls it). `make coverage` reads the Verilator runs that `make test` leaves behind, so it
runs after it. `make model` runs the Murphi models of the coherence messages, the memory
pipeline and the lock forwarding protocol (43 minutes on a heavily loaded machine for the first
two, and 184 s for the third with `make -C model fwd`), `make synth` synthesizes the full design,
`make synth-dual` the top at the dual-die configuration (`BfaDualDieCfg`, behind
`syn/bfa_dual_die_top.sv`) and `make synth-unit UNIT=name` one unit. `make pnr` places and routes every layout of
`syn/layouts.txt` and checks each from the router's reports (22 minutes on three cores), and
`make pnr-unit LAYOUT=name` one of them. `make equiv` proves the routed netlists equal to their
RTL, and `make gates` runs the netlists of `make synth` and `make synth-dual` in a short test and
a reset check from unknown state each (about a minute and a half in all). These four run outside CI, and the
times were taken on a machine shared with other jobs. The tools behind each step, and their versions,
are listed in `tools/README.rst`.
