dv/unit/sched/lmf_sched_ref.sv
dv/unit/sched/lmf_sched_tb.sv
dv/formal/lmf_sched_qualify_check.sv
dv/formal/lmf_sched_wait_check.sv
