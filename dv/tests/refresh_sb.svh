// Sustained dispatch with same-bank refresh, aware and not, against all-bank refresh

class refresh_sb_test extends refresh_sb_base;
  localparam int NumPhases = 3;
  localparam int PhaseAware = 0;
  localparam int PhaseUnaware = 1;
  localparam int PhaseAllBank = 2;
  int warmup = 2000;
  int window = 10000;
  real target = 0.97;
  int all_bank_period = 1404;
  int all_bank_length = 106;
  int unsigned read_seed;
  bit feeding;
  sb_refresh_tally phase_tally = new();

  real rate[NumPhases][NumSubch];
  longint unsigned early[NumPhases][NumSubch];
  longint unsigned forced[NumPhases][NumSubch];
  longint unsigned rank_refreshes[NumPhases][NumSubch];
  longint unsigned worst_read[NumPhases];

  function new();
    name   = "refresh_sb";
    budget = 120000;
  endfunction

  // Back-end timing of dispatch_rate
  virtual function void configure(lmf_env env);
    super.configure(env);
    foreach (env.master[port]) env.master[port].rready_percent = 100;
    foreach (env.backend[subch]) begin
      env.backend[subch].credit_delay_min = 1;
      env.backend[subch].credit_delay_max = 2;
      env.backend[subch].busy_cycles = 4;
      env.backend[subch].row_miss_extra = 4;
      env.backend[subch].latency_min = 10;
      env.backend[subch].latency_max = 40;
    end
    $display("%s: credit delay 1 to 2, bank busy 4 plus 4 on a row miss, read latency 10 to 40",
             name);
  endfunction

  function string phase_name(int phase);
    case (phase)
      PhaseAware:   return "same-bank, REFRESH_AWARE set";
      PhaseUnaware: return "same-bank, REFRESH_AWARE clear";
      default:      return "all-bank";
    endcase
  endfunction

  // Keep every port's AR queue full, drawing the same reads in every phase
  task feed(lmf_env env, longint unsigned stop_cycle);
    read_gen reads = new(env.line_ref);
    process::self().srandom(read_seed);
    reads.id_max = 255;
    while (env.cycle() < stop_cycle) begin
      foreach (env.master[port]) begin
        while (env.master[port].ar_queued < 16) begin
          axi_burst b = reads.single_line(reads.random_line());
          b.delay = 0;
          env.master[port].read(b);
        end
      end
      env.wait_cycles(4);
    end
    feeding = 0;
  endtask

  // Restart the refresh schedule of the phase
  function void start_refresh(lmf_env env, int phase);
    foreach (env.backend[subch]) begin
      if (phase == PhaseAllBank) begin
        env.backend[subch].start_all_bank(env.cycle(), all_bank_period, all_bank_length);
      end else begin
        env.backend[subch].start_same_bank(env.cycle());
      end
    end
  endfunction

  task run_phase(lmf_env env, int phase);
    string label = $sformatf("%s phase %0d (%s)", name, phase + 1, phase_name(phase));
    longint unsigned rank_base[NumSubch];

    // Separate the phases with a quiesce that drains the block
    if (phase == PhaseUnaware) begin
      write_refresh_aware(env, csr, 0, label);
    end else if (phase == PhaseAllBank) begin
      bit reached;
      quiesce_and_idle(env, csr, 20000, label, reached);
      csr.write(env, CsrCtrl, 32'h0);
    end
    start_refresh(env, phase);
    phase_tally.start(env);
    foreach (rank_base[subch]) rank_base[subch] = env.backend[subch].rank_refreshes;
    $display("[%0d] %s: starting", env.cycle(), label);

    feeding = 1;
    fork
      feed(env, env.cycle() + warmup + window);
    join_none
    env.wait_cycles(warmup);
    env.start_window();
    foreach (monitor.worst_read[port]) monitor.worst_read[port] = 0;
    env.wait_cycles(window);

    foreach (env.backend[subch]) begin
      rate[phase][subch] = real'(env.picks[subch] - env.window_picks[subch]) / real'(window);
      early[phase][subch] = phase_tally.early(env, subch);
      forced[phase][subch] = phase_tally.forced(env, subch);
      rank_refreshes[phase][subch] = env.backend[subch].rank_refreshes - rank_base[subch];
    end
    worst_read[phase] = 0;
    foreach (monitor.worst_read[port]) begin
      if (monitor.worst_read[port] > worst_read[phase]) worst_read[phase] = monitor.worst_read[port];
    end
    foreach (env.backend[subch]) begin
      $display("%s: subch %0d %0.3f picks per cycle, %0s", label, subch, rate[phase][subch],
               phase == PhaseAllBank ?
                   $sformatf("%0d all-bank refreshes", rank_refreshes[phase][subch]) :
                   $sformatf("%0d early and %0d forced refreshes", early[phase][subch],
                             forced[phase][subch]));
      $display("%s: subch %0d without a pick: %0d cycles short of credit, %0d with an empty pool, %0d with entries waiting, %0d of them with an entry on a free bank",
               label, subch, env.no_pick_no_credit[subch], env.no_pick_pool_empty[subch],
               env.no_pick_waiting[subch], env.no_pick_bank_ready[subch]);
    end
    $display("%s: worst read latency %0d cycles from AR to R", label, worst_read[phase]);

    while (feeding) @(posedge env.sys.clk);
    drain(env, 20000, label);
  endtask

  virtual task sb_body(lmf_env env);
    longint unsigned forced_total[NumPhases];
    read_seed = $urandom;
    for (int phase = 0; phase < NumPhases; phase++) run_phase(env, phase);

    // Figures of the three phases side by side
    for (int phase = 0; phase < NumPhases; phase++) begin
      forced_total[phase] = forced[phase][0] + forced[phase][1];
      $display(
          "%s: phase %0d (%s): picks per cycle %0.3f and %0.3f, early %0d and %0d, forced %0d and %0d, all-bank %0d and %0d, worst read %0d",
          name, phase + 1, phase_name(phase), rate[phase][0], rate[phase][1], early[phase][0],
          early[phase][1], forced[phase][0], forced[phase][1], rank_refreshes[phase][0],
          rank_refreshes[phase][1], worst_read[phase]);
    end

    foreach (env.backend[subch]) begin
      if (rate[PhaseAware][subch] < target) begin
        error($sformatf("%s: subch %0d at %0.3f picks per cycle with REFRESH_AWARE set, below %0.2f",
                        name, subch, rate[PhaseAware][subch], target));
      end
      if (early[PhaseAware][subch] + forced[PhaseAware][subch] == 0 ||
          early[PhaseUnaware][subch] + forced[PhaseUnaware][subch] == 0) begin
        error($sformatf("%s: subch %0d ran a same-bank phase without a refresh", name, subch));
      end
      if (rank_refreshes[PhaseAllBank][subch] == 0) begin
        error($sformatf("%s: subch %0d ran the all-bank phase without a refresh", name, subch));
      end
      if (env.backend[subch].missed_deadlines != 0) begin
        error($sformatf("%s: subch %0d missed %0d refresh deadlines", name, subch,
                        env.backend[subch].missed_deadlines));
      end
    end
    // Random reads leave every set idle often, so neither setting need force a
    // refresh here. The strict comparison is made by refresh_sb_busy.
    if (forced_total[PhaseAware] > forced_total[PhaseUnaware]) begin
      error($sformatf(
            "%s: %0d refreshes forced with REFRESH_AWARE set, more than the %0d with it clear",
            name,
            forced_total[PhaseAware],
            forced_total[PhaseUnaware]
            ));
    end
  endtask
endclass
