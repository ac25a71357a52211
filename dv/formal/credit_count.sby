[tasks]
back_end
forward

[options]
mode prove

[engines]
abc pdr

[script]
back_end: read_slang -G Max=16 -G ResetFull=0 --top lmf_credit_count_formal lmf_credit_count.sv lmf_credit_count_formal.sv
forward: read_slang -G Max=4 -G ResetFull=1 --top lmf_credit_count_formal lmf_credit_count.sv lmf_credit_count_formal.sv
prep -top lmf_credit_count_formal
async2sync

[files]
../../rtl/lmf_credit_count.sv
lmf_credit_count_formal.sv
