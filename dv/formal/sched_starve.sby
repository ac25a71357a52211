[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -G Entries=8 -G Banks=4 --top lmf_sched_starve_formal lmf_pkg.sv lmf_sched_age.sv lmf_sched_count.sv lmf_sched_starve_formal.sv
prep -top lmf_sched_starve_formal
async2sync

[files]
../../rtl/lmf_pkg.sv
../../rtl/lmf_sched_age.sv
../../rtl/lmf_sched_count.sv
lmf_sched_starve_formal.sv
