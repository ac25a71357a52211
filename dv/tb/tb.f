-f rtl/rtl.f
-f rtl/sim.f
-y rtl
+libext+.sv
+incdir+dv/tb
+incdir+dv/tests
dv/tb/lmf_tb_if.sv
dv/tb/lmf_tb_pkg.sv
dv/tests/lmf_tests_pkg.sv
dv/tb/lmf_tb.sv
dv/formal/lmf_sched_qualify_check.sv
dv/formal/lmf_hazard_tail_check.sv
dv/formal/lmf_sched_wait_check.sv
