======
Layout
======

The full block is 738,629 cells by ``make synth``, far past the 40,000 cells that one layout may
hold, so ``make pnr`` takes it unit by unit. Two of the units are laid out at reduced sizes of the
configuration struct, because they hold the worst paths of the full-size synthesis and are too
large at full size: the lock engine and the issue stage with its tables. Each line of
``syn/layouts.txt`` names a layout, its top and the wrapper that sets its configuration. A layout
is synthesized on its own, taken through the stock flow with ``syn/config.mk`` and
``syn/bfa.sdc``, and checked from the flow's reports. The SDC's clock (1,667 ps) and its separate
minimum and maximum port delays apply to every layout unchanged.

Reduced configurations
======================

The reduced configurations are localparams of ``bfa_pkg`` beside ``BfaDefaultCfg``. Fields that a
unit does not read keep their default values.

.. list-table:: Reduced configurations
   :header-rows: 1
   :widths: 22 26 32 20

   * - Configuration
     - Wrapper
     - Fields changed
     - Cells at synthesis
   * - ``BfaLayoutLockCfg``
     - ``syn/bfa_layout_lock.sv``
     - ``num_threads`` 24, ``num_locks`` 8
     - 31,209 (``make pnr-lock``)
   * - ``BfaLayoutIssueCfg``
     - ``syn/bfa_layout_issue.sv``
     - ``num_trackers`` 16, ``num_ops`` 16, ``num_lines`` 16, ``num_pages`` 16
     - 18,296 (``make pnr-issue``)
   * - ``BfaLayoutTopCfg``
     - ``syn/bfa_layout_top.sv``
     - ``num_ports`` 1, ``num_trackers`` 16, ``num_ops`` 16, ``num_lines`` 16, ``num_locks`` 4,
       ``num_threads`` 8, ``num_barriers`` 2, ``num_walkers`` 2, ``num_pages`` 16,
       ``resp_slots`` 4, ``write_clean_credits`` 1, ``ack_queue_depth`` 1
     - 87,239 (``make synth-unit UNIT=bfa_layout_top``), not laid out

The lock and issue wrappers register every input of their unit. In the top these inputs come
from registers of the neighbouring units (the sync lane's output register drives the lock
engine's command), and the wrapper's registers stand in for them. The outputs leave the unit
directly, and the SDC's output delay stands in for the logic of the unit that receives them.
Without the input registers the lock engine could not meet its port delays, because a command is
held or taken in the cycle it arrives, so ``cmd_ready_o`` follows ``cmd_i`` through logic.

Every input register costs more than a flop in layout. The SDC's minimum input delay (83 ps) is
shorter than the clock tree's delay to the register, so each input bit gets a chain of hold
buffers. The first issue layout, with 32 trackers, 32 operations and the line write data as an
input, held 46,385 cells, about 9,300 of them hold buffers. The issue wrapper therefore takes the
line write data from the line read in the cycle before, as the execute stages build it from the
line they read, which saves 512 input pins.

Whole block
-----------

No configuration brings the whole block under 40,000 cells. ``BfaLayoutTopCfg`` is the smallest
legal one, with one port and the line store, fill buffer and operand table just large enough to stay
in register-file macros, and it synthesizes to 87,239 cells. Most of that does not depend on the
struct:

- the 512-bit line paths of the memory pipeline (the execute registers from R to W, the
  eviction and acquire buffers) and of the coherence agent,
- each port's per-ID tail tables, 256 entries because the ID width is fixed at 8 bits, about
  23,000 cells per port at 8 response slots.

Smaller tables than ``BfaLayoutTopCfg`` make the result larger, because a RAM of 4,096 bits or
less is built from flops. With 8 trackers and 8 lines, which put the line store and the fill
buffer in flops, a configuration otherwise close to it synthesized to 135,649 cells. These
comparison figures come from synthesis of the wrapper with the configuration edited, by the same
script as ``make synth-unit``.

The port boundary and the unit interfaces of the top are therefore laid out unit by unit, and no
layout covers the paths between units. ``BfaLayoutTopCfg`` is kept so that ``make synth-unit
UNIT=bfa_layout_top`` can repeat its figure. It is not a lint build, because Verilator reports width
warnings in ``bfa_barrier``, ``bfa_regs`` and ``bfa_coh_agent`` at its sizes.

Lock engine
-----------

The lock engine keeps all four walkers and every part of its pipeline, and only the threads and
locks are cut. Its size grows with the threads, because every waiter node has its own update
logic, its 64-bit deadline and a column of reader bits in every lock. Synthesis of the wrapper
with the configuration edited (the same script as ``make synth-unit``, in an earlier form of the
wrapper that also registered its outputs) gave about 166,000 cells at 128 threads and 8 locks,
95,000 at 64 threads and 32 locks, 50,000 at 32 threads and 32 locks, and 40,000 at 32 threads
and 4 locks. Layout adds about a fifth to the synthesized count here, so 24 threads with 8 locks
is the largest size that fits. Keeping the locks instead does not fit either: the present wrapper
synthesized to 42,312 cells at 8 threads and 256 locks, and to 41,560 at 16 threads and 128
locks, because every lock has its own descriptor update from each visitor.

At 24 threads the two worst paths of the full-size synthesis are far shallower, so the layout
does not confirm their margin:

- The S1 reader flag reads a row of the reader sets (256 locks by 128 threads at full size) and
  reduces it against the command's thread. At 8 locks and 24 threads the row select is five
  levels shorter and the reduction two.
- A walker's insertion flags drive the update of every waiter node, 128 at full size and 24 here,
  so the fan-out tree is a level or two shallower.

The deadline compare (``u_deadline_sched.time_q`` to ``reached_q``) does not depend on the
thread count and is the worst path between registers in the reduced layout.

.. list-table:: Lock engine paths by endpoint (setup slack in ps, slow corner)
   :header-rows: 1
   :widths: 34 22 22 22

   * - Endpoint
     - Full block, ``make synth`` estimate
     - Reduced, synthesis estimate
     - Reduced, routed
   * - ``u_lock_engine.s1_reader_q``
     - 6.5, from the sync lane's command register
     - not among the four worst, so above 88.5
     - 726.9, from a walker's ``insert_first_q``
   * - ``u_lock_engine.u_waiter_pool.node_q``
     - 44.5, from a walker's ``walk_q``
     - 82.7, from a walker's ``walk_q``
     - 413.2 from a walker, 349.7 from another node
   * - ``u_deadline_sched.reached_q``
     - not among the four worst
     - 70.8, from ``time_q``
     - 212.3, from ``time_q``
   * - ``status_write_o`` (output)
     - inside the top
     - 45.2, from a walker's ``walk_q``
     - 103.4, from a walker's ``walk_q``

``make pnr`` prints only the worst slack of each corner. The routed slacks by endpoint were read
by hand from the routed database of ``make pnr-lock``, timed in the router from registers alone.
On every path that both list, routing gave more
slack than the synthesis estimate, by 58 ps to 330 ps.

Issue stage
-----------

The issue layout holds ``bfa_issue`` and ``bfa_mem_tables`` (line tracker, operation table and line
store). The memory pipeline as a whole does not fit, because its execute stages are 512 bits
wide whatever the configuration: at one port, 8 trackers, 16 operations and 16 lines it
synthesized to 39,370 cells before layout. ``bfa_execute`` has a layout of its own, at full
size.

Operations and lines are cut to 16, the fewest that keep the operand table and the line store in
macros. The trackers are cut to 16 as well. With all 32 trackers the layout met timing (60.1 ps
of setup slack at the slow corner, 313.1 ps between registers), but it held 40,374 cells, just
over the limit (``make pnr-issue`` with ``num_trackers`` 32, run before the pin layers of
``syn/config.mk`` changed). At 16 trackers the issue picks and the tracker lookups are one level
shallower than at full size, and the slot decode two (16 lines against 64).

The issue paths are the ones to watch at full size. An earlier form of the same wrapper, with the
line write data as an input, synthesized at the full configuration to 71,716 cells, and its
estimate missed by 87.3 ps between registers (the tracker's wait slot into the line store state)
and by 123.3 ps to ``hit_issue_o``. ``make synth`` of the whole block lists no memory-pipeline
path among its worst, so the two syntheses disagree, and neither is routed at full size. The
routed slacks below were read by hand from ``make pnr-issue`` in the same way as for the lock
engine.

.. list-table:: Issue stage paths by endpoint (setup slack in ps, slow corner)
   :header-rows: 1
   :widths: 34 22 22 22

   * - Endpoint
     - Full-size wrapper, synthesis estimate
     - Reduced, synthesis estimate
     - Reduced, routed
   * - ``u_line_store.state_q``
     - -87.3, from ``u_line_tracker.wait_slot_q``
     - not among the four worst, so above 29.7
     - 375.5, from ``u_line_tracker.wait_slot_q``
   * - ``u_issue.r_item_q``
     - -78.5, from ``u_line_store.evicting_q``
     - not among the four worst, so above 29.7
     - 322.5, from ``u_line_tracker.wait_slot_q``
   * - ``u_line_store.tag_q``
     - not among the four worst
     - 29.7, from ``u_line_tracker.slot_q``
     - 404.3, from ``u_line_tracker.slot_q``
   * - ``write_clean_take_o`` (output)
     - -110.9, from ``u_issue.page_write_through_q``
     - 2.8, from ``u_issue.r_item_q``
     - 82.4

Results
=======

Each figure is the one that ``make pnr`` printed for the layout (``make pnr-NAME`` runs one).
Cells count standard cells after routing, without fill cells. Slacks are the worst over all
path groups of the corner. The routed netlists of these two layouts have not been compared with
their RTL by the equivalence checker.

.. list-table:: Reduced layouts (``make pnr``)
   :header-rows: 1
   :widths: 10 10 14 9 9 9 9 6 10 9

   * - Layout
     - Cells
     - Area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Unrouted nets
     - Run time
   * - ``lock``
     - 37,447
     - 4,735 (die 9,883)
     - 103.4
     - 42.9
     - 244.2
     - 27.6
     - 0
     - 0 of 36,384
     - 5.1 min
   * - ``issue``
     - 30,752
     - 3,753 (die 13,699)
     - 82.4
     - 47.4
     - 535.3
     - 13.4
     - 0
     - 0 of 29,405
     - 2.9 min
