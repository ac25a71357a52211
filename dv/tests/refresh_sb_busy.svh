// Forced same-bank refreshes with row hits queued to every set

class refresh_sb_busy_test extends refresh_sb_base;
  localparam int CsrAdmAlpha = 12'h144;
  localparam int NumVariants = 2;
  localparam int VariantReads = 0;
  localparam int VariantMixed = 1;
  localparam int NumPhases = 2;
  localparam int PhaseAware = 0;
  localparam int PhaseClear = 1;
  int warmup = 500;
  int window = 8400;
  int queue_depth = 16;
  int catch_up_limit = 5000;
  bit [31:0] alpha = 32'h03030100;
  int unsigned variant_seed[NumVariants];
  row_t rows[NumSubch][NumBanks];
  bit feeding;
  bit sampling;
  sb_refresh_tally phase_tally = new();

  real rate[NumVariants][NumPhases][NumSubch];
  real occupancy[NumVariants][NumPhases][NumSubch];
  longint unsigned early[NumVariants][NumPhases][NumSubch];
  longint unsigned forced[NumVariants][NumPhases][NumSubch];
  longint unsigned idle_cycles[NumVariants][NumPhases][NumSubch];
  longint unsigned worst_read[NumVariants][NumPhases];

  function new();
    name   = "refresh_sb_busy";
    budget = 120000;
  endfunction

  // The back end returns each credit 16 to 18 cycles after its command, so
  // its 16 credits take about 0.8 lines per cycle and the pool stays full.
  // Short reads keep the ROB from limiting the pool before the class rule.
  virtual function void configure(lmf_env env);
    super.configure(env);
    foreach (env.master[port]) begin
      env.master[port].rready_percent = 100;
      env.master[port].bready_percent = 100;
    end
    foreach (env.backend[subch]) begin
      env.backend[subch].credit_delay_min = 16;
      env.backend[subch].credit_delay_max = 18;
      env.backend[subch].busy_cycles = 4;
      env.backend[subch].row_miss_extra = 4;
      env.backend[subch].latency_min = 4;
      env.backend[subch].latency_max = 8;
    end
    $display("%s: credit delay 16 to 18, bank busy 4 plus 4 on a row miss, read latency 4 to 8",
             name);
  endfunction

  function string variant_name(int variant);
    return variant == VariantReads ? "reads" : "reads and writes";
  endfunction

  function string phase_label(int variant, int phase);
    return $sformatf("%s %s, REFRESH_AWARE %0s", name, variant_name(variant),
                     phase == PhaseAware ? "set" : "clear");
  endfunction

  // Let best-effort reads and writes take most of the pool
  task program_alpha(lmf_env env);
    bit reached;
    quiesce_and_idle(env, csr, 20000, name, reached);
    if (reached) begin
      csr.write(env, CsrAdmAlpha, alpha);
      csr.check(env, CsrAdmAlpha, "after programming the exponents");
    end
    csr.write(env, CsrCtrl, 32'h0);
    $display("[%0d] %s: ADM_ALPHA %08h", env.cycle(), name, alpha);
  endtask

  // Read every bank once, so that the first phase does not start with row
  // misses, which wait for wait_limit behind the row hits of a full pool
  task open_rows(lmf_env env);
    int count = 0;
    foreach (rows[subch, bank]) begin
      longint unsigned line = gen.line_in_bank(subch, bank, int'(rows[subch][bank]));
      env.master[count % NumAxiPorts].read(set_read(line, $urandom_range(255)));
      count++;
    end
    drain(env, 20000, name);
    $display("[%0d] %s: opened a row in each of %0d banks", env.cycle(), name, count);
  endtask

  // Keep one port's read or write queue full of row hits, the same stream in
  // both phases. Each stream walks the sets in turn from a set of its own, so
  // that every set is looked up about once in eight admissions of its
  // subchannel.
  task feed(lmf_env env, int port, bit write, int variant);
    int step = 0;
    process::self().srandom(variant_seed[variant] + 2 * port + write);
    while (feeding) begin
      while ((write ? env.master[port].aw_queued : env.master[port].ar_queued) < queue_depth) begin
        int subch = step % NumSubch;
        int set = (step / NumSubch + 3 * port + 5 * write) % NumBankSets;
        int bank = bank_in_set(set, $urandom_range(NumBankGroups - 1));
        longint unsigned line = gen.line_in_bank(subch, bank, int'(rows[subch][bank]));
        step++;
        if (write) begin
          axi_burst b = gen.line_write(line, $urandom_range(1));
          b.id = AxiIdWidth'($urandom_range(255));
          b.delay = 0;
          env.master[port].write(b);
        end else begin
          env.master[port].read(set_read(line, $urandom_range(255)));
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Count the set-cycles in which be_set_idle is high
  task count_idle(lmf_env env, int variant, int phase);
    while (sampling) begin
      @(negedge env.sys.clk);
      foreach (env.backend[subch]) begin
        for (int set = 0; set < NumBankSets; set++) begin
          if (env.backend[subch].vif.set_idle[set] === 1'b1) idle_cycles[variant][phase][subch]++;
        end
      end
    end
  endtask

  function bit any_set_due(lmf_env env);
    foreach (env.backend[subch]) begin
      for (int set = 0; set < NumBankSets; set++) if (env.backend[subch].set_due(set)) return 1;
    end
    return 0;
  endfunction

  // A phase with the setting clear leaves sets at the postponement limit.
  // Wait for the idle block to pay them off, because a set that stays due
  // holds every entry admitted to it and the next phase would start with the
  // pool held.
  task catch_up(lmf_env env, string label);
    longint unsigned start = env.cycle();
    while (any_set_due(env) && env.cycle() - start < catch_up_limit) @(posedge env.sys.clk);
    if (any_set_due(env)) begin
      error($sformatf("%s: a set still owes a refresh after %0d idle cycles", label,
                      catch_up_limit));
    end
    $display("[%0d] %s: no set owes a refresh", env.cycle(), label);
  endtask

  task run_phase(lmf_env env, int variant, int phase);
    string label = phase_label(variant, phase);
    write_refresh_aware(env, csr, phase == PhaseAware, label);
    catch_up(env, label);

    // Fill the pool
    feeding = 1;
    foreach (env.master[port]) begin
      fork
        automatic int feed_port = port;
        feed(env, feed_port, 0, variant);
        if (variant == VariantMixed) feed(env, feed_port, 1, variant);
      join_none
    end
    env.wait_cycles(warmup);

    // Restart the refresh schedule and measure
    foreach (env.backend[subch]) env.backend[subch].start_same_bank(env.cycle());
    phase_tally.start(env);
    env.start_window();
    foreach (monitor.worst_read[port]) monitor.worst_read[port] = 0;
    sampling = 1;
    fork
      count_idle(env, variant, phase);
    join_none
    $display("[%0d] %s: measuring for %0d cycles", env.cycle(), label, window);
    env.wait_cycles(window);
    sampling = 0;

    // Figures of the phase
    foreach (env.backend[subch]) begin
      rate[variant][phase][subch] = real'(env.picks[subch] - env.window_picks[subch]) /
          real'(window);
      occupancy[variant][phase][subch] = real'(env.pending_sum[subch]) / real'(window);
      early[variant][phase][subch] = phase_tally.early(env, subch);
      forced[variant][phase][subch] = phase_tally.forced(env, subch);
    end
    worst_read[variant][phase] = 0;
    foreach (monitor.worst_read[port]) begin
      if (monitor.worst_read[port] > worst_read[variant][phase])
        worst_read[variant][phase] = monitor.worst_read[port];
    end
    foreach (env.backend[subch]) begin
      $display(
          "%s: subch %0d %0.3f picks per cycle, %0d early and %0d forced refreshes, %0.1f entries pending on average, sets idle in %0d set-cycles",
          label, subch, rate[variant][phase][subch], early[variant][phase][subch],
          forced[variant][phase][subch], occupancy[variant][phase][subch],
          idle_cycles[variant][phase][subch]);
    end
    $display("%s: worst read latency %0d cycles from AR to R", label, worst_read[variant][phase]);

    feeding = 0;
    drain(env, 20000, label);
  endtask

  virtual task sb_body(lmf_env env);
    longint unsigned forced_total[NumPhases];

    // Open row of every bank and the streams of each variant
    foreach (rows[subch, bank]) rows[subch][bank] = row_t'($urandom);
    foreach (variant_seed[variant]) variant_seed[variant] = $urandom;
    program_alpha(env);
    open_rows(env);

    // Reads check the reset pattern until the first write
    for (int variant = 0; variant < NumVariants; variant++) begin
      foreach (env.master[port]) env.master[port].check_data = variant == VariantReads;
      for (int phase = 0; phase < NumPhases; phase++) run_phase(env, variant, phase);
    end

    // Figures of the four phases side by side
    for (int variant = 0; variant < NumVariants; variant++) begin
      for (int phase = 0; phase < NumPhases; phase++) begin
        forced_total[phase] = forced[variant][phase][0] + forced[variant][phase][1];
        $display(
            "%s: picks per cycle %0.3f and %0.3f, early %0d and %0d, forced %0d and %0d, worst read %0d",
            phase_label(variant, phase), rate[variant][phase][0], rate[variant][phase][1],
            early[variant][phase][0], early[variant][phase][1], forced[variant][phase][0],
            forced[variant][phase][1], worst_read[variant][phase]);
      end
      if (forced_total[PhaseAware] >= forced_total[PhaseClear]) begin
        error($sformatf(
              "%s: %s, %0d refreshes forced with REFRESH_AWARE set, not fewer than the %0d with it clear",
              name,
              variant_name(variant),
              forced_total[PhaseAware],
              forced_total[PhaseClear]
              ));
      end
    end

    foreach (env.backend[subch]) begin
      if (env.backend[subch].missed_deadlines != 0) begin
        error($sformatf("%s: subch %0d missed %0d refresh deadlines", name, subch,
                        env.backend[subch].missed_deadlines));
      end
    end
  endtask
endclass
