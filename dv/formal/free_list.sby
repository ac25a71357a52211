[tasks]
pool
rob

[options]
mode prove

[engines]
abc pdr

[script]
pool: read_slang -G Entries=8 -G Frees=1 --top lmf_free_list_formal lmf_free_list.sv lmf_free_list_formal.sv
rob: read_slang -G Entries=8 -G Frees=2 --top lmf_free_list_formal lmf_free_list.sv lmf_free_list_formal.sv
prep -top lmf_free_list_formal
async2sync

[files]
../../rtl/lmf_free_list.sv
lmf_free_list_formal.sv
