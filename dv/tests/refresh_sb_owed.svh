// Due levels of sets that owe several refreshes or cannot run empty

class refresh_sb_owed_test extends refresh_sb_base;
  localparam int NumPhases = 4;
  localparam int PhaseRule = 0;
  localparam int PhaseHigh = 1;
  localparam int PhasePinned = 2;
  localparam int PhasePatient = 3;
  int warmup = 300;
  int window = 3000;
  int max_owed = 3;
  int pinned_reads = 6;
  int pinned_bank;
  int pinned_set;
  int unsigned read_seed;
  bit feeding;
  bit sampling;
  sb_refresh_tally phase_tally = new();

  // A due set drains its pick pipeline and bank in at most 16 cycles, reads
  // idle 3 cycles later, refreshes for t_RFCsb and is picked again 4 cycles
  // after, so no stretch without a pick need be longer than this
  int gap_slack = 32;

  longint unsigned owed_total[NumPhases][NumSubch];
  longint unsigned early[NumPhases][NumSubch];
  longint unsigned forced[NumPhases][NumSubch];
  longint unsigned longest_gap[NumPhases][NumSubch];
  real rate[NumPhases][NumSubch];
  longint unsigned worst_read[NumPhases];
  longint unsigned backoffs[NumPhases];
  longint unsigned hold_limits[NumPhases];

  function new();
    name   = "refresh_sb_owed";
    budget = 40000;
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
  endfunction

  function string phase_name(int phase);
    case (phase)
      PhaseRule:   return "due level lowered between refreshes";
      PhaseHigh:   return "due level high while owed, against the rules";
      PhasePinned: return "set kept busy by coherent reads, back-off at the hold limit";
      default:     return "set kept busy by coherent reads, no back-off, against the rules";
    endcase
  endfunction

  function bit pinned(int phase);
    return phase == PhasePinned || phase == PhasePatient;
  endfunction

  // Keep every port's AR queue full, the same reads in each phase. With the
  // set pinned, no AXI read goes to the coherent reads' bank, so that no AXI
  // read waits behind them.
  task feed(lmf_env env, bit avoid_pinned);
    read_gen reads = new(env.line_ref);
    process::self().srandom(read_seed);
    reads.id_max = 255;
    while (feeding) begin
      foreach (env.master[port]) begin
        while (env.master[port].ar_queued < 16) begin
          longint unsigned line = reads.random_line();
          int subch;
          dram_addr_t dram;
          bit beyond;
          axi_burst b;
          env.line_ref.decode(line, subch, dram, beyond);
          if (avoid_pinned && subch == 0 && int'(bank_of(dram)) == pinned_bank) continue;
          b = reads.single_line(line);
          b.delay = 0;
          env.master[port].read(b);
        end
      end
      env.wait_cycles(4);
    end
  endtask

  // Coherent reads to other rows of one bank of subchannel 0, never held, so
  // that the bank's set does not run empty
  task feed_home(lmf_env env);
    while (feeding) begin
      if (env.home.outstanding[0] + env.home.queued(0) < pinned_reads) begin
        env.home.read(line_addr_t'(gen.line_in_bank(0, pinned_bank)));
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Longest run of cycles without a pick while the pool holds an entry
  task watch_gaps(lmf_env env, int phase);
    longint unsigned last_picks[NumSubch];
    longint unsigned gap[NumSubch];
    foreach (last_picks[subch]) begin
      last_picks[subch] = env.picks[subch];
      gap[subch] = 0;
    end
    while (sampling) begin
      @(negedge env.sys.clk);
      foreach (env.backend[subch]) begin
        if (env.picks[subch] != last_picks[subch] ||
            env.admits[subch] - env.merges[subch] <= env.picks[subch]) begin
          gap[subch] = 0;
        end else begin
          gap[subch]++;
          if (gap[subch] > longest_gap[phase][subch]) longest_gap[phase][subch] = gap[subch];
        end
        last_picks[subch] = env.picks[subch];
      end
    end
  endtask

  task run_phase(lmf_env env, int phase);
    string label = $sformatf("%s phase %0d (%s)", name, phase + 1, phase_name(phase));
    bit reached;
    quiesce_and_idle(env, csr, 20000, label, reached);
    csr.write(env, CsrCtrl, 32'h0);

    // Every set owes 1 to max_owed refreshes from the start of the phase, or
    // only the pinned set owes one
    foreach (env.backend[subch]) begin
      env.backend[subch].due_while_owed = phase == PhaseHigh;
      env.backend[subch].back_off = phase != PhasePatient;
      env.backend[subch].start_same_bank(env.cycle());
      for (int set = 0; set < NumBankSets; set++) begin
        int count = pinned(phase) ? int'(subch == 0 && set == pinned_set) :
            $urandom_range(max_owed, 1);
        env.backend[subch].owe(set, count);
        owed_total[phase][subch] += count;
      end
    end
    phase_tally.start(env);
    backoffs[phase] = env.backend[0].backoffs;
    hold_limits[phase] = env.backend[0].hold_limits + env.backend[1].hold_limits;
    if (pinned(phase)) begin
      $display("[%0d] %s: set %0d of subch 0 owes a refresh, %0d coherent reads on bank %0d",
               env.cycle(), label, pinned_set, pinned_reads, pinned_bank);
    end else begin
      $display("[%0d] %s: every set owes 1 to %0d refreshes, %0d and %0d in all", env.cycle(),
               label, max_owed, owed_total[phase][0], owed_total[phase][1]);
    end

    feeding = 1;
    fork
      feed(env, pinned(phase));
    join_none
    if (pinned(phase)) begin
      fork
        feed_home(env);
      join_none
    end
    env.wait_cycles(warmup);
    env.start_window();
    foreach (monitor.worst_read[port]) monitor.worst_read[port] = 0;
    sampling = 1;
    fork
      watch_gaps(env, phase);
    join_none
    env.wait_cycles(window);
    sampling = 0;
    feeding = 0;

    backoffs[phase] = env.backend[0].backoffs - backoffs[phase];
    hold_limits[phase] = env.backend[0].hold_limits + env.backend[1].hold_limits -
        hold_limits[phase];
    foreach (env.backend[subch]) begin
      rate[phase][subch] = real'(env.picks[subch] - env.window_picks[subch]) / real'(window);
      early[phase][subch] = phase_tally.early(env, subch);
      forced[phase][subch] = phase_tally.forced(env, subch);
      $display(
          "%s: subch %0d %0.3f picks per cycle, %0d early and %0d forced refreshes, longest stretch without a pick %0d cycles",
          label, subch, rate[phase][subch], early[phase][subch], forced[phase][subch],
          longest_gap[phase][subch]);
    end
    worst_read[phase] = 0;
    foreach (monitor.worst_read[port]) begin
      if (monitor.worst_read[port] > worst_read[phase]) worst_read[phase] = monitor.worst_read[port];
    end
    $display(
        "%s: worst read latency %0d cycles from AR to R, subch 0 backed off %0d times, %0d holds ended at the limit",
        label, worst_read[phase], backoffs[phase], hold_limits[phase]);
    while (!env.home.quiet()) @(posedge env.sys.clk);
    drain(env, 20000, label);
  endtask

  // An entry held until it turns urgent at wait_limit gives its read a
  // latency of at least wait_limit, so the rule's phase must stay below it
  virtual task sb_body(lmf_env env);
    int gap_limit = env.backend[0].set_refresh_length + gap_slack;
    int wait_limit = int'(csr.value[CsrSchTimeout][27:16]);
    read_seed = $urandom;
    pinned_bank = $urandom_range(NumBanks - 1);
    pinned_set = set_of_bank(pinned_bank);
    for (int phase = 0; phase < NumPhases; phase++) begin
      if (pinned(phase) && !csr.coh_built) begin
        $display("%s: phase %0d (%s) needs the coherent port, not in this build", name, phase + 1,
                 phase_name(phase));
        continue;
      end
      run_phase(env, phase);
    end
    foreach (env.backend[subch]) begin
      env.backend[subch].due_while_owed = 0;
      env.backend[subch].back_off = 1;
    end

    // The rule's phase pays every owed refresh early, without long stalls
    foreach (env.backend[subch]) begin
      if (early[PhaseRule][subch] < owed_total[PhaseRule][subch]) begin
        error($sformatf("%s: subch %0d refreshed %0d sets early, fewer than the %0d owed", name,
                        subch, early[PhaseRule][subch], owed_total[PhaseRule][subch]));
      end
      if (forced[PhaseRule][subch] != 0) begin
        error($sformatf("%s: subch %0d forced %0d refreshes", name, subch,
                        forced[PhaseRule][subch]));
      end
      if (longest_gap[PhaseRule][subch] > longint'(gap_limit)) begin
        error($sformatf(
              "%s: subch %0d went %0d cycles without a pick while holding entries, above %0d",
              name, subch, longest_gap[PhaseRule][subch], gap_limit));
      end
      if (env.backend[subch].missed_deadlines != 0) begin
        error($sformatf("%s: subch %0d missed %0d refresh deadlines", name, subch,
                        env.backend[subch].missed_deadlines));
      end
    end
    // No read waits for wait_limit in any phase: the back end's rules end the
    // hold in the first and third, and the block's hold limit in the others,
    // which must have reached it
    for (int phase = 0; phase < NumPhases; phase++) begin
      if (pinned(phase) && !csr.coh_built) continue;
      if (worst_read[phase] >= longint'(wait_limit)) begin
        error($sformatf("%s: phase %0d (%s): a read took %0d cycles, not below wait_limit %0d",
                        name, phase + 1, phase_name(phase), worst_read[phase], wait_limit));
      end
      if ((phase == PhaseHigh || phase == PhasePatient) && hold_limits[phase] == 0) begin
        error($sformatf("%s: phase %0d (%s): no hold reached the limit", name, phase + 1,
                        phase_name(phase)));
      end
    end
    if (csr.coh_built && backoffs[PhasePinned] == 0) begin
      error($sformatf("%s: the pinned set never backed off", name));
    end

    // Figures of the phases side by side
    for (int phase = 0; phase < NumPhases; phase++) begin
      if (pinned(phase) && !csr.coh_built) continue;
      $display(
          "%s: phase %0d (%s): picks per cycle %0.3f and %0.3f, longest stretch without a pick %0d and %0d, worst read %0d, %0d holds ended at the limit",
          name, phase + 1, phase_name(phase), rate[phase][0], rate[phase][1],
          longest_gap[phase][0], longest_gap[phase][1], worst_read[phase], hold_limits[phase]);
    end
  endtask
endclass
