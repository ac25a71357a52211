// Luskentyre-MCFE tests

package lmf_tests_pkg;
  import lmf_pkg::*;
  import lmf_tb_pkg::*;

  `include "lmf_read_gen.svh"
  `include "rd_smoke.svh"
  `include "rd_random.svh"
  `include "rd_narrow_wrap.svh"
  `include "rd_errors.svh"
  `include "rd_burst_forms.svh"
  `include "reset_mid_traffic.svh"
  `include "idle_latency.svh"
  `include "dispatch_rate.svh"
  `include "rob_limits.svh"
  `include "rob_slow_line.svh"
  `include "random_start.svh"
  `include "lmf_wr_gen.svh"
  `include "wr_random.svh"
  `include "wr_idle_latency.svh"
  `include "wr_line_rate.svh"
  `include "wr_same_line.svh"
  `include "wr_same_cycle.svh"
  `include "wr_partial_read.svh"
  `include "wr_narrow_wrap.svh"
  `include "wr_narrow_strb.svh"
  `include "wr_data_stall.svh"
  `include "wr_drain_urgent.svh"
  `include "wr_mode_deadlock.svh"
  `include "wr_reset.svh"
  `include "wr_forward_burst.svh"
  `include "wr_starve_pinned.svh"
  `include "wr_watermark.svh"
  `include "wr_strobe_lanes.svh"
  `include "bank_cap_copy.svh"
  `include "rob_reserve_one.svh"
  `include "rob_free_point.svh"
  `include "csr_regs.svh"
  `include "csr_refuse.svh"
  `include "csr_errors.svh"
  `include "err_capture.svh"
  `include "csr_reset.svh"
  `include "err_overflow.svh"
  `include "quiesce_remap.svh"
  `include "quiesce_remap_release.svh"
  `include "quiesce_wdata.svh"
  `include "coh_base.svh"
  `include "coh_smoke.svh"
  `include "coh_random.svh"
  `include "coh_starve.svh"
  `include "coh_latency.svh"
  `include "coh_latency_mixed.svh"
  `include "coh_latency_writes.svh"
  `include "coh_mark.svh"
  `include "coh_ack_bound.svh"
  `include "coh_pool_full.svh"
  `include "coh_quiesce.svh"
  `include "coh_errors.svh"
  `include "coh_reset.svh"
  `include "coh_stray_return.svh"
  `include "coh_ack_gaps.svh"
  `include "coh_rsp_mix.svh"
  `include "coh_credit_exact.svh"
  `include "coh_tag_reuse.svh"
  `include "coh_credit_full.svh"
  `include "coh_err_quiesce.svh"
  `include "coh_absent.svh"
  `include "bw_share.svh"
  `include "dt_sweep.svh"
  `include "dt_reach.svh"
  `include "row_hits.svh"
  `include "pick_race_base.svh"
  `include "select_candidate_base.svh"
  `include "fwd_pin_race.svh"
  `include "wr_reuse_forward.svh"
  `include "bank_cap_race.svh"
  `include "coh_merge_edge.svh"
  `include "coh_axi_merge.svh"
  `include "select_data_complete.svh"
  `include "fwd_select_candidate.svh"
  `include "merge_select_candidate.svh"
  `include "release_soak.svh"
  `include "qos_latency.svh"
  `include "csr_zero_reserve.svh"
  `include "apb_unaligned.svh"
  `include "lmf_wr_gated.svh"
  `include "w_withhold.svh"
  `include "quiesce_copy.svh"
  `include "quiesce_wait_data.svh"
  `include "wr_admit_order.svh"
  `include "wr_decerr_mixed.svh"
  `include "lmf_bank_turns.svh"
  `include "bank_share.svh"
  `include "bank_turn.svh"
  `include "ring_window.svh"
  `include "refresh_sb_base.svh"
  `include "refresh_sb.svh"
  `include "refresh_sb_busy.svh"
  `include "coh_latency_sb.svh"
  `include "refresh_sb_lone.svh"
  `include "refresh_sb_stream.svh"
  `include "refresh_sb_pipeline.svh"
  `include "refresh_sb_urgent.svh"
  `include "refresh_sb_toggle.svh"
  `include "refresh_sb_reset.svh"
  `include "refresh_sb_stuck.svh"
  `include "refresh_sb_order.svh"
  `include "refresh_sb_owed.svh"
  `include "rh_base.svh"
  `include "rh_single.svh"
  `include "rh_double.svh"
  `include "rh_rows.svh"
  `include "rh_cycle.svh"
  `include "rh_hold.svh"
  `include "rh_reset.svh"
  `include "rh_quiesce.svh"
  `include "rh_regs.svh"
  `include "coh_latency_rh.svh"
  `include "dispatch_rate_rh.svh"

  function automatic lmf_test create_test(string name);
    rd_smoke_test rd_smoke;
    rd_random_test rd_random;
    rd_backpressure_test rd_backpressure;
    be_credit_starve_test be_credit_starve;
    refresh_test refresh;
    rd_narrow_wrap_test rd_narrow_wrap;
    rd_errors_test rd_errors;
    reset_mid_traffic_test reset_mid_traffic;
    idle_latency_test idle_latency;
    dispatch_rate_test dispatch_rate;
    rob_limits_test rob_limits;
    random_start_test random_start;
    case (name)
      "rd_smoke": begin
        rd_smoke = new();
        return rd_smoke;
      end
      "rd_random": begin
        rd_random = new();
        return rd_random;
      end
      "rd_backpressure": begin
        rd_backpressure = new();
        return rd_backpressure;
      end
      "be_credit_starve": begin
        be_credit_starve = new();
        return be_credit_starve;
      end
      "refresh": begin
        refresh = new();
        return refresh;
      end
      "rd_narrow_wrap": begin
        rd_narrow_wrap = new();
        return rd_narrow_wrap;
      end
      "rd_errors": begin
        rd_errors = new();
        return rd_errors;
      end
      "reset_mid_traffic": begin
        reset_mid_traffic = new();
        return reset_mid_traffic;
      end
      "idle_latency": begin
        idle_latency = new();
        return idle_latency;
      end
      "dispatch_rate": begin
        dispatch_rate = new();
        return dispatch_rate;
      end
      "dispatch_rate_one_id": begin
        dispatch_rate_one_id_test test = new();
        return test;
      end
      "rob_limits": begin
        rob_limits = new();
        return rob_limits;
      end
      "rob_slow_line": begin
        rob_slow_line_test test = new();
        return test;
      end
      "random_start": begin
        random_start = new();
        return random_start;
      end
      "rd_burst_forms": begin
        rd_burst_forms_test test = new();
        return test;
      end
      "wr_random": begin
        wr_random_test test = new();
        return test;
      end
      "wr_idle_latency": begin
        wr_idle_latency_test test = new();
        return test;
      end
      "wr_line_rate": begin
        wr_line_rate_test test = new();
        return test;
      end
      "wr_same_line": begin
        wr_same_line_test test = new();
        return test;
      end
      "wr_same_cycle": begin
        wr_same_cycle_test test = new();
        return test;
      end
      "wr_partial_read": begin
        wr_partial_read_test test = new();
        return test;
      end
      "wr_narrow_wrap": begin
        wr_narrow_wrap_test test = new();
        return test;
      end
      "wr_narrow_strb": begin
        wr_narrow_strb_test test = new();
        return test;
      end
      "wr_data_stall": begin
        wr_data_stall_test test = new();
        return test;
      end
      "wr_drain_urgent": begin
        wr_drain_urgent_test test = new();
        return test;
      end
      "wr_mode_deadlock": begin
        wr_mode_deadlock_test test = new();
        return test;
      end
      "wr_reset": begin
        wr_reset_test test = new();
        return test;
      end
      "wr_forward_burst": begin
        wr_forward_burst_test test = new();
        return test;
      end
      "wr_starve_pinned": begin
        wr_starve_pinned_test test = new();
        return test;
      end
      "wr_watermark": begin
        wr_watermark_test test = new();
        return test;
      end
      "wr_strobe_lanes": begin
        wr_strobe_lanes_test test = new();
        return test;
      end
      "bank_cap_copy": begin
        bank_cap_copy_test test = new();
        return test;
      end
      "rob_reserve_one": begin
        rob_reserve_one_test test = new();
        return test;
      end
      "rob_free_point": begin
        rob_free_point_test test = new();
        return test;
      end
      "csr_regs": begin
        csr_regs_test test = new();
        return test;
      end
      "csr_refuse": begin
        csr_refuse_test test = new();
        return test;
      end
      "csr_errors": begin
        csr_errors_test test = new();
        return test;
      end
      "err_capture": begin
        err_capture_test test = new();
        return test;
      end
      "csr_reset": begin
        csr_reset_test test = new();
        return test;
      end
      "err_overflow": begin
        err_overflow_test test = new();
        return test;
      end
      "quiesce_remap": begin
        quiesce_remap_test test = new();
        return test;
      end
      "quiesce_remap_release": begin
        quiesce_remap_release_test test = new();
        return test;
      end
      "quiesce_wdata": begin
        quiesce_wdata_test test = new();
        return test;
      end
      "coh_smoke": begin
        coh_smoke_test test = new();
        return test;
      end
      "coh_random": begin
        coh_random_test test = new();
        return test;
      end
      "coh_starve": begin
        coh_starve_test test = new();
        return test;
      end
      "coh_latency": begin
        coh_latency_test test = new();
        return test;
      end
      "coh_latency_mixed": begin
        coh_latency_mixed_test test = new();
        return test;
      end
      "coh_latency_writes": begin
        coh_latency_writes_test test = new();
        return test;
      end
      "coh_ack_bound": begin
        coh_ack_bound_test test = new();
        return test;
      end
      "coh_pool_full": begin
        coh_pool_full_test test = new();
        return test;
      end
      "coh_quiesce": begin
        coh_quiesce_test test = new();
        return test;
      end
      "coh_errors": begin
        coh_errors_test test = new();
        return test;
      end
      "coh_reset": begin
        coh_reset_test test = new();
        return test;
      end
      "coh_stray_return": begin
        coh_stray_return_test test = new();
        return test;
      end
      "coh_absent": begin
        coh_absent_test test = new();
        return test;
      end
      "coh_ack_gaps": begin
        coh_ack_gaps_test test = new();
        return test;
      end
      "coh_credit_exact": begin
        coh_credit_exact_test test = new();
        return test;
      end
      "coh_tag_reuse": begin
        coh_tag_reuse_test test = new();
        return test;
      end
      "coh_credit_full": begin
        coh_credit_full_test test = new();
        return test;
      end
      "coh_err_quiesce": begin
        coh_err_quiesce_test test = new();
        return test;
      end
      "bw_share": begin
        bw_share_test test = new();
        return test;
      end
      "dt_sweep": begin
        dt_sweep_test test = new();
        return test;
      end
      "dt_reach": begin
        dt_reach_test test = new();
        return test;
      end
      "row_hits": begin
        row_hits_test test = new();
        return test;
      end
      "fwd_pin_race": begin
        fwd_pin_race_test test = new();
        return test;
      end
      "wr_reuse_forward": begin
        wr_reuse_forward_test test = new();
        return test;
      end
      "bank_cap_race": begin
        bank_cap_race_test test = new();
        return test;
      end
      "coh_merge_edge": begin
        coh_merge_edge_test test = new();
        return test;
      end
      "coh_axi_merge": begin
        coh_axi_merge_test test = new();
        return test;
      end
      "select_data_complete": begin
        select_data_complete_test test = new();
        return test;
      end
      "fwd_select_candidate": begin
        fwd_select_candidate_test test = new();
        return test;
      end
      "merge_select_candidate": begin
        merge_select_candidate_test test = new();
        return test;
      end
      "qos_latency": begin
        qos_latency_test test = new();
        return test;
      end
      "csr_zero_reserve": begin
        csr_zero_reserve_test test = new();
        return test;
      end
      "apb_unaligned": begin
        apb_unaligned_test test = new();
        return test;
      end
      "release_soak": begin
        release_soak_test test = new();
        return test;
      end
      "w_withhold": begin
        w_withhold_test test = new();
        return test;
      end
      "quiesce_copy": begin
        quiesce_copy_test test = new();
        return test;
      end
      "quiesce_wait_data": begin
        quiesce_wait_data_test test = new();
        return test;
      end
      "wr_admit_order": begin
        wr_admit_order_test test = new();
        return test;
      end
      "wr_decerr_mixed": begin
        wr_decerr_mixed_test test = new();
        return test;
      end
      "coh_mark": begin
        coh_mark_test test = new();
        return test;
      end
      "refresh_sb": begin
        refresh_sb_test test = new();
        return test;
      end
      "refresh_sb_busy": begin
        refresh_sb_busy_test test = new();
        return test;
      end
      "coh_latency_sb": begin
        coh_latency_sb_test test = new();
        return test;
      end
      "refresh_sb_lone": begin
        refresh_sb_lone_test test = new();
        return test;
      end
      "refresh_sb_stream": begin
        refresh_sb_stream_test test = new();
        return test;
      end
      "bank_share": begin
        bank_share_test test = new();
        return test;
      end
      "coh_rsp_mix": begin
        coh_rsp_mix_test test = new();
        return test;
      end
      "bank_turn": begin
        bank_turn_test test = new();
        return test;
      end
      "ring_window": begin
        ring_window_test test = new();
        return test;
      end
      "refresh_sb_pipeline": begin
        refresh_sb_pipeline_test test = new();
        return test;
      end
      "refresh_sb_urgent": begin
        refresh_sb_urgent_test test = new();
        return test;
      end
      "refresh_sb_toggle": begin
        refresh_sb_toggle_test test = new();
        return test;
      end
      "refresh_sb_reset": begin
        refresh_sb_reset_test test = new();
        return test;
      end
      "refresh_sb_stuck": begin
        refresh_sb_stuck_test test = new();
        return test;
      end
      "refresh_sb_order": begin
        refresh_sb_order_test test = new();
        return test;
      end
      "refresh_sb_owed": begin
        refresh_sb_owed_test test = new();
        return test;
      end
      "rh_single": begin
        rh_single_test test = new();
        return test;
      end
      "rh_double": begin
        rh_double_test test = new();
        return test;
      end
      "rh_rows": begin
        rh_rows_test test = new();
        return test;
      end
      "rh_cycle": begin
        rh_cycle_test test = new();
        return test;
      end
      "rh_hold": begin
        rh_hold_test test = new();
        return test;
      end
      "rh_reset": begin
        rh_reset_test test = new();
        return test;
      end
      "rh_quiesce": begin
        rh_quiesce_test test = new();
        return test;
      end
      "rh_regs": begin
        rh_regs_test test = new();
        return test;
      end
      "coh_latency_rh": begin
        coh_latency_rh_test test = new();
        return test;
      end
      "dispatch_rate_rh": begin
        dispatch_rate_rh_test test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endpackage
