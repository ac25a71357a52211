[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -G Entries=8 -G Lines=3 --top lmf_hazard_tail_formal lmf_pkg.sv lmf_sched_age.sv lmf_hazard.sv lmf_hazard_tail_formal.sv
prep -top lmf_hazard_tail_formal
async2sync

[files]
../../rtl/lmf_pkg.sv
../../rtl/lmf_sched_age.sv
../../rtl/lmf_hazard.sv
lmf_hazard_tail_formal.sv
