# The bounded proof runs to depth 11: reset, then ten cycles of commands.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 11
timeout 840

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -D SYNTHESIS -D FORMAL -G FixedStart=1 --top bfa_lock_formal -f lock.f
cover: read_slang -D SYNTHESIS -D FORMAL -G FixedStart=1 --top bfa_lock_formal -f lock.f
prep -top bfa_lock_formal
chformal -remove bfa_lock_formal/h_*

[files]
lock.f
rtl ../rtl
formal/bfa_lock_formal.sv bfa_lock_formal.sv
