// Sustained dispatch of random reads

class dispatch_rate_test extends lmf_test;
  int  warmup = 2000;
  int  window = 10000;
  real target = 0.97;
  bit  one_id = 0;
  real rates[NumSubch];

  function new();
    name   = "dispatch_rate";
    budget = 60000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].check_data = 1;
      env.master[port].rready_percent = 100;
    end
    foreach (env.backend[subch]) begin
      env.backend[subch].credit_delay_min = 1;
      env.backend[subch].credit_delay_max = 2;
      env.backend[subch].busy_cycles = 4;
      env.backend[subch].row_miss_extra = 4;
      env.backend[subch].latency_min = 10;
      env.backend[subch].latency_max = 40;
    end
    $display("%s: credit delay 1 to 2, bank busy 4 plus 4 on a row miss", name);
    $display("%s: read latency 10 to 40 cycles", name);
    if (one_id) $display("%s: one AXI ID per port", name);
  endfunction

  // Keep every port's AR queue full for the whole window
  task feed(lmf_env env, read_gen gen, longint unsigned stop_cycle);
    while (env.cycle() < stop_cycle) begin
      foreach (env.master[port]) begin
        while (env.master[port].ar_queued < 16) begin
          axi_burst b = gen.single_line(gen.random_line());
          if (one_id) b.id = '0;
          b.delay = 0;
          env.master[port].read(b);
        end
      end
      env.wait_cycles(4);
    end
  endtask

  // Report the lines offered and the cycles in which admission took nothing
  function void report_admission(lmf_env env, int subch, longint unsigned admitted);
    longint unsigned idle = 0;
    if (env.probe == null || env.probe.present !== 1'b1) begin
      error({name, ": no probe of admission in this build of the bench"});
      return;
    end
    for (int cause = 0; cause < lmf_env::NumIdleCauses; cause++) begin
      idle += env.admit_idle[subch][cause];
    end
    $display("%s: subch %0d offered %0d lines by the splitters", name, subch,
             env.lines_offered[subch]);
    $display("%s: subch %0d admitted nothing in %0d cycles: no head %0d,", name, subch, idle,
             env.admit_idle[subch][lmf_env::IdleNoHead]);
    $display("%s: subch %0d   no free entry %0d, class %0d, ROB line %0d,", name, subch,
             env.admit_idle[subch][lmf_env::IdleNoEntry], env.admit_idle[subch][lmf_env::IdleClass],
             env.admit_idle[subch][lmf_env::IdleRobLine]);
    $display("%s: subch %0d   bank cap %0d, other %0d", name, subch,
             env.admit_idle[subch][lmf_env::IdleBankCap],
             env.admit_idle[subch][lmf_env::IdleOther]);
    $display("%s: subch %0d read head refused by the ROB line rule in %0d cycles", name,
             subch, env.rob_line_refused[subch]);

    // The admission event trails the commit by one cycle
    if (idle + admitted > window + 1 || idle + admitted + 1 < window) begin
      error($sformatf(
            "%s: subch %0d %0d idle and %0d admitting cycles in %0d", name,
            subch,
            idle,
            admitted,
            window
            ));
    end
  endfunction

  virtual task run(lmf_env env);
    read_gen gen = new(env.line_ref);
    admit_regs_t admit = admit_regs_default(env.cfg);
    longint unsigned start;
    longint unsigned admits_before[NumSubch];
    real rate;
    gen.id_max = 255;
    start = env.cycle();
    fork
      feed(env, gen, start + warmup + window);
    join_none
    env.wait_cycles(warmup);
    env.start_window();
    env.start_probe_window();
    foreach (admits_before[subch]) admits_before[subch] = env.admits[subch];
    env.wait_cycles(window);

    // Report the rate and where the cycles without a pick went
    foreach (env.picks[subch]) begin
      rate = real'(env.picks[subch] - env.window_picks[subch]) / real'(window);
      rates[subch] = rate;
      $display("%s: subch %0d %0.3f picks per cycle over %0d cycles, target %0.2f", name,
               subch, rate, window, target);
      $display("%s: subch %0d without a pick: %0d cycles short of credit,", name, subch,
               env.no_pick_no_credit[subch]);
      $display("%s: subch %0d   %0d with an empty pool, %0d with entries waiting", name,
               subch, env.no_pick_pool_empty[subch], env.no_pick_waiting[subch]);
      $display("%s: subch %0d   %0d of them with an entry on a free bank", name, subch,
               env.no_pick_bank_ready[subch]);
      foreach (env.master[port]) begin
        $display("%s: subch %0d port %0d holds %0.1f ROB lines, reserve %0d, cap %0d", name,
                 subch, port, real'(env.rob_held_sum[port][subch]) / real'(window),
                 admit.rob_reserve[port], admit.rob_cap[port]);
      end
      $display("%s: subch %0d holds %0.1f entries on average", name, subch,
               real'(env.pending_sum[subch]) / real'(window));
      report_admission(env, subch, env.admits[subch] - admits_before[subch]);
      if (rate < target) begin
        error($sformatf("%s: subch %0d at %0.3f, below %0.2f", name, subch, rate, target));
      end
    end
    foreach (env.master[port]) begin
      $display("%s: port %0d splitter stalled on a full queue %0d and %0d cycles", name, port,
               env.split_queue_full[port][0], env.split_queue_full[port][1]);
      $display("%s: port %0d   on a full ring %0d cycles, burst table full %0d cycles", name,
               port, env.split_ring_full[port], env.burst_table_full[port]);
      $display("%s: port %0d   ring slots busy %0.1f on average, %0d at most", name, port,
               real'(env.ring_busy_sum[port]) / real'(window), env.ring_busy_peak[port]);
    end
    env.wait_quiet(20000, name);
  endtask
endclass

// The same with one AXI ID per port, so that R order, not the ring, limits
// how far a port's lines for one subchannel run ahead
class dispatch_rate_one_id_test extends dispatch_rate_test;
  function new();
    name = "dispatch_rate_one_id";
    one_id = 1;
  endfunction
endclass
