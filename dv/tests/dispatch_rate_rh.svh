// Sustained dispatch with activation tracking on against off

class dispatch_rate_rh_test extends dispatch_rate_test;
  real rates_off[NumSubch];
  real slack = 0.01;

  function new();
    super.new();
    name = "dispatch_rate_rh";
    budget = 150000;
  endfunction

  // Same-bank refresh lowers each count by REF_DEC every t_REFI
  virtual function void configure(lmf_env env);
    super.configure(env);
    foreach (env.backend[subch]) begin
      env.backend[subch].start_same_bank(0);
      env.backend[subch].credit_after_act = 1;
    end
    $display("%s: same-bank refresh, t_REFI %0d, t_RFCsb %0d, credits kept until the ACT", name,
             env.backend[0].refresh_interval, env.backend[0].set_refresh_length);
  endfunction

  // Run the window with tracking off, then again on the same stimulus with
  // tracking on at RAAIMT 32 and REF_DEC 16
  virtual task run(lmf_env env);
    process thread = process::self();
    string state = thread.get_randstate();
    csr_map csr = new(env.build_name == "min");
    rh_regs_t regs = rh_regs_default();
    rh_tally tally = new();

    $display("[%0d] %s: tracking off", env.cycle(), name);
    super.run(env);
    rates_off = rates;

    regs.enable = 1;
    regs.name_enable = 1;
    regs.raaimt = RaaWidth'(32);
    regs.ref_dec = RaaWidth'(16);
    write_tracking(env, csr, regs, name);
    wait_tracking_settled(env, 20000, {name, " after ENABLE"});
    tally.start(env);
    thread.set_randstate(state);
    $display("[%0d] %s: tracking on", env.cycle(), name);
    super.run(env);
    tally.print(env, name);

    foreach (rates[subch]) begin
      $display("%s: subch %0d %0.3f picks per cycle with tracking on, %0.3f off", name, subch,
               rates[subch], rates_off[subch]);
      if (rates[subch] + slack < rates_off[subch]) begin
        error($sformatf("%s: subch %0d at %0.3f with tracking on, %0.3f off", name, subch,
                        rates[subch], rates_off[subch]));
      end
      if (tally.ops(env, subch) == 0) begin
        error($sformatf("%s: subch %0d performed no management operation", name, subch));
      end
    end
  endtask
endclass
