// A same-bank refresh that rises while reads of its set are in the pick pipeline

class refresh_sb_pipeline_test extends refresh_sb_base;
  int rounds = 40;
  int max_delay = 8;
  int idle_limit = 200;
  int set;
  bit feeding;
  bit set_reads;
  int fourth_cycle_rounds;
  int waited_rounds;
  int delays_seen[9];

  function new();
    name   = "refresh_sb_pipeline";
    periodic = 0;
    budget = 60000;
  endfunction

  // Port 0 reads the set every cycle while set_reads is on; ports 1 and 2
  // read the other sets of subchannel 0 and all of subchannel 1
  task feed(lmf_env env);
    while (feeding) begin
      if (set_reads && env.master[0].ar_queued < 2) begin
        longint unsigned line = line_in_set(0, set, $urandom_range(NumBankGroups - 1), -1);
        env.master[0].read(set_read(line, $urandom_range(15)));
      end
      for (int port = 1; port < NumAxiPorts; port++) begin
        if (env.master[port].ar_queued < 4) begin
          int subch = $urandom_range(NumSubch - 1);
          int bank;
          do bank = $urandom_range(NumBanks - 1); while (subch == 0 && set_of_bank(bank) == set);
          env.master[port].read(set_read(gen.line_in_bank(subch, bank), $urandom_range(15)));
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  function bit of_set(wr_admit_t admit);
    return admit.subch == 0 && !admit.merged &&
        monitor.env.set_of_line(line_addr_t'(admit.line)) == set;
  endfunction

  task round(lmf_env env, string label, int index);
    string what = $sformatf("%s %s round %0d", name, label, index);
    be_model backend = env.backend[0];
    int delay = $urandom_range(max_delay);
    int from;
    int first = -1;
    int in_level = 0;
    int fourth = 0;
    int after_fall = 0;
    longint unsigned fourth_before = backend.fourth_cycle_commands;
    longint unsigned armed;
    longint unsigned rise;
    longint unsigned fall;
    longint unsigned start;

    set = $urandom_range(NumBankSets - 1);

    // Arm the refresh on the first lookup to the set, once the set reads
    // idle, or else on its first admit event
    start = env.cycle();
    while (!backend.set_idle_seen[0][set] && env.cycle() - start < idle_limit) begin
      @(posedge env.sys.clk);
    end
    armed = env.cycle();
    from = monitor.admits.size();
    if (backend.set_idle_seen[0][set]) begin
      backend.refresh_after_lookup(set, delay);
    end else begin
      error($sformatf("%s: set %0d with nothing queued not idle within %0d cycles", what, set,
                      idle_limit));
      if (delay == 0) delay = 1;
      backend.refresh_after_admit(set, delay);
    end
    set_reads = 1;
    wait_set_refresh(env, 0, set, armed, 500, what, rise);
    if (rise == 0) begin
      set_reads = 0;
      return;
    end
    fall = rise + longint'(backend.set_refresh_length);

    // Keep reading the set into the refresh, then let it drain
    while (env.cycle() < rise + 20) @(posedge env.sys.clk);
    set_reads = 0;
    start = env.cycle();
    do begin
      env.wait_cycles(8);
      in_level = 0;
      for (int i = from; i < monitor.admits.size(); i++) begin
        if (of_set(monitor.admits[i]) && monitor.admits[i].pick_cycle == 0) in_level++;
      end
    end while (in_level > 0 && env.cycle() - start < 2000);
    if (in_level > 0) error($sformatf("%s: %0d reads of set %0d never picked", what, in_level, set));

    // Where the reads of the set reached the back end
    in_level = 0;
    for (int i = from; i < monitor.admits.size(); i++) begin
      wr_admit_t admit = monitor.admits[i];
      if (!of_set(admit)) continue;
      if (first < 0) first = i;
      if (admit.pick_cycle >= rise && admit.pick_cycle < fall) in_level++;
      if (admit.cycle > rise && admit.cycle < fall && admit.pick_cycle >= fall + 3) after_fall++;
    end
    fourth = int'(backend.fourth_cycle_commands - fourth_before);
    if (first >= 0) begin
      $display(
          "[%0d] %s: set %0d, first read admitted at %0d, refresh %0d to %0d (%0d after it), %0d commands in the level, %0d in its fourth cycle, %0d reads waited through the fall",
          env.cycle(), what, set, monitor.admits[first].cycle, rise, fall - 1,
          rise - monitor.admits[first].cycle, in_level, fourth, after_fall);
      if (rise != monitor.admits[first].cycle + longint'(delay)) begin
        error($sformatf("%s: refresh at %0d, not %0d cycles after the admit event at %0d", what,
                        rise, delay, monitor.admits[first].cycle));
      end
    end
    delays_seen[delay]++;
    if (fourth > 0) fourth_cycle_rounds++;
    if (after_fall > 0) waited_rounds++;
  endtask

  virtual task sb_body(lmf_env env);
    place_only(env);
    feeding = 1;
    fork
      feed(env);
    join_none
    for (int aware = 1; aware >= 0; aware--) begin
      string label = aware ? "aware" : "unaware";
      if (!aware) begin
        set_reads = 0;
        write_refresh_aware(env, csr, 0, name);
      end
      for (int index = 0; index < rounds; index++) round(env, label, index);
    end
    feeding = 0;
    drain(env, 10000, name);
    $display("%s: %0d rounds sent a command in the fourth cycle of the level, %0d had a read wait through the fall",
             name, fourth_cycle_rounds, waited_rounds);
    $display("%s: %0d commands arrived in a refresh level and were performed after it", name,
             env.backend[0].set_refresh_delays);
    foreach (delays_seen[delay]) begin
      if (delays_seen[delay] > 0)
        $display("%s: refresh %0d cycles after the admit event in %0d rounds", name, delay,
                 delays_seen[delay]);
    end
    if (fourth_cycle_rounds == 0) begin
      error($sformatf("%s: no command reached a set in the fourth cycle of its refresh", name));
    end
    if (waited_rounds == 0) error($sformatf("%s: no read waited through the fall", name));
  endtask
endclass
