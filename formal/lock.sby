# The bounded proof runs to depth 11: reset, then ten cycles of commands. The induction task
# adds the engine helpers and tries the ownership properties unbounded. It is not part of
# make formal, because its step did not finish within 15 minutes.
[tasks]
bmc
cover
induct

[options]
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 11
induct: mode prove
induct: depth 2
bmc: timeout 900
cover: timeout 300
induct: timeout 900

[engines]
bmc: abc bmc3
cover: smtbmc yices
induct: smtbmc yices

[script]
bmc: read_slang -D SYNTHESIS -D FORMAL -G FixedStart=1 --top bfa_lock_formal -f lock.f
cover: read_slang -D SYNTHESIS -D FORMAL -G FixedStart=1 --top bfa_lock_formal -f lock.f
induct: read_slang -D SYNTHESIS -D FORMAL -D LOCK_HELPERS -G FixedStart=1 --top bfa_lock_formal -f lock.f
prep -top bfa_lock_formal
induct: chformal -remove bfa_lock_formal/a_wake_owed bfa_lock_formal/a_queue_fresh bfa_lock_formal/a_one_wake_kind bfa_lock_formal/a_grant_in_time bfa_lock_formal/a_timeout_on_time bfa_lock_formal/a_wait_bounded bfa_lock_formal/a_handoff_bounded

[files]
lock.f
rtl ../rtl
formal/bfa_lock_formal.sv bfa_lock_formal.sv
