rtl/bfa_pkg.sv
rtl/bfa_mem_pkg.sv
rtl/bfa_lock_pkg.sv
rtl/bfa_ram_1r1w.sv
rtl/bfa_fifo.sv
rtl/bfa_reg_slice.sv
rtl/bfa_rotate_pick.sv
rtl/bfa_prefix_add.sv
rtl/bfa_age_pick.sv
rtl/bfa_arrival_arbiter.sv
rtl/bfa_axi_beat_addr.sv
rtl/bfa_resp_order.sv
rtl/bfa_resp_read_return.sv
rtl/bfa_resp_write_return.sv
rtl/bfa_resp_slots.sv
rtl/bfa_axi_write_path.sv
rtl/bfa_axi_read_path.sv
rtl/bfa_axi_port.sv
rtl/bfa_dispatch.sv
rtl/bfa_line_tracker.sv
rtl/bfa_op_table.sv
rtl/bfa_line_store.sv
rtl/bfa_issue.sv
rtl/bfa_atomic_alu.sv
rtl/bfa_execute.sv
rtl/bfa_mem_tables.sv
rtl/bfa_mem_pipe.sv
rtl/bfa_snoop_intake.sv
rtl/bfa_coh_agent.sv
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
rtl/bfa_barrier.sv
rtl/bfa_thread_status.sv
rtl/bfa_regs.sv
rtl/bfa_peer_link_requester.sv
rtl/bfa_peer_link_home.sv
rtl/bfa_peer_link.sv
rtl/bfa_top.sv
