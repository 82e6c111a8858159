# One induction step per property or helper of the free-timebase set, each after a cycle in
# which the whole set held (see the one-step checks in the monitor). Together with the base
# case these prove the set unbounded.
[tasks]
base
onewriter : step
writeralone : step
wakeowed : step
queuefresh : step
onewakekind : step
descriptors : step
holders : step
stage1 : step
walks : step
queues : step
waits : step

[options]
base: mode bmc
base: depth 3
step: mode prove
step: depth 2
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D LOCK_HELPERS -G FreeTime=1 --top bfa_lock_formal -f lock.f
prep -top bfa_lock_formal
flatten
cutpoint w:u_lock_engine.u_deadline_sched.deadline_q w:u_lock_engine.u_deadline_sched.ahead_q
opt_clean
chformal -remove bfa_lock_formal/a_* bfa_lock_formal/h_deadlines_sound
step: chformal -remove bfa_lock_formal/h_*
onewriter: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/s_one_writer %d
writeralone: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/s_writer_alone %d
wakeowed: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/s_wake_owed %d
queuefresh: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/s_queue_fresh %d
onewakekind: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/s_one_wake_kind %d
descriptors: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/s_descriptors %d
holders: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/s_holders %d
stage1: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/s_stage1 %d
walks: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/s_walks %d
queues: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/s_queues %d
waits: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/s_waits %d

[files]
lock.f
rtl ../rtl
formal/bfa_lock_formal.sv bfa_lock_formal.sv
