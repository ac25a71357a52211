// Quiesce with the home node holding credits

class coh_quiesce_test extends coh_test_base;
  localparam int IdleLimit = 64;
  localparam int RegrantLimit = 64;

  function new();
    name   = "coh_quiesce";
    budget = 60000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].rready_percent = 90;
  endfunction

  // Set QUIESCE, poll IDLE, check the wait against the later of the QUIESCE write
  // and the last activity, rewrite a protected register, clear QUIESCE, and see
  // every credit granted again
  task quiesce(lmf_env env, string what);
    bit idle;
    bit [1:0] mode;
    longint unsigned set_cycle;
    longint unsigned idle_cycle;
    longint unsigned from;
    longint unsigned grants_before = home.grants_in_quiesce;
    longint unsigned clear_cycle;
    longint unsigned granted_before[NumSubch];

    csr.write(env, CsrCtrl, 32'h1);
    set_cycle = env.cycle();
    do begin
      csr.read_status(env, idle, mode);
      if (idle && home.outstanding[0] + home.outstanding[1] > 0) begin
        error($sformatf(
              "%s: IDLE high with %0d coherent requests outstanding",
              what,
              home.outstanding[0] + home.outstanding[1]
              ));
      end
    end while (!idle && env.cycle() - set_cycle < 20000);
    idle_cycle = env.cycle();
    from = (last_activity > set_cycle) ? last_activity : set_cycle;
    $display("[%0d] %s: IDLE %0d cycles after QUIESCE, %0d after the last activity", idle_cycle,
             what, idle_cycle - set_cycle, idle_cycle - from);
    if (!idle) begin
      error($sformatf(
            "%s: IDLE still low %0d cycles after QUIESCE (home node holds %0d and %0d)",
            what,
            idle_cycle - set_cycle,
            home.credits[0],
            home.credits[1]
            ));
      csr.write(env, CsrCtrl, 32'h0);
      return;
    end
    if (idle_cycle - from > IdleLimit) begin
      error($sformatf(
            "%s: IDLE rose %0d cycles after the later of QUIESCE and the last activity, above %0d",
            what,
            idle_cycle - from,
            IdleLimit
            ));
    end
    if (home.credits[0] != 0 || home.credits[1] != 0) begin
      error($sformatf(
            "%s: IDLE while the home node still holds %0d and %0d credits",
            what,
            home.credits[0],
            home.credits[1]
            ));
    end
    if (home.grants_in_quiesce != grants_before) begin
      error($sformatf(
            "%s: %0d credits granted while the quiesce request was high, the last at %0d, %0d cycles after it rose",
            what,
            home.grants_in_quiesce - grants_before,
            home.quiesce_grant,
            home.quiesce_grant - home.quiesce_rise
            ));
    end

    // A protected write is taken, and the credits all come back after the clear
    csr.write(env, 12'h168, csr.value[12'h168]);
    granted_before = home.granted;
    csr.write(env, CsrCtrl, 32'h0);
    clear_cycle = env.cycle();
    while (!regranted(
        granted_before
    ) && env.cycle() - clear_cycle < RegrantLimit) begin
      @(posedge env.sys.clk);
    end
    if (!regranted(granted_before)) begin
      error($sformatf(
            "%s: %0d and %0d credits granted %0d cycles after QUIESCE was cleared",
            what,
            home.granted[0] - granted_before[0],
            home.granted[1] - granted_before[1],
            RegrantLimit
            ));
    end
  endtask

  function bit regranted(longint unsigned granted_before[NumSubch]);
    foreach (granted_before[subch]) begin
      if (home.granted[subch] - granted_before[subch] < longint'(home.credits_total)) return 0;
    end
    return 1;
  endfunction

  task traffic(lmf_env env, int count);
    for (int i = 0; i < count; i++) random_request(line_in_subch($urandom_range(1)), 40);
    foreach (env.master[port]) begin
      env.master[port].read(gen.random_read());
      env.master[port].write(gen.random_write());
    end
  endtask

  virtual task coh_body(lmf_env env);
    // Idle home node holding every credit
    wait_credits(env, 200, {name, " opening"});
    quiesce(env, {name, " idle home node"});

    // After traffic has drained
    traffic(env, 40);
    finish(env, 10000, {name, " traffic"});
    quiesce(env, {name, " after traffic"});

    // With requests in flight and credits unspent: slow returns on subchannel 0
    // and a stream the quiesce request cuts into
    for (int round = 0; round < 4; round++) begin
      string what = $sformatf("%s in flight round %0d", name, round);
      env.backend[0].latency_min = 200;
      env.backend[0].latency_max = 400;
      home.send_gap_percent = 50;
      traffic(env, 30);
      env.wait_cycles($urandom_range(60, 10));
      $display("[%0d] %s: QUIESCE with %0d queued, %0d and %0d outstanding, %0d and %0d held",
               env.cycle(), what, home.queue.size(), home.outstanding[0], home.outstanding[1],
               home.credits[0], home.credits[1]);
      if (home.queue.size() > 0 && (home.credits[0] > 0 || home.credits[1] > 0)) begin
        cover_hit("coh_quiesce_credits_unspent");
      end
      quiesce(env, what);
      env.backend[0].latency_min = 8;
      env.backend[0].latency_max = 40;
      home.send_gap_percent = 0;
      finish(env, 10000, what);
    end
  endtask
endclass
