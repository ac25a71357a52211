+define+LMF_GATE_LEVEL
+incdir+dv/tb
+incdir+dv/tests
rtl/lmf_pkg.sv
rtl/sim/fakeregfile_64x64.sv
dv/tb/lmf_tb_if.sv
dv/tb/lmf_tb_pkg.sv
dv/tests/lmf_tests_pkg.sv
dv/tb/lmf_tb.sv
