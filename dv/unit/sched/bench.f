dv/unit/sched/lmf_sched_ref.sv
dv/unit/sched/lmf_sched_tb.sv
