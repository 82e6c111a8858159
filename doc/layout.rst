======
Layout
======

The whole block is about 740,000 cells, so we place and route it unit by unit, and each unit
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
Pin layers           M4 and M6, M5 and M7  ``bfa_execute`` has 4,267 ports and ``bfa_regs``
                                           11,245. With pins on one layer each way and two
                                           tracks apart they did not fit the die's edge, and
                                           the pin placer stopped.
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
ones over 40,000 cells, are covered by the reduced-size layouts of the top and its large units.

- ``bfa_axi_port``, ``bfa_coh_agent``, ``bfa_execute``, ``bfa_regs`` and ``bfa_thread_status``
  are the largest units with registered ports. Together they hold about 136,000 of the
  synthesized cells.
- ``bfa_atomic_alu`` and ``bfa_snoop_intake`` lie inside ``bfa_execute`` and ``bfa_coh_agent``.
  We keep them in the list as short runs (about two minutes each) that check the flow itself.
- ``bfa_barrier`` meets at its ports but has 75,351 cells, so it is laid out with 32 of its 64
  barriers (``barrier_half``, the wrapper ``bfa_layout_barrier``), which gives 38,471 cells.
  Every barrier has the same logic, and only the barrier number's decode is narrower. The
  wrapper is outside ``make lint``, and Verilator warns at this size that 6-bit barrier numbers
  index 32-entry vectors.
- ``bfa_resp_slots``, ``bfa_resp_order`` and ``bfa_axi_read_path`` meet at their ports too, but
  they are laid out inside ``bfa_axi_port``. We leave their own runs out to keep ``make pnr``
  under half an hour on three cores.

Results
-------

Slacks are in picoseconds and area is the standard-cell area. The figures come from one ``make
pnr`` run of all eight layouts on three cores, which took 22 minutes on a machine shared with
other jobs. Every layout ends with every net routed, no DRC violation and no negative slack at
either corner.

================= ================ ============= ========== ======== ======= ======== ======= === ======== =======
Layout            Cells, synthesis Cells, layout Area (um²) WC setup WC hold BC setup BC hold DRC Unrouted Minutes
================= ================ ============= ========== ======== ======= ======== ======= === ======== =======
``atomic_alu``               6,634         7,965        988     73.3    16.1    540.5    27.6   0        0     1.6
``snoop_intake``             2,558         3,221        440    154.7    20.7    267.9    27.6   0        0     1.5
``thread_status``           16,488        23,895      3,039     54.5    15.0    528.1    24.7   0        0     4.0
``execute``                 21,621        31,793      3,910     41.4    27.9    193.4    18.5   0        0     2.0
``regs``                    24,193        40,179      5,160    262.9    54.5    300.2    29.6   0        0     2.9
``coh_agent``               34,080        52,502      6,539    355.7    39.4    637.8    24.9   0        0     3.1
``axi_port``                39,207        47,374      6,379    108.9    43.8    579.9     9.9   0        0     3.2
``barrier_half``            38,471        51,555      7,093     92.8    42.8    214.3    30.9   0        0     3.5
================= ================ ============= ========== ======== ======= ======== ======= === ======== =======

The 40,000-cell limit is applied to the synthesized count. The layout adds port buffers, hold
buffers, tie cells and taps, which take four of the layouts past 40,000 cells.

Units not laid out
------------------

The figures are from ``make synth-unit UNIT=NAME``, the synthesis estimate of the layout.

========================= ======= ==================================================================================
Unit                        Cells Reason
========================= ======= ==================================================================================
``bfa_lock_engine``       329,395 Over 40,000 cells. ``cmd_ready_o`` is also combinational from ``cmd_i`` (-398 ps).
``bfa_lock_table``        165,614 Over 40,000 cells, with port-to-port paths (-781 ps).
``bfa_mem_pipe``           95,838 Over 40,000 cells (-134 ps to ``write_clean_take_o``).
``bfa_barrier``            75,351 Over 40,000 cells. Laid out with 32 barriers instead.
``bfa_lock_visitors``      75,208 Over 40,000 cells, with port-to-port paths (-281 ps).
``bfa_waiter_pool``        60,265 Over 40,000 cells, with port-to-port paths (-446 ps).
``bfa_mem_tables``         46,250 Over 40,000 cells, with port-to-port paths (-155 ps).
``bfa_deadline_sched``     39,703 ``linked_i`` to ``unlink_lowest_node_o`` (-156 ps).
``bfa_issue``              24,512 ``tracker_line_i`` to ``replay_issue_o`` (-536 ps).
``bfa_op_table``           18,525 ``read_entry_i`` to ``read_control_o`` (-150 ps).
``bfa_line_store``         16,261 ``inflight_i`` to ``victim_slot_o`` (-60 ps).
``bfa_lock_walker``        14,315 ``inserted_fresh_expired_i`` to ``cut_prior_o`` (-317 ps).
``bfa_line_tracker``       10,823 ``join_tracker_i`` to ``link_from_o`` (-10 ps).
``bfa_dispatch``            6,201 ``req_i`` to ``req_ready_o`` (-47 ps).
``bfa_resp_read_return``    4,329 ``done_i`` to ``read_pop_slot_o`` (-77 ps).
``bfa_axi_write_path``      3,341 ``w_valid_i`` to ``op_lane_next_o`` (-16 ps).
``bfa_resp_write_return``   1,830 ``sync_slot_i`` to ``write_pop_slot_o`` (-107 ps).
``bfa_arrival_arbiter``       354 ``in_stamp_i`` to ``in_ready_o`` (-42 ps).
``bfa_resp_slots``         32,499 Meets (+35 ps). Laid out inside ``bfa_axi_port``.
``bfa_resp_order``         17,655 Meets (+0.1 ps). Laid out inside ``bfa_axi_port``.
``bfa_axi_read_path``       1,646 Meets (+8 ps). Laid out inside ``bfa_axi_port``.
========================= ======= ==================================================================================
