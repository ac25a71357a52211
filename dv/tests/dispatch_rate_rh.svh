// Sustained dispatch with activation tracking on against off

class dispatch_rate_rh_test extends dispatch_rate_test;
  real rates_off[NumSubch];
  real slack = 0.01;
  int setup = 6000;
  int setup_margin = 400;

  typedef enum int {
    EarlyRefreshes,
    ForcedRefreshes,
    Operations,
    OperationWait,
    LateStarts,
    OperationDelayed,
    OperationDelay,
    RefreshDelayed,
    RefreshDelay,
    CreditBlocked,
    HeldCycles,
    Activations,
    NumFigures
  } figure_e;

  typedef enum int {
    NoCredit,
    PoolEmpty,
    OnManagement,
    OnRefresh,
    OnBusyBanks,
    OnFreeBank,
    NumCauses
  } cause_e;

  // Back-end figures at the start and the end of the measuring window, and
  // the window's cycles without a pick by cause
  longint unsigned marks[2][NumSubch][NumFigures];
  longint unsigned causes[NumSubch][NumCauses];
  bit counting;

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
      env.backend[subch].credits_by_due = 1;
    end
    $display("%s: same-bank refresh, t_REFI %0d, t_RFCsb %0d, credits kept until the ACT", name,
             env.backend[0].refresh_interval, env.backend[0].set_refresh_length);
  endfunction

  function void mark(lmf_env env, int slot);
    foreach (env.backend[subch]) begin
      be_model backend = env.backend[subch];
      marks[slot][subch] = '{
          backend.early_refreshes,
          backend.forced_refreshes,
          backend.manage_ops,
          backend.manage_wait_cycles,
          backend.manage_late_starts,
          backend.manage_delayed_commands,
          backend.manage_delay_cycles,
          backend.refresh_delayed_commands,
          backend.refresh_delay_cycles,
          backend.credit_blocked_cycles,
          backend.held_cycles,
          backend.acts
      };
    end
  endfunction

  function longint unsigned delta(int subch, figure_e figure);
    return marks[1][subch][figure] - marks[0][subch][figure];
  endfunction

  // Sort each cycle without a pick by what held the waiting entries back. A
  // cycle counts for a set operation only when every waiting entry is on a
  // bank of a set in one.
  task classify(lmf_env env);
    longint unsigned last[NumSubch];
    foreach (last[subch]) last[subch] = env.picks[subch];
    foreach (causes[subch, cause]) causes[subch][cause] = 0;
    while (counting) begin
      @(posedge env.sys.clk);
      foreach (env.backend[subch]) begin
        be_model backend = env.backend[subch];
        longint unsigned now = env.cycle();
        int waiting[NumCauses];
        if (env.picks[subch] != last[subch]) begin
          last[subch] = env.picks[subch];
          continue;
        end
        if (backend.credits_held == 0) begin
          causes[subch][NoCredit]++;
          continue;
        end
        foreach (waiting[cause]) waiting[cause] = 0;
        for (int entry = 0; entry < PoolEntries; entry++) begin
          int bank = env.entry_bank[subch][entry];
          int set = set_of_bank(bank);
          if (!env.entry_valid[subch][entry]) continue;
          if (backend.set_in_refresh(set, now)) begin
            waiting[backend.set_refresh_kind[set] == SetManage ? OnManagement : OnRefresh]++;
          end else begin
            waiting[backend.bank_free(bank, now) ? OnFreeBank : OnBusyBanks]++;
          end
        end
        if (waiting[OnFreeBank] > 0) causes[subch][OnFreeBank]++;
        else if (waiting[OnBusyBanks] > 0) causes[subch][OnBusyBanks]++;
        else if (waiting[OnRefresh] > 0) causes[subch][OnRefresh]++;
        else if (waiting[OnManagement] > 0) causes[subch][OnManagement]++;
        else causes[subch][PoolEmpty]++;
      end
    end
  endtask

  // Print where the window's cycles without a pick went, and what refresh
  // and management cost
  function void report_costs(lmf_env env, string label);
    foreach (env.backend[subch]) begin
      $display("%s, tracking %s: subch %0d no pick: no credit %0d, pool empty %0d, all waiting on management %0d,",
               name, label, subch, causes[subch][NoCredit], causes[subch][PoolEmpty],
               causes[subch][OnManagement]);
      $display("%s, tracking %s: subch %0d   on refresh %0d, on busy banks %0d, with an entry on a free bank %0d",
               name, label, subch, causes[subch][OnRefresh], causes[subch][OnBusyBanks],
               causes[subch][OnFreeBank]);
      $display("%s, tracking %s: subch %0d %0d early and %0d forced refreshes, %0d operations, %0.1f cycles from take to start, %0d started late",
               name, label, subch, delta(subch, EarlyRefreshes), delta(subch, ForcedRefreshes),
               delta(subch, Operations), delta(subch, Operations) == 0 ? 0.0 :
               real'(delta(subch, OperationWait)) / real'(delta(subch, Operations)),
               delta(subch, LateStarts));
      $display("%s, tracking %s: subch %0d commands waiting for an operation %0d (%0d cycles), for a refresh %0d (%0d cycles)",
               name, label, subch, delta(subch, OperationDelayed), delta(subch, OperationDelay),
               delta(subch, RefreshDelayed), delta(subch, RefreshDelay));
      $display("%s, tracking %s: subch %0d due credit behind one not due %0d cycles, a bank at RAAMMT %0d cycles, %0d ACTs",
               name, label, subch, delta(subch, CreditBlocked), delta(subch, HeldCycles),
               delta(subch, Activations));
    end
  endfunction

  // Take the figures over the measuring window of dispatch_rate
  task measure(lmf_env env);
    env.wait_cycles(warmup);
    mark(env, 0);
    counting = 1;
    fork
      classify(env);
    join_none
    env.wait_cycles(window);
    counting = 0;
    mark(env, 1);
  endtask

  // Reset the block and the back ends, program the tracking fields and
  // wait out the setup, so that each window starts at the same cycle after
  // reset with the banks closed and the refresh schedule restarted. Only
  // ENABLE differs between the windows.
  task prepare(lmf_env env, csr_map csr, rh_regs_t regs);
    longint unsigned open;
    string label = regs.enable ? "on" : "off";

    // Stop refresh and reset the block
    foreach (env.backend[subch]) env.backend[subch].stop_due_times();
    env.reset_block(8);
    csr.reset();
    open = env.cycle();
    env.wait_open();
    $display("[%0d] %s: block reset for the window with tracking %s", env.cycle(), name, label);

    // Program the fields and wait for the operations that ENABLE starts
    write_tracking(env, csr, regs, name);
    if (regs.enable) wait_tracking_settled(env, setup, {name, " after ENABLE"});

    // Leave the setup the same length in both windows. The margin keeps the
    // last operation outside the set's spacing when its history is dropped.
    if (env.cycle() + longint'(setup_margin) > open + longint'(setup)) begin
      error($sformatf("%s: setup with tracking %s ran %0d cycles, beyond %0d", name, label,
                      env.cycle() - open, setup - setup_margin));
    end
    while (env.cycle() < open + longint'(setup)) @(posedge env.sys.clk);
    foreach (env.backend[subch]) env.backend[subch].restart_banks(env.cycle());
    $display("[%0d] %s: banks closed and refresh restarted, %0d cycles after reset", env.cycle(),
             name, env.cycle() - open);
  endtask

  // Run the window with tracking off, then again from the same state with
  // tracking on at RAAIMT 32 and REF_DEC 16. Both windows replay the same
  // generator state and the same state of the back ends' draws, so that
  // they differ only by tracking as long as the picks agree.
  virtual task run(lmf_env env);
    process thread = process::self();
    string state;
    string backend_state;
    csr_map csr = new(env.build_name == "min");
    rh_regs_t regs = rh_regs_default();
    rh_tally tally = new();
    real difference;
    regs.name_enable = 1;
    regs.raaimt = RaaWidth'(32);
    regs.ref_dec = RaaWidth'(16);

    // Measure with tracking off
    prepare(env, csr, regs);
    state = thread.get_randstate();
    backend_state = env.sampler.get_randstate();
    $display("[%0d] %s: tracking off", env.cycle(), name);
    fork
      measure(env);
    join_none
    super.run(env);
    report_costs(env, "off");
    rates_off = rates;

    // Measure with tracking on
    regs.enable = 1;
    prepare(env, csr, regs);
    thread.set_randstate(state);
    env.sampler.set_randstate(backend_state);
    tally.start(env);
    $display("[%0d] %s: tracking on", env.cycle(), name);
    fork
      measure(env);
    join_none
    super.run(env);
    report_costs(env, "on");
    tally.print(env, name);

    // Compare the windows
    foreach (rates[subch]) begin
      difference = rates[subch] - rates_off[subch];
      $display("%s: subch %0d %0.4f picks per cycle with tracking on, %0.4f off, on minus off %0.4f",
               name, subch, rates[subch], rates_off[subch], difference);
      if (rates[subch] + slack < rates_off[subch]) begin
        error($sformatf("%s: subch %0d at %0.4f with tracking on, %0.4f off", name, subch,
                        rates[subch], rates_off[subch]));
      end
      if (tally.ops(env, subch) == 0) begin
        error($sformatf("%s: subch %0d performed no management operation", name, subch));
      end
    end
  endtask
endclass
