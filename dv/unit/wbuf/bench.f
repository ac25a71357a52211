dv/unit/wbuf/lmf_wbuf_tb.sv
