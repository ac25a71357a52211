[tasks]
pair
sets

[options]
mode prove

[engines]
abc pdr

[script]
pair: read_slang -G NumSets=2 -G NumGroups=2 -G CountWidth=3 --top lmf_rh_request_formal lmf_pkg.sv lmf_rh_count.sv lmf_rh_request_formal.sv
sets: read_slang -G NumSets=8 -G NumGroups=2 -G CountWidth=4 --top lmf_rh_request_formal lmf_pkg.sv lmf_rh_count.sv lmf_rh_request_formal.sv
prep -top lmf_rh_request_formal
async2sync

[files]
../../rtl/lmf_pkg.sv
../../rtl/lmf_rh_count.sv
lmf_rh_request_formal.sv
