dv/unit/fifo_ram/lmf_fifo_ram_tb.sv
