rtl/lmf_pkg.sv
rtl/lmf_rst_sync.sv
rtl/lmf_fifo.sv
rtl/lmf_fifo_head.sv
rtl/lmf_fifo_ram.sv
rtl/lmf_free_list.sv
rtl/lmf_credit_count.sv
rtl/lmf_ram_1r1w.sv
rtl/lmf_addr_map.sv
rtl/lmf_axi_split.sv
rtl/lmf_axi_rd.sv
rtl/lmf_axi_wr_line.sv
rtl/lmf_axi_wr.sv
rtl/lmf_axi_port.sv
rtl/lmf_admit_class.sv
rtl/lmf_admit_arb.sv
rtl/lmf_admit.sv
rtl/lmf_hazard.sv
rtl/lmf_wbuf.sv
rtl/lmf_bank_track.sv
rtl/lmf_sched_age.sv
rtl/lmf_sched_count.sv
rtl/lmf_sched_qualify.sv
rtl/lmf_sched_mode.sv
rtl/lmf_sched_hold.sv
rtl/lmf_sched.sv
rtl/lmf_subch.sv
rtl/lmf_rob_fwd.sv
rtl/lmf_rob_bank.sv
rtl/lmf_rob_ring.sv
rtl/lmf_rob_arb.sv
rtl/lmf_rob.sv
rtl/lmf_coh_credit.sv
rtl/lmf_coh_rsp.sv
rtl/lmf_coh_port.sv
rtl/lmf_qos_bucket.sv
rtl/lmf_qos_share.sv
rtl/lmf_qos_timer.sv
rtl/lmf_qos.sv
rtl/lmf_rh_count.sv
rtl/lmf_rh_tracker.sv
rtl/lmf_rh_track.sv
rtl/lmf_csr_err.sv
rtl/lmf_csr_rh.sv
rtl/lmf_csr.sv
rtl/lmf_top.sv
rtl/lmf_top_min.sv
