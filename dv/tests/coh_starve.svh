// Coherent wait behind a saturated bank

class coh_starve_test extends coh_test_base;
  localparam int WaitLimit = 256;
  int warmup_cycles  = 2000;
  int measure_cycles = 20000;
  int bank;
  int hit_row;
  bit feeding;

  function new();
    name   = "coh_starve";
    budget = 80000;
  endfunction

  // Refresh close to DDR5 at 360 MHz: 3.9 us period, 120 cycles blackout
  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) begin
      env.backend[subch].refresh_period = 1400;
      env.backend[subch].refresh_length = 120;
    end
  endfunction

  // Row hits to one bank in each subchannel, as best-effort single-line reads
  task feed_axi(lmf_env env);
    while (feeding) begin
      foreach (env.master[port]) begin
        if (env.master[port].ar_queued < 8) begin
          axi_burst b = gen.single_line(
              gen.line_in_bank($urandom_range(NumSubch - 1), bank, hit_row)
          );
          b.id = AxiIdWidth'($urandom_range(15));
          b.qos = 4'd0;
          b.delay = 0;
          env.master[port].read(b);
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Home node reads of other rows of the same bank, 16 outstanding per subchannel
  task feed_home(lmf_env env);
    while (feeding) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        if (home.queued(subch) < 2) begin
          int row;
          do row = $urandom_range((1 << RowWidth) - 1); while (row == hit_row);
          home.read(line_addr_t'(gen.line_in_bank(subch, bank, row)));
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  function void restart_figures();
    foreach (home.worst_wait[subch]) begin
      home.worst_wait[subch] = 0;
      home.wait_sum[subch]   = 0;
      home.wait_count[subch] = 0;
    end
  endfunction

  virtual task coh_body(lmf_env env);
    longint unsigned commands[NumSubch];
    longint unsigned worst = 0;
    int full_cycles[NumSubch];

    bank = $urandom_range(NumBanks - 1);
    hit_row = $urandom_range((1 << RowWidth) - 1);
    $display("[%0d] %s: bank %0d, AXI row %0h, refresh every %0d cycles for %0d", env.cycle(),
             name, bank, hit_row, env.backend[0].refresh_period, env.backend[0].refresh_length);
    feeding = 1;
    fork
      feed_axi(env);
      feed_home(env);
    join_none

    env.wait_cycles(warmup_cycles);
    restart_figures();
    foreach (commands[subch]) commands[subch] = env.backend[subch].commands;
    for (int step = 0; step < measure_cycles / 100; step++) begin
      env.wait_cycles(100);
      for (int subch = 0; subch < NumSubch; subch++) begin
        if (home.outstanding[subch] == home.credits_total) full_cycles[subch]++;
      end
      if (step % 20 == 19) begin
        $display("[%0d] %s: worst coherent wait %0d and %0d cycles over %0d and %0d picks",
                 env.cycle(), name, home.worst_wait[0], home.worst_wait[1], home.wait_count[0],
                 home.wait_count[1]);
      end
    end
    feeding = 0;

    // Figures of the measuring window
    for (int subch = 0; subch < NumSubch; subch++) begin
      $display(
          "%s: subch %0d: %0d commands in %0d cycles, 16 coherent reads outstanding in %0d of %0d samples",
          name, subch, env.backend[subch].commands - commands[subch], measure_cycles,
          full_cycles[subch], measure_cycles / 100);
      $display(
          "%s: subch %0d: coherent wait from admission to dispatch, worst %0d cycles (picked at %0d), mean %0.1f over %0d",
          name, subch, home.worst_wait[subch], home.worst_wait_cycle[subch],
          home.wait_count[subch] == 0 ? 0.0 : real'(home.wait_sum[subch]) / real'(home.wait_count[subch]),
          home.wait_count[subch]);
      if (home.worst_wait[subch] > worst) worst = home.worst_wait[subch];
      if (home.wait_count[subch] < 100) begin
        error($sformatf(
              "%s: subch %0d: only %0d coherent picks measured", name, subch, home.wait_count[subch]
              ));
      end
    end
    $display("%s: worst coherent wait %0d cycles (target at most %0d)", name, worst, WaitLimit);
    if (worst > WaitLimit) begin
      error($sformatf(
            "%s: a coherent request waited %0d cycles from admission to dispatch, above %0d",
            name,
            worst,
            WaitLimit
            ));
    end
    home.queue.delete();
    finish(env, 20000, name);
  endtask
endclass
