// Coherent dispatch latency beside a saturated bank

class coh_latency_test extends coh_test_base;
  localparam int WaitLimit = 256;
  int traffic_cycles = 20000;
  int same_bank_reads = 4;
  bit axi_writes = 0;
  int same_bank_open[NumSubch];
  int bank;
  int hit_row;
  bit feeding;

  // Requests over the limit, counted at each coherent pick
  longint unsigned over_limit;
  longint unsigned over_limit_same_bank;
  longint unsigned worst_same_bank;
  longint unsigned worst_other_bank;

  function new();
    name   = "coh_latency";
    budget = 80000;
  endfunction

  // Refresh close to DDR5 at 360 MHz: 3.9 us period, 120 cycles blackout
  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) begin
      env.backend[subch].refresh_period = 1400;
      env.backend[subch].refresh_length = 120;
    end
  endfunction

  virtual function string refresh_text(lmf_env env);
    return $sformatf("refresh every %0d cycles for %0d", env.backend[0].refresh_period,
                     env.backend[0].refresh_length);
  endfunction

  // Row hits to one bank in each subchannel, as best-effort single-line reads and, with
  // axi_writes, full-line writes as well
  virtual task feed_axi(lmf_env env);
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
        if (axi_writes && env.master[port].aw_queued < 8) begin
          axi_burst b = gen.line_write(
              gen.line_in_bank($urandom_range(NumSubch - 1), bank, hit_row), 1
          );
          b.id = AxiIdWidth'($urandom_range(15));
          b.qos = 4'd0;
          b.delay = 0;
          env.master[port].write(b);
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Home node reads: keep four of each subchannel's 16 outstanding reads on
  // other rows of the saturated bank and send the rest to the other banks. A
  // read counts as open on the bank from its queueing to its pick.
  task feed_home(lmf_env env);
    while (feeding) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        if (home.queued(subch) < 2) begin
          int row;
          int target = bank;
          do row = $urandom_range((1 << RowWidth) - 1); while (row == hit_row);
          if (same_bank_open[subch] >= same_bank_reads) begin
            do target = $urandom_range(NumBanks - 1); while (target == bank);
          end else begin
            same_bank_open[subch]++;
          end
          home.read(line_addr_t'(gen.line_in_bank(subch, target, row)));
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Wait of every coherent entry from its admit event to its pick event
  task measure(lmf_env env);
    bit coherent[NumSubch][PoolEntries];
    bit same_bank[NumSubch][PoolEntries];
    longint unsigned admitted[NumSubch][PoolEntries];
    while (watching) begin
      @(negedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) continue;
      for (int subch = 0; subch < NumSubch; subch++) begin
        admit_evt_t admit = env.events.admit_evt[subch];
        pick_evt_t pick = env.events.pick_evt[subch];
        if (pick.valid === 1'b1 && coherent[subch][pick.entry]) begin
          longint unsigned waited = env.cycle() - admitted[subch][pick.entry];
          coherent[subch][pick.entry] = 0;
          if (same_bank[subch][pick.entry]) same_bank_open[subch]--;
          if (same_bank[subch][pick.entry] && waited > worst_same_bank) worst_same_bank = waited;
          if (!same_bank[subch][pick.entry] && waited > worst_other_bank) worst_other_bank = waited;
          if (waited > WaitLimit) begin
            over_limit++;
            if (same_bank[subch][pick.entry]) over_limit_same_bank++;
          end
        end
        if (admit.valid === 1'b1 && admit.source == SourceCoh && !admit.merged) begin
          int decoded_subch;
          dram_addr_t dram;
          bit beyond;
          env.line_ref.decode(admit.line, decoded_subch, dram, beyond);
          coherent[subch][admit.entry] = 1;
          same_bank[subch][admit.entry] = int'(bank_of(dram)) == bank;
          admitted[subch][admit.entry] = env.cycle();
        end
      end
    end
  endtask

  virtual task coh_body(lmf_env env);
    longint unsigned worst = 0;
    longint unsigned picks = 0;

    bank = $urandom_range(NumBanks - 1);
    hit_row = $urandom_range((1 << RowWidth) - 1);
    $display("[%0d] %s: bank %0d, AXI row %0h, %0d coherent reads per subchannel kept on that bank",
             env.cycle(), name, bank, hit_row, same_bank_reads);
    $display("[%0d] %s: AXI %s to that bank", env.cycle(), name,
             axi_writes ? "reads and writes" : "reads");
    $display("[%0d] %s: %s", env.cycle(), name, refresh_text(env));
    feeding = 1;
    fork
      feed_axi(env);
      feed_home(env);
      measure(env);
    join_none

    // Run the traffic, reporting the worst wait so far
    for (int step = 0; step < traffic_cycles / 2000; step++) begin
      env.wait_cycles(2000);
      $display("[%0d] %s: worst coherent wait %0d and %0d cycles over %0d and %0d picks, %0d above %0d",
               env.cycle(), name, home.worst_wait[0], home.worst_wait[1], home.wait_count[0],
               home.wait_count[1], over_limit, WaitLimit);
    end
    feeding = 0;
    home.queue.delete();
    finish(env, 20000, name);

    // Every coherent request, warm-up and drain included
    for (int subch = 0; subch < NumSubch; subch++) begin
      $display(
          "%s: subch %0d: coherent wait from admission to dispatch, worst %0d cycles (picked at %0d), mean %0.1f over %0d",
          name, subch, home.worst_wait[subch], home.worst_wait_cycle[subch],
          home.wait_count[subch] == 0 ? 0.0 : real'(home.wait_sum[subch]) / real'(home.wait_count[subch]),
          home.wait_count[subch]);
      if (home.worst_wait[subch] > worst) worst = home.worst_wait[subch];
      picks += home.wait_count[subch];
      if (home.wait_count[subch] < 100) begin
        error($sformatf(
              "%s: subch %0d: only %0d coherent picks measured", name, subch, home.wait_count[subch]
              ));
      end
    end
    $display("%s: worst wait %0d cycles on the saturated bank, %0d on the other banks", name,
             worst_same_bank, worst_other_bank);
    $display("%s: %0d of %0d coherent requests above %0d cycles, %0d of them on the saturated bank",
             name, over_limit, picks, WaitLimit, over_limit_same_bank);
    $display("%s: worst coherent wait %0d cycles (target at most %0d)", name, worst, WaitLimit);
    if (worst > WaitLimit) begin
      error($sformatf(
            "%s: a coherent request waited %0d cycles from admission to dispatch, above %0d",
            name,
            worst,
            WaitLimit
            ));
    end
  endtask
endclass
