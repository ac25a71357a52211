[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -G Entries=8 --top lmf_sched_age_formal lmf_pkg.sv lmf_sched_age.sv lmf_sched_age_formal.sv
prep -top lmf_sched_age_formal
async2sync

[files]
../../rtl/lmf_pkg.sv
../../rtl/lmf_sched_age.sv
lmf_sched_age_formal.sv
