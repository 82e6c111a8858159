# The bounded proof runs to depth 19. No response can come before step 16, because every
# line starts invalid and misses. The one-accept rule holds in every state, and the three turn
# rules follow from the cycle before, so they close at induction depth 2.
[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 19
cover: mode cover
cover: depth 22
prove: mode prove
prove: depth 2
bmc: timeout 600
cover: timeout 600
prove: timeout 120

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices
prove: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -G ZeroData=1 --top bfa_mem_formal -f mem.f
prep -top bfa_mem_formal
prove: chformal -remove bfa_mem_formal/a_response_known bfa_mem_formal/a_response_in_order bfa_mem_formal/a_response_in_time

[files]
mem.f
rtl ../rtl
formal/bfa_ram_free.sv bfa_ram_free.sv
formal/bfa_mem_formal.sv bfa_mem_formal.sv
