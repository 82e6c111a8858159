# One induction step per property or helper, each after a cycle in which the whole set held (see
# the one-step checks in the monitor). Once every step and its base case pass, they prove the
# set unbounded. The first set runs with a free timebase, and the timing set with a counting
# one. The bz tasks retry the two steps that yices did not finish with bitwuzla.
[tasks]
base : free check
onewriter : free step
writeralone : free step
wakeowed : free step
queuefresh : free step
onewakekind : free step
countconserved : free step
grantsfirst : free step
overflow : free step
grantnotwaiting : free step
mutexaftergrant : free step
requeueontime : free step
requeuelands : free step
semaphore : free step
moves : free step
descriptors : free step
holders : free step
stage1 : free step
walks : free step
queues : free step
waits : free step
walkbit0 : free step
walkbit1 : free step
walkbit2 : free step
walkbit3 : free step
walkbit4 : free step
walkbit5 : free step
walkbit6 : free step
walkbit8 : free step
queuebit0 : free step
queuebit1 : free step
queuebit2 : free step
queuebit3 : free step
queuebit5 : free step
queuebit6 : free step
queuebit7 : free step
queuebit8 : free step
queuebit9 : free step
queuebit10 : free step
queuebit11 : free step
queuebit12 : free step
queuebit13 : free step
queuebit14 : free step
walkbit2bz : free step bz
queuebit3bz : free step bz
timedbase : timed check
grantintime : timed step
timeoutontime : timed step
waitbounded : timed step
deadlines : timed step

[options]
check: mode bmc
check: depth 3
step: mode prove
step: depth 2
timeout 600

[engines]
~bz: smtbmc yices
bz: smtbmc bitwuzla

[script]
free: read_slang -D SYNTHESIS -D FORMAL -D LOCK_HELPERS -G FreeTime=1 --top bfa_lock_formal -f lock.f
timed: read_slang -D SYNTHESIS -D FORMAL -D LOCK_HELPERS --top bfa_lock_formal -f lock.f
prep -top bfa_lock_formal
flatten
free: cutpoint w:u_lock_engine.u_deadline_sched.deadline_q w:u_lock_engine.u_deadline_sched.ahead_q
opt_clean
chformal -remove bfa_lock_formal/a_*
free: chformal -remove bfa_lock_formal/h_deadlines_sound bfa_lock_formal/s_grant_in_time bfa_lock_formal/s_timeout_on_time bfa_lock_formal/s_wait_bounded bfa_lock_formal/s_deadlines
step: chformal -remove bfa_lock_formal/h_*
onewriter: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_one_writer %d
writeralone: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_writer_alone %d
wakeowed: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_wake_owed %d
queuefresh: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_queue_fresh %d
onewakekind: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_one_wake_kind %d
countconserved: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_count_conserved %d
grantsfirst: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_semaphore_grants_first %d
overflow: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_overflow_refused %d
grantnotwaiting: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_grant_not_waiting %d
mutexaftergrant: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_mutex_after_grant %d
requeueontime: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_requeue_on_time %d
requeuelands: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_requeue_lands %d
semaphore: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_semaphore %d
moves: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_moves %d
descriptors: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_descriptors %d
holders: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_holders %d
stage1: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_stage1 %d
walks: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_walks %d
queues: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_queues %d
waits: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_waits %d
grantintime: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_grant_in_time %d
timeoutontime: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_timeout_on_time %d
waitbounded: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_wait_bounded %d
deadlines: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/s_deadlines %d

walkbit0: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_walk_step?0?.s_walk_bit %d
walkbit1: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_walk_step?1?.s_walk_bit %d
walkbit2: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_walk_step?2?.s_walk_bit %d
walkbit3: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_walk_step?3?.s_walk_bit %d
walkbit4: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_walk_step?4?.s_walk_bit %d
walkbit5: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_walk_step?5?.s_walk_bit %d
walkbit6: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_walk_step?6?.s_walk_bit %d
walkbit8: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_walk_step?8?.s_walk_bit %d
queuebit0: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?0?.s_queue_bit %d
queuebit1: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?1?.s_queue_bit %d
queuebit2: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?2?.s_queue_bit %d
queuebit3: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?3?.s_queue_bit %d
queuebit5: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?5?.s_queue_bit %d
queuebit6: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?6?.s_queue_bit %d
queuebit7: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?7?.s_queue_bit %d
queuebit8: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?8?.s_queue_bit %d
queuebit9: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?9?.s_queue_bit %d
queuebit10: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?10?.s_queue_bit %d
queuebit11: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?11?.s_queue_bit %d
queuebit12: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?12?.s_queue_bit %d
queuebit13: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?13?.s_queue_bit %d
queuebit14: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?14?.s_queue_bit %d
walkbit2bz: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_walk_step?2?.s_walk_bit %d
queuebit3bz: chformal -remove bfa_lock_formal/s_* bfa_lock_formal/g_* %u bfa_lock_formal/g_queue_step?3?.s_queue_bit %d

# A step task must keep exactly its one target, or it would pass with nothing to prove
step: select -assert-count 1 bfa_lock_formal/s_* bfa_lock_formal/g_* %u t:$check t:$assert %u %i

[files]
lock.f
rtl ../rtl
formal/bfa_lock_formal.sv bfa_lock_formal.sv
