# The bounded proof runs to depth 11: reset, then ten cycles of commands, with the peer-down
# flag set at a free time. The mutex task runs
# the same checks to depth 14 with every command on the mutex or the condition variable and no
# LockMode writes, which is deep enough for a SIGNAL's requeue grant wake. The cover task runs to
# depth 13, and the broadcast task to depth 15 for the one cover that needs it, a BROADCAST
# moving its second node, in the mutex task's environment. The prove task closes the properties
# that hold in every state. The induct and pdr tasks try the properties that need no deadline
# arithmetic unbounded, with the engine helpers and a free timebase. They are not part of
# make formal, because neither closes within its 900 s bound. The peerdowncover task shows the
# flag set over a waiting peer node and cleared again. The forward task drives bit-15 commands
# beside a twin engine that never sees them, and forwardcover shows them sent, refused and held.
[tasks]
bmc
mutex
cover
broadcast
prove
induct : unbounded
pdr : unbounded
peerdowncover
forward
forwardcover

[options]
bmc: mode bmc
bmc: depth 11
mutex: mode bmc
mutex: depth 14
peerdowncover: mode cover
peerdowncover: depth 13
forward: mode bmc
forward: depth 11
forwardcover: mode cover
forwardcover: depth 11
cover: mode cover
cover: depth 13
broadcast: mode cover
broadcast: depth 15
prove: mode prove
prove: depth 2
induct: mode prove
induct: depth 2
pdr: mode prove
bmc: timeout 900
mutex: timeout 900
peerdowncover: timeout 300
forward: timeout 900
forwardcover: timeout 300
cover: timeout 300
broadcast: timeout 300
prove: timeout 120
induct: timeout 900
pdr: timeout 900

[engines]
bmc: smtbmc bitwuzla
mutex: smtbmc bitwuzla
peerdowncover: smtbmc yices
forward: smtbmc bitwuzla
forwardcover: smtbmc yices
cover: smtbmc yices
broadcast: smtbmc yices
prove: smtbmc yices
induct: smtbmc yices
# One output for the conjunction, so that every helper strengthens every property
pdr: abc orpos; strash; pdr

[script]
bmc: read_slang -D SYNTHESIS -D FORMAL -D PEER_DOWN -G FixedStart=1 --top bfa_lock_formal -f lock.f
mutex: read_slang -D SYNTHESIS -D FORMAL -G FixedStart=1 -G MutexOnly=1 --top bfa_lock_formal -f lock.f
cover: read_slang -D SYNTHESIS -D FORMAL -G FixedStart=1 --top bfa_lock_formal -f lock.f
peerdowncover: read_slang -D SYNTHESIS -D FORMAL -D PEER_DOWN -G FixedStart=1 --top bfa_lock_formal -f lock.f
forward: read_slang -D SYNTHESIS -D FORMAL -D FORWARD -G FixedStart=1 --top bfa_lock_formal -f lock.f
forwardcover: read_slang -D SYNTHESIS -D FORMAL -D FORWARD -G FixedStart=1 --top bfa_lock_formal -f lock.f
broadcast: read_slang -D SYNTHESIS -D FORMAL -G FixedStart=1 -G MutexOnly=1 --top bfa_lock_formal -f lock.f
prove: read_slang -D SYNTHESIS -D FORMAL --top bfa_lock_formal -f lock.f
unbounded: read_slang -D SYNTHESIS -D FORMAL -D LOCK_HELPERS -G FreeTime=1 --top bfa_lock_formal -f lock.f
prep -top bfa_lock_formal
cover: chformal -cover -remove bfa_lock_formal/c_broadcast_two
peerdowncover: chformal -cover -remove bfa_lock_formal/c_* bfa_lock_formal/c_peer_down_* %d
# The twin engine shows that the other properties are those of the run without bit-15 commands
forward: chformal -remove bfa_lock_formal/a_* bfa_lock_formal/a_forward_* %d
forward: select -assert-count 4 bfa_lock_formal/a_* t:$check t:$assert %u %i
forwardcover: chformal -cover -remove bfa_lock_formal/c_* bfa_lock_formal/c_forward_* %d
broadcast: chformal -cover -remove bfa_lock_formal/c_* bfa_lock_formal/c_broadcast_two %d
# With a free timebase the deadline compares are free as well, so their registers are cut
unbounded: flatten
unbounded: cutpoint w:u_lock_engine.u_deadline_sched.deadline_q w:u_lock_engine.u_deadline_sched.ahead_q
unbounded: opt_clean
prove: chformal -remove bfa_lock_formal/a_one_writer bfa_lock_formal/a_writer_alone bfa_lock_formal/a_wake_owed bfa_lock_formal/a_one_wake_kind bfa_lock_formal/a_grant_in_time bfa_lock_formal/a_timeout_on_time bfa_lock_formal/a_wait_bounded bfa_lock_formal/a_handoff_bounded bfa_lock_formal/a_count_conserved bfa_lock_formal/a_semaphore_grants_first bfa_lock_formal/a_semaphore_no_idle_unit bfa_lock_formal/a_mutex_after_grant bfa_lock_formal/a_move_sound bfa_lock_formal/a_requeue_on_time bfa_lock_formal/a_requeue_lands bfa_lock_formal/a_overflow_refused
unbounded: chformal -remove bfa_lock_formal/a_semaphore_no_idle_unit bfa_lock_formal/a_move_sound bfa_lock_formal/a_grant_in_time bfa_lock_formal/a_timeout_on_time bfa_lock_formal/a_wait_bounded bfa_lock_formal/a_handoff_bounded bfa_lock_formal/h_deadlines_sound bfa_lock_formal/s_grant_in_time bfa_lock_formal/s_timeout_on_time bfa_lock_formal/s_wait_bounded bfa_lock_formal/s_deadlines

[files]
lock.f
rtl ../rtl
formal/bfa_lock_formal.sv bfa_lock_formal.sv
