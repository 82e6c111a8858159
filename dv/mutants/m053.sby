# m053 is equivalent when S1 never takes a reader's RELEASE while its others-left value is the
# one the fault changes. Proved by induction in the lock monitor's environment at the formal
# sizes, with the peer-down flag free and with the link down.
[tasks]
down
idle

[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc yices

[script]
down: read_slang -D SYNTHESIS -D FORMAL -D PEER_DOWN -G FreeTime=1 --top bfa_lock_formal -f lock.f m053_check.sv
idle: read_slang -D SYNTHESIS -D FORMAL -G FreeTime=1 --top bfa_lock_formal -f lock.f m053_check.sv
prep -top bfa_lock_formal
flatten
cutpoint w:u_lock_engine.u_deadline_sched.deadline_q w:u_lock_engine.u_deadline_sched.ahead_q
opt_clean
chformal -assert -cover -remove bfa_lock_formal/* bfa_lock_formal/*a_m053_unread %d
select -list t:$check t:$assert %u

[files]
../../formal/lock.f
rtl ../../rtl
formal/bfa_lock_formal.sv ../../formal/bfa_lock_formal.sv
m053_check.sv
