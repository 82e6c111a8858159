======
Layout
======

The whole block is about 821,000 cells, so we place and route it unit by unit, and each unit
layout stays under 40,000 cells as synthesized. ``make pnr`` runs every layout named in
``syn/layouts.txt``, one after another, and ``make pnr-unit LAYOUT=NAME`` runs one of them.
``make -k pnr`` goes on past a layout that fails. Which tool runs each step is given in
``tools/README.rst``.

Flow
====

Each layout goes through three steps, all in ``build/pnr/NAME``:

- synthesis of the layout's top with ``syn/bfa.sdc``, which leaves the netlist in ``synth/``;
- the stock OpenROAD-flow-scripts from that netlist to the final report, with the settings of
  ``syn/config.mk``;
- ``syn/check_layout.py``, which reads the flow's reports, prints the figures below and fails on
  a missing report, a figure it cannot read, a negative slack, a DRC violation or an unrouted
  net.

Every layout uses the same config and SDC. The clock is 1,667 ps, and every data port has its
own minimum and maximum delay (0.40 of the period at most on inputs and outputs, 0.05 at least
on inputs and -0.05 on outputs). Setup and hold are timed at both ASAP7 corners from the
floorplan on, WC with the SS cells and BC with the FF cells. The register-file macros have one
Liberty view, which serves both corners.

A line of ``syn/layouts.txt`` gives the layout's name, its top module and, for a reduced size,
the wrapper sources under ``syn/`` that set the configuration. Wrapper sources are read ahead of
the RTL modules.

Settings
--------

==================== ===================== ==================================================
Setting              Value                 Reason
==================== ===================== ==================================================
``CORE_UTILIZATION`` 45%
``PLACE_DENSITY``    0.60
Pin layers           M4 and M6, M5 and M7  ``bfa_execute`` has 4,267 ports, and ``bfa_regs``
                                           had 11,245 when it was laid out at full size. With
                                           pins on one layer each way and two tracks apart
                                           they did not fit the die's edge, and the pin
                                           placer stopped. ``bfa_layout_regs`` has 14,702
                                           ports for 16,616 pin places.
Pin spacing          one track
==================== ===================== ==================================================

The check
---------

====================================== ============================================================
Figure                                 Read from
====================================== ============================================================
Worst setup and hold slack, WC and BC  ``6_layout_check.rpt`` in the flow's reports. The final
                                       report's hook ``syn/final_report.tcl`` writes it with
                                       ``report_checks`` for each corner, over every path group,
                                       recovery and removal included.
Router DRC violations                  ``detailedroute__route__drc_errors`` in ``5_2_route.json``
                                       of the flow's logs, the count after the last iteration.
Unrouted nets                          ``6_layout_check.rpt``: signal nets with two or more pins
                                       and no wire, and the result of ``design_is_routed``.
Cells and area                         ``6_report.json`` of the flow's logs (standard cells with
                                       taps, tie cells and buffers, fill cells not counted).
Run time                               Wall time from the start of synthesis to the end of the
                                       flow.
====================================== ============================================================

Units laid out
==============

A unit is laid out at full size when ``make synth-unit`` gives it under 40,000 cells and its
ports meet the SDC's budgets in that run. The SDC gives every unit 0.40 of the period outside
each port, which leaves 333 ps for a path from an input port to an output port. A unit whose
ready or pick output is combinational from its inputs therefore misses at its ports by
construction, although the same path sits inside the top's timed paths. Those units, and the
ones over 40,000 cells, are covered by the reduced layouts of the lock engine and the issue stage
(see Reduced configurations). No configuration brings the whole top under 40,000 cells.

- ``bfa_axi_port``, ``bfa_coh_agent``, ``bfa_execute`` and ``bfa_thread_status`` are the largest
  units with registered ports. Together they hold about 112,000 of the synthesized cells.
- ``bfa_regs`` meets at its ports but has 53,830 cells and 23,046 ports, so it is laid out with
  all 256 locks and 8 of its 64 barriers (``regs_all_locks``, the wrapper ``bfa_layout_regs``),
  which gives 36,482 cells and 14,702 ports. It was laid out at full size until the LockMode
  fields and LockCount registers of semaphores and condition variables were added. Since then
  its full-size layout stops at pin placement (PPL-0024, 23,046 ports for the 20,364 pin places
  on the edge of a die sized for its cells), and it is over the 40,000-cell limit. See Register
  block.
- ``bfa_atomic_alu`` and ``bfa_snoop_intake`` lie inside ``bfa_execute`` and ``bfa_coh_agent``.
  We keep them in the list as short runs (about two minutes each) that check the flow itself.
- ``bfa_barrier`` meets at its ports but has 75,351 cells, so it is laid out with 32 of its 64
  barriers (``barrier_half``, the wrapper ``bfa_layout_barrier``), which gives 38,573 cells.
  Every barrier has the same logic, and only the barrier number's decode is narrower. The
  wrapper is outside ``make lint``, and Verilator warns at this size that 6-bit barrier numbers
  index 32-entry vectors.
- ``bfa_resp_slots``, ``bfa_resp_order`` and ``bfa_axi_read_path`` meet at their ports too, but
  they are laid out inside ``bfa_axi_port``. We leave their own runs out to keep ``make pnr``
  short.
- ``bfa_peer_link``, the link unit of the dual-die configuration, is laid out at full size
  (``peer_link``, the wrapper ``bfa_layout_link`` at ``BfaDualDieCfg``). The wrapper registers
  the ports' peer reads, because the unit alone misses at its ports (see Link unit).
- The lock engine of the dual-die configuration is laid out with 12 own and 12 peer threads
  (``lock_dual``, the wrapper ``bfa_layout_lock_dual``). See Dual-die lock engine.

Results
-------

Slacks are in picoseconds and area is the standard-cell area. The rows of ``atomic_alu``,
``snoop_intake``, ``execute``, ``regs_all_locks``, ``coh_agent`` and ``issue`` come from one
``make -k pnr`` of all ten layouts, one after another on three cores, which took 22 minutes on a
machine shared with other jobs. The rows of ``thread_status`` and ``barrier_half`` come from
``make pnr-unit`` on the final RTL with lock forwarding, on two or three cores at a load of about
5 to 20. ``coh_agent`` and ``regs_all_locks`` were laid out again the same way on
the final RTL and gave the same cells and slacks as their rows, because their changes are tied
off or absent at their configurations. The ``peer_link`` and ``axi_port`` rows come from ``make
pnr-unit`` on three cores, on the RTL in which each port returns zero itself for the bit-15
status reads that find the link down. An earlier run of each, before a fix in the ports'
peer-read ring that neither layout holds, gave the same figures. The ``lock`` and ``lock_dual``
rows come from ``make pnr-unit`` on three cores, after the waiter pool's change for the dual-die
paths (see Dual-die lock engine). Every layout ends with every net routed, no DRC violation and no
negative slack at either corner.

================== ================ ============= ========== ======== ======= ======== ======= === ======== =======
Layout             Cells, synthesis Cells, layout Area (um²) WC setup WC hold BC setup BC hold DRC Unrouted Minutes
================== ================ ============= ========== ======== ======= ======== ======= === ======== =======
``atomic_alu``                6,634         7,965        988     73.3    16.1    540.5    27.6   0        0     0.9
``snoop_intake``              2,542         3,203        440    273.3    23.1    647.5    27.7   0        0     0.7
``thread_status``            16,560        24,214      3,077     65.3    17.2    532.3    26.4   0        0     5.2
``execute``                  21,621        31,793      3,910     41.4    27.9    193.4    18.5   0        0     1.8
``regs_all_locks``           36,482        58,106      7,378    123.6    92.2    239.1    43.5   0        0     3.0
``coh_agent``                34,093        50,830      6,414    385.9    26.6    654.9    17.7   0        0     2.6
``axi_port``                 39,275        47,350      6,415    115.4    44.3    577.7    14.4   0        0     1.9
``barrier_half``             38,583        51,598      7,135     40.2    65.4    190.6    34.1   0        0     1.9
``lock``                     31,575        38,474      4,922    113.3    44.0    229.7    28.4   0        0     1.4
``issue``                    26,249        39,784      4,937     55.7    41.7    525.6    10.5   0        0     2.5
``peer_link``                12,710        15,874      2,022     57.1    30.6    199.9    36.0   0        0     1.0
``lock_dual``                32,934        40,300      5,113     63.1    43.3    248.6    18.1   0        0     2.2
================== ================ ============= ========== ======== ======= ======== ======= === ======== =======

The 40,000-cell limit is applied to the synthesized count. The layout adds port buffers, hold
buffers, tie cells and taps, which take six of the layouts past 40,000 cells.

``make -k equiv`` proved all ten routed netlists of this run equal to their RTL (Verification,
Gate level and equivalence). On the final RTL with lock forwarding, ``make equiv-NAME`` proved
``thread_status`` (46 s), ``coh_agent`` (13 s), ``regs_all_locks`` (32 s) and ``barrier_half``
(19 s) again, and it proved the ``axi_port`` (55 s), ``lock`` (29 s), ``peer_link`` (8 s) and
``lock_dual`` (30 s) layouts of the table. The routed slacks by endpoint in Lock engine and Issue stage below
come from earlier runs and were not read again from this one. The full-size register block was
synthesized (``make synth-unit UNIT=bfa_regs``) but not taken through the flow again.

The routed netlists of the two dual-die layouts, ``peer_link`` and ``lock_dual``, hold no
register files. Each reference holds one unknown constant, and each netlist was proved to match
whatever it holds.

Units not laid out
------------------

The figures are from ``make synth-unit UNIT=NAME``, the synthesis estimate of the layout. The
rows of the lock engine, its visitors, walker and waiter pool were measured after the lock
engine's S1 timing change and before the waiter pool's change for the dual-die paths, those of
the link unit and the port's read path after the ports began to return zero themselves for
bit-15 status reads that find the link down, and the others at release 1.0. Once a port path is out of reach, synthesis stops aiming at the clock for the rest of the unit, so other paths can miss as well.
In its own run the lock engine also misses by 108 ps between registers (a walker's ``walk_q`` to
``u_waiter_pool.node_q``), a path that ``make synth`` of the whole block meets outside its four
worst paths, so with more than 44.1 ps.

========================= ======= ==================================================================================
Unit                        Cells Reason
========================= ======= ==================================================================================
``bfa_lock_engine``       370,573 Over 40,000 cells, and ``cmd_ready_o`` follows ``cmd_i`` (-414 ps). See ``lock``.
``bfa_lock_table``        165,614 Over 40,000 cells, with port-to-port paths (-781 ps).
``bfa_mem_pipe``           95,838 Over 40,000 cells (-134 ps to ``write_clean_take_o``).
``bfa_lock_visitors``      75,367 Over 40,000 cells, with port-to-port paths (-289 ps).
``bfa_barrier``            75,351 Over 40,000 cells. Laid out with 32 barriers instead.
``bfa_waiter_pool``        62,879 Over 40,000 cells, with port-to-port paths (-561 ps).
``bfa_regs``               53,830 Over 40,000 cells, with 23,046 ports. Laid out with 8 barriers instead.
``bfa_mem_tables``         46,250 Over 40,000 cells, with port-to-port paths (-155 ps). See ``issue``.
``bfa_deadline_sched``     39,703 ``linked_i`` to ``unlink_lowest_node_o`` (-156 ps).
``bfa_issue``              24,512 ``tracker_line_i`` to ``replay_issue_o`` (-536 ps). See ``issue``.
``bfa_op_table``           18,525 ``read_entry_i`` to ``read_control_o`` (-150 ps).
``bfa_line_store``         16,261 ``inflight_i`` to ``victim_slot_o`` (-60 ps).
``bfa_lock_walker``        14,554 ``inserted_insert_i`` to ``next_walk_o`` (-320 ps).
``bfa_peer_link``          12,355 ``read_stamp_i`` to ``read_ready_o`` (-145 ps). See ``peer_link``.
``bfa_line_tracker``       10,823 ``join_tracker_i`` to ``link_from_o`` (-10 ps).
``bfa_dispatch``            6,201 ``req_i`` to ``req_ready_o`` (-47 ps).
``bfa_resp_read_return``    4,329 ``done_i`` to ``read_pop_slot_o`` (-77 ps).
``bfa_axi_write_path``      3,341 ``w_valid_i`` to ``op_lane_next_o`` (-16 ps).
``bfa_resp_write_return``   1,830 ``sync_slot_i`` to ``write_pop_slot_o`` (-107 ps).
``bfa_arrival_arbiter``       354 ``in_stamp_i`` to ``in_ready_o`` (-42 ps).
``bfa_resp_slots``         32,499 Meets (+35 ps). Laid out inside ``bfa_axi_port``.
``bfa_resp_order``         17,655 Meets (+0.1 ps). Laid out inside ``bfa_axi_port``.
``bfa_axi_read_path``       1,726 Meets (+29 ps). Laid out inside ``bfa_axi_port``.
========================= ======= ==================================================================================

Reduced configurations
======================

The reduced configurations are localparams of ``bfa_pkg`` beside ``BfaDefaultCfg``, except the
register block's, which is the default value of its wrapper's parameter. Fields that a unit does
not read keep their default values.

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
     - 37,606 (``make pnr-lock``)
   * - ``BfaLayoutLockDualCfg``
     - ``syn/bfa_layout_lock_dual.sv``
     - ``num_threads`` 12, ``peer_threads`` 12, ``num_locks`` 8
     - 34,642 (``make pnr-lock_dual``)
   * - ``BfaLayoutIssueCfg``
     - ``syn/bfa_layout_issue.sv``
     - ``num_ops`` 16, ``num_lines`` 16, ``num_pages`` 16
     - 26,249 (``make pnr-issue``)
   * - ``BfaLayoutBarrierCfg``
     - ``syn/bfa_layout_barrier.sv``
     - ``num_barriers`` 32
     - 38,573 (``make pnr-barrier_half``)
   * - ``Cfg`` of ``bfa_layout_regs``
     - ``syn/bfa_layout_regs.sv``
     - ``num_barriers`` 8
     - 36,482 (``make pnr-regs_all_locks``)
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
held or taken in the cycle it arrives, so ``cmd_ready_o`` follows ``cmd_i`` through logic. The
dual-die lock wrapper registers the link unit's peer-busy bits, link-up and peer-down flags as
well, which are registers of the link unit in the top.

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
and 4 locks. 24 threads with 8 locks is therefore the largest size that stays clearly under the
limit. Keeping the locks instead does not fit either: the present wrapper
synthesized to 42,312 cells at 8 threads and 256 locks, and to 41,560 at 16 threads and 128
locks, because every lock has its own descriptor update from each visitor.

At 24 threads the worst paths of the full-size synthesis are far shallower, so the layout does
not confirm their margin:

- A walker's visit picks the members of a reader run by comparing run numbers at every waiter
  node, and its cut reaches the update of every node, 128 at full size and 24 here.
- A walker's insertion flags drive the update of every waiter node, so that fan-out tree is a
  level or two shallower here.
- The S1 reader flag reads a row of the reader sets (256 locks by 128 threads at full size) and
  reduces it against the command's thread. At 8 locks and 24 threads the row select is five
  levels shorter and the reduction two.

The deadline compare (``u_deadline_sched.time_q`` to ``reached_q`` and ``close_q``) does not
depend on the thread count.

The synthesis figures below come from the lock engine with semaphores, condition variables, its
S1 timing change and its S1 registers in ``bfa_lock_s1_regs``. ``make synth`` of the whole block
gives 821,044 cells and 38.5 ps to spare, on a memory pipeline path (``u_line_tracker.slot_q`` to
``u_issue.r_item_q``). Its worst lock engine path runs from the sync lane's command register to
``u_lock_engine.u_s1_regs.s1_others_q``, with 40.2 ps. The reduced synthesis column comes from one
``make pnr-lock`` of the same RTL, whose worst routed path (62.2 ps) runs between two registers of
``u_waiter_pool.node_q``. The routed column by endpoint was read before the two reads of the lock
table shared one function, and was not read again. Release 1.0 met with 4.6 ps (742,242 cells),
on the path from the sync lane's command register to ``u_lock_engine.s1_others_q``. The table was
not read again after the waiter pool's change for the dual-die paths, after which ``make synth``
gives 817,244 cells and 40.4 ps to spare on a lock engine path (``u_intake.index_q`` to
``u_s1_regs.s1_alt_holder_q``), and ``make pnr-lock`` the ``lock`` row of Results.

.. list-table:: Lock engine paths by endpoint (setup slack in ps, slow corner)
   :header-rows: 1
   :widths: 34 22 22 22

   * - Endpoint
     - Full block, ``make synth`` estimate
     - Reduced, synthesis estimate
     - Reduced, routed
   * - ``u_lock_engine.u_s1_regs.s1_reader_q``
     - not among the four worst, so above 44.1
     - not among the four worst, so above 37.0
     - 516.4, from the command register
   * - ``u_lock_engine.u_waiter_pool.node_q``
     - not among the four worst, so above 44.1
     - 37.0, from a walker
     - 110.5, from a walker
   * - ``u_deadline_sched.reached_q`` and ``close_q``
     - not among the four worst
     - not among the four worst, so above 37.0
     - 156.1 to ``reached_q`` and 277.0 to ``close_q``, from ``time_q``
   * - ``cmd_ready_o`` (output)
     - inside the top
     - 25.5, from the command register
     - 127.2
   * - ``status_write_o`` (output)
     - inside the top
     - 10.2, from ``u_waiter_pool.node_q``
     - not read

``make pnr`` prints only the worst slack of each corner. The routed slacks by endpoint were read
by hand from the routed database of ``make pnr-lock`` with the slow-corner cells and the
extracted parasitics, timed in the router from registers alone. On every path that both listed
at that read, routing gave more slack than the synthesis estimate, by 40 ps to 210 ps.

Dual-die lock engine
--------------------

At ``BfaDualDieCfg`` the lock engine has 256 waiter nodes, 128 for its own threads and 128 for
the peer die's. Its size grows with the nodes as the single-die engine's grows with the threads,
so ``lock_dual`` keeps the 24 nodes and 8 locks of ``lock`` and gives half of the nodes to the
peer die (``BfaLayoutLockDualCfg``). All four walkers, the bit-15 path, the home clean-up and the
peer flags are kept, and every input is registered as in ``bfa_layout_lock``. With 16 own and
16 peer threads the wrapper gave 46,260 cells (the same script as ``make synth-unit``, with the
configuration edited), over the limit.

The deepest lock engine logic in ``make synth-dual`` runs from a walker's ``walk_q`` to
``u_waiter_pool.node_q``, where a visit reaches the update of every waiter node. It missed the
clock by 9.0 ps in one run, until the walker handed the pool the node before each cut as a
one-hot set and the pool stopped reducing the cuts' node sets on its way to the new node's
pointers. The layout keeps that logic and the rest of the pipeline, but not all of its depth:

- The waiter node update is replicated for 24 nodes here against 256, so the walker's result has
  about a tenth of its fan-out and a shallower buffer tree.
- S1's registered lock number selects the lock's reader bits in every node's flags
  (``u_node_flags.node_readers_q``) and the lock's row of reader sets
  (``u_lock_table.readers_q``). The lock select is 3 levels deep here against 8.
- The clean-up picks the lowest peer reader of its lock (``u_cleanup.node_q``) among 12 peer
  threads here against 128.
- The deadline compare and the send or drop of a bit-15 command on the peer-busy bit and the
  peer-down flag do not depend on the node count and keep their depth.

The dual-die column comes from ``make synth-dual`` of the same RTL (1,286,629 cells, 34.7 ps to
spare on the path from the link unit's peer-down flag to a walker's ``walk_q``). The routed slacks
were timed in the router on the final database of ``make pnr-unit LAYOUT=lock_dual``, with its
final constraints, its extracted parasitics and the slow-corner cells, and its worst path
(``status_write_o``, 63.1 ps) is the layout check's.

.. list-table:: Dual-die lock engine paths by endpoint (setup slack in ps, slow corner)
   :header-rows: 1
   :widths: 28 24 24 24

   * - Endpoint
     - Dual-die top, ``make synth-dual`` estimate
     - Reduced, synthesis estimate
     - Reduced, routed
   * - ``u_waiter_pool.node_q``
     - not among the four worst, so above 39.0
     - 79.6, from a walker
     - 110.8, from S1's command register
   * - ``u_node_flags.node_readers_q``
     - not among the four worst, so above 39.0
     - not among the four worst, so above 79.6
     - 265.2, from ``u_waiter_pool.node_q``
   * - ``u_lock_table.readers_q``
     - 35.7, from ``s1_lock_q``
     - not among the four worst, so above 79.6
     - 380.4, from ``s1_thread_q``
   * - ``u_deadline_sched.reached_q``
     - not among the four worst, so above 39.0
     - 69.4, from a walker
     - 213.9, from a walker
   * - ``u_cleanup.node_q``
     - not among the four worst, so above 39.0
     - not among the four worst, so above 79.6
     - 743.7, from ``s1_thread_q``
   * - ``fwd_send_valid_o`` and ``fwd_drop_o`` (outputs)
     - inside the top
     - not among the four worst, so above 63.0
     - 196.5 and 233.7, from ``s1_thread_q``

Link unit
---------

The link unit is laid out whole at ``BfaDualDieCfg``, with its 8-entry forward table and the
peer-busy bits, remembered wakes and status reads of all 128 threads, so every path inside it
keeps its full depth.

The requester ranks the waiting peer reads of the four ports by their stamps and gives each the
free entry whose count of free entries before it equals its rank, so ``read_ready_o`` depends on
the stamps through the age compares and the entry choice. In the top the ports drive these reads
from their read queue registers. In the unit's own run the SDC leaves that path 333 ps between
two ports, and it misses by 144.6 ps in synthesis. Before the unit's queues moved onto
``bfa_fifo``, the same path missed by 150.2 ps in synthesis and by 105.6 ps at WC after routing.
The wrapper ``bfa_layout_link`` therefore registers ``read_valid_i``,
``read_thread_i``, ``read_slot_i`` and ``read_stamp_i`` and passes every other port straight
through. The lane's take (``lane_take_i``) still reaches ``read_ready_o`` inside the unit, because
in the top it comes late in the cycle from the lane's age pick, and the input delay stands in for
that.

The routed slacks below were timed in the router in the same way as for the dual-die lock engine,
on the layout of the table in Results, and the synthesis estimates come from its synthesis.
The wrappers' input registers stand in for the registers of the neighbouring units, so neither
layout covers the logic that a path between the link unit, the lock engine and the ports passes
in the neighbour. One such path, from the link unit's answer register to a port's response order,
was among the four worst of ``make synth-dual`` before the lock engine change above (3.7 ps), and
is no longer among them, so it has more than 39.0 ps.

.. list-table:: Link unit paths by endpoint (setup slack in ps, slow corner)
   :header-rows: 1
   :widths: 34 33 33

   * - Endpoint
     - Synthesis estimate
     - Routed
   * - ``read_ready_o`` (output)
     - 6.0, from the registered stamps
     - 82.1, from the registered stamps
   * - ``remote_wake_o`` (output)
     - 10.8, from ``fwd_wake_i``
     - 57.1, from ``fwd_wake_i``
   * - ``read_done_o`` (output)
     - not among the eight worst, so above 18.6
     - 157.5, from ``u_requester.pending_read_q``
   * - ``peer_down_next_o`` (output)
     - not among the eight worst, so above 18.6
     - 63.5, from ``link_alive_i``
   * - ``u_requester.state_q``
     - 56.0, from ``send_valid_i``
     - 238.6, from the registered stamps
   * - ``u_requester.entry_q``
     - 54.1, from the registered stamps
     - 165.2, from the registered stamps

Issue stage
-----------

The issue layout holds ``bfa_issue`` and ``bfa_mem_tables`` (line tracker, operation table and line
store). The memory pipeline as a whole is too large at any useful size, because its execute
stages are 512 bits wide whatever the configuration: at one port, 8 trackers, 16 operations and
16 lines it synthesized to 39,370 cells, at the limit with a quarter of the trackers. ``bfa_execute`` has a layout of its own, at full
size.

Operations and lines are cut to 16, the fewest that keep the operand table and the line store in
macros. All 32 trackers are kept, so the issue picks and the tracker lookups have their full
width, and only the slot decode is shallower, by two levels (16 lines against 64).

The issue paths are the ones to watch at full size. An earlier form of the same wrapper, with the
line write data as an input, synthesized at the full configuration to 71,716 cells, and its
estimate missed by 87.3 ps between registers (the tracker's wait slot into the line store state)
and by 123.3 ps to ``hit_issue_o``. ``make synth`` of the whole block lists no memory-pipeline
path among its worst, so the two syntheses disagree, and neither is routed at full size. The
routed slacks below were read by hand from ``make pnr-issue`` in the same way as for the lock
engine, on the issue stage before the replay turn was added. The turn adds one flop and a gate
on the victim read and fill selects, and the released issue layout meets with 55.7 ps at the
slow corner (see Results).

.. list-table:: Issue stage paths by endpoint (setup slack in ps, slow corner)
   :header-rows: 1
   :widths: 34 22 22 22

   * - Endpoint
     - Full-size wrapper, synthesis estimate
     - Reduced, synthesis estimate
     - Reduced, routed
   * - ``u_line_store.state_q``
     - -87.3, from ``u_line_tracker.wait_slot_q``
     - not among the four worst, so above 62.7
     - 303.0, from ``u_line_tracker.wait_slot_q``
   * - ``u_issue.r_item_q``
     - -78.5, from ``u_line_store.evicting_q``
     - 62.7, from ``u_line_store.evicting_q``
     - 311.6, from ``u_line_tracker.slot_q``
   * - ``u_line_store.tag_q``
     - not among the four worst
     - not among the four worst, so above 62.7
     - 383.4, from ``u_line_tracker.wait_slot_q``
   * - ``write_clean_take_o`` (output)
     - -110.9, from ``u_issue.page_write_through_q``
     - 25.2, from ``u_line_store.evicting_q``
     - 63.5

Register block
--------------

The register block grows with the lock and barrier counts. Each lock has a 27-bit LockMode
register and 49 port bits (its mode, busy bit and count), and each barrier has 74 bits of
configuration and 149 port bits (its configuration, state, busy bit and release time). The read
selects grow with both. At full size the block has 53,830 cells and 23,046 ports (``make
synth-unit UNIT=bfa_regs``).

We keep every lock and cut the barriers to 8, because the worst paths of the block run through
the lock registers:

- The busy check of a LockMode write is the worst path between registers, at full size (22.0 ps
  by the estimate) and in the reduced synthesis (9.6 ps). The registered lock number selects the
  lock's mode and count, the count is compared with its initial count, and every stored mutex
  number is compared with the lock number, so that the busy bits of the lock engine pass through
  one AND-OR tree. The result decides the refusal, and the commit enables every configuration
  register. With all 256 locks the lock select, the mutex tree and the fan-out to the LockMode
  registers are the same as at full size.
- The error capture (ErrCount and the error record) does not depend on the configuration.
- The 256 page attributes and the status-word read of 128 threads keep their full size.

Only the barrier select is shallower, by three levels (8 barriers against 64). It feeds the
barrier reads and the busy check of a barrier write, and at full size neither path is among the
four worst of its kind in the estimate. The barrier unit's side of these paths is laid out in
``barrier_half``. With 16 barriers the wrapper synthesized to 38,804 cells, which leaves little
margin under the limit. Half of each (128 locks and 32 barriers) gave 27,812 cells and 12,006 ports and was laid
out with 114.7 ps of setup slack at WC, but its lock select and mutex tree are a level shallower.
These figures come from the same scripts as ``make synth-unit`` and ``make pnr-unit``, with the
wrapper's configuration edited.

The wrapper passes every port straight through, as the barrier's does, because the unit meets
its port budgets at full size. The die sized for 36,482 cells has 16,616 pin places for the
14,702 ports, so the pin settings are those of every other layout. The Verilator lint build
``layout_regs`` reads one waiver of its own (``syn/bfa_layout_regs.vlt``), for the 6-bit barrier
number that indexes the 8-entry busy vector in one of the block's assertions.

The routed slacks below were read by hand from the routed database of ``make pnr-unit
LAYOUT=regs_all_locks``, timed in the router with the extracted parasitics at WC. The two
synthesis estimates differ by up to 64 ps on paths that do not depend on the configuration
(``release_write_valid_o``), so they do not rank the two sizes.

.. list-table:: Register block paths by endpoint (setup slack in ps, slow corner)
   :header-rows: 1
   :widths: 28 24 24 24

   * - Endpoint
     - Full size, ``make synth-unit UNIT=bfa_regs`` estimate
     - Reduced, synthesis estimate
     - Reduced, routed
   * - ``u_regs.lock_cfg_q``
     - 22.0, from ``address_q``
     - 9.6, from ``address_q``
     - 187.0 from ``address_q``, 161.5 from ``lock_count_i``
   * - ``u_regs.record_q``
     - not among the four worst
     - not among the four worst
     - 127.7, from ``lock_count_i``
   * - ``u_regs.count_q``
     - 38.5, from ``error_valid_i``
     - 1.9, from ``error_valid_i``
     - 123.6, from ``error_valid_i``
   * - ``release_write_valid_o`` (output)
     - 145.2, from ``address_q``
     - 81.6, from ``address_q``
     - 277.7
   * - ``status_read_thread_o`` (output)
     - 219.9, from ``apb_req_i``
     - 230.2, from ``apb_req_i``
     - 127.7

The error record's worst routed path starts at a lock count, because the commit of a write also
clears the record, and the count compare decides the commit.

Dual-die netlist
================

``make gates`` runs the netlist of ``make synth-dual``
(``build/synth/bfa_dual_die_top/bfa_dual_die_top.v``) after the single-die one, in two entries
of ``dv/tests.txt``. It fails when that netlist is missing or older than a file in ``rtl/`` or
``syn/bfa_dual_die_top.sv``, and either part failing fails the target. The netlist has no
parameters, so ``dv/gate/bfa_top_dual_netlist.sv`` gives it the name and ``Cfg`` parameter of
the RTL top and refuses any configuration but ``BfaDualDieCfg``. That file is read only with the
netlist.

- ``dual_smoke_ports`` builds the dual-die testbench with ``GATE_LEVEL`` defined, around two
  instances of the netlist, and runs ``dual_smoke``. As in ``gate_smoke_ports``, the probes of
  the memory pipeline, the sync lane and the revoke slot rest, and each die's sync model
  predicts its own lane from the ports. The link adapter, the link checkers and the package
  model run unchanged. Its file list (``dv/gate/dual_tb.f``) repeats the bench files of
  ``dv/dual/tb.f`` without the sync lane's bound checker, which reaches into the RTL.
- ``reset_x_dual`` is ``reset_x`` at ``BfaDualDieCfg``. It also requires the 128 peer wake lines
  (``fwd_wake_o``) to be known in each of the 500 cycles.

``make test`` runs both entries on the RTL in the simulator, in about 5 s each.

The netlist below came from ``make synth-dual`` of the RTL with the ports' own zero answers for
bit-15 status reads that find the link down and the waiter pool's change for the dual-die paths
(1,286,629 cells, 34.7 ps to spare by the estimate). The single-die part of the same ``make
gates`` passed too.

==================== ========================================================== =======
Test                 Result                                                     Seconds
==================== ========================================================== =======
``dual_smoke_ports`` passed, 2,425 checks, as on the RTL                             18
``reset_x_dual``     passed, every control output known in all 500 cycles             3
==================== ========================================================== =======

Both had passed on the netlist of the RTL after the lock engine's re-pipelining (1,305,404
cells), and on those of two earlier forms of the RTL, before the re-pipelining
(1,260,949 and 1,262,148 cells). As a check of the dual-die bench, a copy of the first with the
inverter that drives ``fwd_req_valid_o`` changed to a buffer failed ``dual_smoke_ports`` in
reset, where the link checker found a link valid high. ``reset_x_dual`` passed on that copy,
because the output stays known. We ran the single-die entries of ``make gates`` by hand on a
single-die netlist of the first of those forms (the target refused it as older than the files of
``rtl/`` in the working tree), and both passed with the present ``tb_reset_x``.
