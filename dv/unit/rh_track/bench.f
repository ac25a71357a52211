dv/unit/rh_track/lmf_rh_track_tb.sv
