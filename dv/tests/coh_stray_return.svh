// Credit return without a credit

class coh_stray_return_test extends coh_test_base;
  function new();
    name   = "coh_stray_return";
    budget = 40000;
  endfunction

  // Spend every credit of a subchannel on reads that the back end holds, then
  // return one credit that the home node does not have
  task stray_return(lmf_env env, int subch, int returns, string what);
    longint unsigned start = env.cycle();
    longint unsigned admissions_before = home.admissions;
    longint unsigned granted_before;

    // Hold every credit with slow reads
    env.backend[subch].latency_min = 400;
    env.backend[subch].latency_max = 500;
    for (int i = 0; i < home.credits_total; i++) home.read(line_in_subch(subch));
    while ((home.credits[subch] > 0 || home.queue.size() > 0 ||
            home.admissions - admissions_before < home.credits_total) &&
           env.cycle() - start < 1000) begin
      @(posedge env.sys.clk);
    end
    if (home.credits[subch] != 0 || home.outstanding[subch] != home.credits_total) begin
      error($sformatf(
            "%s: home node holds %0d credits with %0d outstanding",
            what,
            home.credits[subch],
            home.outstanding[subch]
            ));
    end

    // Return credits it does not hold; no grant may follow while every read waits
    granted_before = home.granted[subch];
    home.stray_returns[subch] = returns;
    env.wait_cycles(40);
    $display("[%0d] %s: %0d stray returns sent, %0d credits granted since", env.cycle(), what,
             returns, home.granted[subch] - granted_before);
    if (home.granted[subch] != granted_before) begin
      error($sformatf(
            "%s: %0d credits granted with all %0d outstanding",
            what,
            home.granted[subch] - granted_before,
            home.credits_total
            ));
    end

    // Answer the reads and count the credits again
    env.backend[subch].latency_min = 8;
    env.backend[subch].latency_max = 40;
    finish(env, 4000, what);
    env.wait_cycles(40);
    if (home.credits[subch] != home.credits_total) begin
      error($sformatf(
            "%s: home node holds %0d credits, expected %0d",
            what,
            home.credits[subch],
            home.credits_total
            ));
    end
  endtask

  virtual task coh_body(lmf_env env);
    wait_credits(env, 200, {name, " opening"});

    // Take each subchannel, once with one stray return and once with three
    for (int subch = 0; subch < NumSubch; subch++) begin
      stray_return(env, subch, 1, $sformatf("%s subch %0d, one return", name, subch));
      stray_return(env, subch, 3, $sformatf("%s subch %0d, three returns", name, subch));
    end

    // Run traffic afterwards
    for (int i = 0; i < 40; i++) random_request(line_in_subch(i % NumSubch));
    finish(env, 4000, {name, " traffic after the stray returns"});
  endtask
endclass
