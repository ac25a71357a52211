dv/unit/rob/lmf_rob_tb.sv
