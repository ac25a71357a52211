rtl/lmf_pkg.sv
rtl/sim/fakeregfile_64x64.sv
dv/gate/lmf_reset_x_tb.sv
