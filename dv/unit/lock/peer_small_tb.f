+incdir+dv/unit/lock
rtl/bfa_pkg.sv
rtl/bfa_lock_pkg.sv
rtl/bfa_waiter_pool.sv
rtl/bfa_deadline_sched.sv
rtl/bfa_lock_walker.sv
rtl/bfa_lock_visitors.sv
rtl/bfa_lock_queues.sv
rtl/bfa_lock_table.sv
rtl/bfa_lock_node_flags.sv
rtl/bfa_lock_checks.sv
rtl/bfa_lock_cleanup.sv
rtl/bfa_lock_intake.sv
rtl/bfa_lock_s1_regs.sv
rtl/bfa_lock_s1.sv
rtl/bfa_lock_engine.sv
dv/unit/lock/tb_lock_engine_core.sv
dv/unit/lock/tb_bfa_lock_engine_peer_small.sv
