// Coherent dispatch latency beside a saturated bank that is hammered

class coh_latency_rh_test extends coh_latency_test;
  rh_tally tally = new();

  function new();
    super.new();
    name = "coh_latency_rh";
    budget = 120000;
  endfunction

  virtual function string refresh_text(lmf_env env);
    return $sformatf("%s, management operations %0d cycles clear of them",
                     super.refresh_text(env), env.backend[0].manage_refresh_gap);
  endfunction

  // Tracking at its reset fields. The coherent reads to other rows of the
  // saturated bank open a row each, and the AXI row hits then open theirs
  // again, so the bank takes an ACT about every other command.
  virtual task coh_body(lmf_env env);
    rh_regs_t regs = rh_regs_default();
    be_model backend;
    regs.enable = 1;
    regs.name_enable = 1;
    write_tracking(env, csr, regs, name);
    wait_tracking_settled(env, 20000, {name, " after ENABLE"});
    foreach (env.backend[subch]) begin
      foreach (env.backend[subch].raa_peak[b]) env.backend[subch].raa_peak[b] = env.backend[subch].raa[b];
    end
    tally.start(env);
    super.coh_body(env);
    wait_tracking_settled(env, 5000, {name, " after the traffic"});
    tally.print(env, name);

    // The back end's response keeps every bank below RAAMMT
    foreach (env.backend[subch]) begin
      backend = env.backend[subch];
      $display("%s: subch %0d saturated bank %0d took %0d ACTs, its count peaked at %0d (RAAIMT %0d, RAAMMT %0d)",
               name, subch, bank, backend.bank_acts[bank], backend.raa_peak[bank], regs.raaimt,
               regs.raammt);
      foreach (backend.raa_peak[b]) begin
        if (backend.raa_peak[b] >= int'(regs.raammt)) begin
          error($sformatf("%s: subch %0d bank %0d reached %0d, RAAMMT %0d", name, subch, b,
                          backend.raa_peak[b], regs.raammt));
        end
      end
      if (tally.ops(env, subch) == 0) begin
        error($sformatf("%s: subch %0d performed no management operation", name, subch));
      end
    end
  endtask
endclass
