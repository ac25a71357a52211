// Held entries that turn urgent, and coherent and marked entries, in a due set

class refresh_sb_urgent_test extends refresh_sb_base;
  int rounds = 4;
  int wait_limit = 64;
  int urgent_slack = 8;
  int coherent_limit = 16;
  int bank_busy = 150;
  int round_limit = 3000;
  int urgent_rounds;

  function new();
    name   = "refresh_sb_urgent";
    periodic = 0;
    budget = 40000;
  endfunction

  virtual function void configure(lmf_env env);
    super.configure(env);
    foreach (env.backend[subch]) env.backend[subch].busy_cycles = bank_busy;
    $display("%s: bank busy %0d cycles per command, wait_limit %0d", name, bank_busy, wait_limit);
  endfunction

  // Pick of an entry from a tier within a window of cycles after a start
  function void expect_pick(string what, wr_admit_t entry, int tier, longint unsigned from,
                            longint unsigned first, longint unsigned last,
                            longint unsigned refresh_start);
    if (entry.pick_cycle == 0) begin
      error($sformatf("%s admitted at %0d was not picked", what, entry.cycle));
      return;
    end
    if (entry.tier != tier || entry.pick_cycle < from + first || entry.pick_cycle > from + last ||
        entry.pick_cycle >= refresh_start) begin
      error($sformatf(
            "%s admitted at %0d picked at %0d from tier %0d, expected tier %0d in cycles %0d to %0d and before the refresh at %0d",
            what,
            entry.cycle,
            entry.pick_cycle,
            entry.tier,
            tier,
            from + first,
            from + last,
            refresh_start
            ));
    end
  endfunction

  task round(lmf_env env, int index);
    be_model backend = env.backend[0];
    string what = $sformatf("%s round %0d", name, index);
    int set = $urandom_range(NumBankSets - 1);
    int groups[$];
    int row = $urandom_range((1 << RowWidth) - 1);
    int from = monitor.admits.size();
    int opener;
    int hit;
    int late;
    int coherent = -1;
    int marked = -1;
    int marker = -1;
    int named[$];
    longint unsigned bank_free;
    longint unsigned due_at;
    longint unsigned refresh_start;
    longint unsigned start;
    longint unsigned marked_line;
    longint unsigned coherent_line;
    longint unsigned opener_line;
    longint unsigned hit_line;

    for (int group = 0; group < NumBankGroups; group++) groups.push_back(group);
    groups.shuffle();
    opener_line = line_in_set(0, set, groups[0], row);
    do hit_line = line_in_set(0, set, groups[0], row); while (hit_line == opener_line);

    // R0 opens row r of bank b and keeps the bank busy; X waits for it
    env.master[0].read(set_read(opener_line, 8'h40 + index));
    wait_admission(env, from, 0, opener_line, 0, 2000, {what, ": R0"}, opener);
    if (opener < 0) return;
    wait_pick(env, opener, 2000, {what, ": R0"});
    bank_free = backend.bank_ready[bank_in_set(set, groups[0])];
    env.master[1].read(set_read(hit_line, 8'h48 + index));
    wait_admission(env, from, 1, hit_line, 0, 2000, {what, ": X"}, hit);
    if (hit < 0) return;

    // The set falls due; R, C and R2 arrive while it is due
    due_at = env.cycle() + 2;
    backend.place_due(set, due_at);
    while (env.cycle() <= due_at) @(posedge env.sys.clk);
    env.master[2].read(set_read(line_in_set(0, set, groups[1], -1), 8'h50 + index));
    if (csr.coh_built) begin
      coherent_line = line_in_set(0, set, groups[2], -1);
      marked_line = line_in_set(0, set, groups[3], -1);
      env.home.read(line_addr_t'(coherent_line));
      env.master[0].read(set_read(marked_line, 8'h58 + index));
    end
    late = -1;
    start = env.cycle();
    while (late < 0 && env.cycle() - start < 2000) begin
      @(posedge env.sys.clk);
      for (int i = from; i < monitor.admits.size(); i++) begin
        if (monitor.admits[i].source == 2 && monitor.admits[i].cycle > due_at) late = i;
      end
    end
    if (late < 0) begin
      error($sformatf("%s: R not admitted", what));
      return;
    end
    named = '{opener, hit, late};
    if (csr.coh_built) begin
      wait_admission(env, from, int'(SourceCoh), coherent_line, 0, 2000, {what, ": C"}, coherent);
      wait_admission(env, from, 0, marked_line, 0, 2000, {what, ": R2"}, marked);
      if (coherent < 0 || marked < 0) return;
      env.wait_cycles(4);
      env.home.read(line_addr_t'(marked_line));
      wait_admission(env, marked + 1, int'(SourceCoh), marked_line, 0, 2000, {what, ": C2"}, marker);
      if (marker < 0) return;
      named.push_back(coherent);
      named.push_back(marked);
      named.push_back(marker);
    end

    wait_set_refresh(env, 0, set, due_at, round_limit, what, refresh_start);
    if (refresh_start == 0) return;
    foreach (named[i]) wait_pick(env, named[i], round_limit, what);
    $display(
        "[%0d] %s: set %0d, R0 picked at %0d, bank free at %0d, X picked at %0d, due at %0d, R admitted at %0d picked at %0d (tier %0d), refresh at %0d (%s)",
        env.cycle(), what, set, monitor.admits[opener].pick_cycle, bank_free,
        monitor.admits[hit].pick_cycle, due_at, monitor.admits[late].cycle,
        monitor.admits[late].pick_cycle, monitor.admits[late].tier, refresh_start,
        backend.set_refresh_kind[set] == SetRefreshEarly ? "early" : "not early");
    if (csr.coh_built) begin
      $display("[%0d] %s: C admitted at %0d picked at %0d, R2 picked at %0d, C2 admitted at %0d",
               env.cycle(), what, monitor.admits[coherent].cycle,
               monitor.admits[coherent].pick_cycle, monitor.admits[marked].pick_cycle,
               monitor.admits[marker].cycle);
    end

    // R turns urgent at the wait limit; C and the marked R2 go at once
    expect_pick({what, ": R"}, monitor.admits[late], TierUrgent, monitor.admits[late].cycle,
                wait_limit, wait_limit + urgent_slack, refresh_start);
    if (monitor.admits[late].tier == TierUrgent && monitor.admits[late].pick_cycle < refresh_start)
      urgent_rounds++;
    if (csr.coh_built) begin
      expect_pick({what, ": C"}, monitor.admits[coherent], TierCoh, monitor.admits[coherent].cycle,
                  0, coherent_limit, refresh_start);
      expect_pick({what, ": R2"}, monitor.admits[marked], TierCoh, monitor.admits[marker].cycle, 0,
                  coherent_limit, refresh_start);
    end

    // X once bank b is free, then the refresh, early
    if (monitor.admits[hit].pick_cycle > bank_free + longint'(coherent_limit)) begin
      error($sformatf("%s: X picked at %0d, bank b free at %0d", what,
                      monitor.admits[hit].pick_cycle, bank_free));
    end
    if (backend.set_refresh_kind[set] != SetRefreshEarly ||
        refresh_start <= monitor.admits[hit].pick_cycle) begin
      error($sformatf("%s: the refresh of set %0d at %0d is not early after X's pick at %0d", what,
                      set, refresh_start, monitor.admits[hit].pick_cycle));
    end

    // Nothing else admitted while due goes before the refresh
    for (int i = from; i < monitor.admits.size(); i++) begin
      wr_admit_t admit = monitor.admits[i];
      if (admit.subch != 0 || admit.merged || admit.cycle <= due_at) continue;
      if (monitor.env.set_of_line(line_addr_t'(admit.line)) != set) continue;
      if (i inside {named} || admit.pick_cycle == 0 || admit.pick_cycle >= refresh_start) continue;
      error($sformatf("%s: line %0h admitted at %0d while due picked at %0d before the refresh",
                      what, admit.line, admit.cycle, admit.pick_cycle));
    end

    place_only(env);
    env.wait_cycles(2 * bank_busy);
  endtask

  virtual task sb_body(lmf_env env);
    place_only(env);
    write_wait_limit(env, wait_limit);
    for (int index = 0; index < rounds; index++) round(env, index);
    drain_all(env, 10000);
    $display("%s: R picked from the urgent tier while its set was due in %0d of %0d rounds", name,
             urgent_rounds, rounds);
    if (urgent_rounds == 0) error($sformatf("%s: no held read turned urgent", name));
    if (tally.forced_total(env) != 0) begin
      error($sformatf("%s: %0d refreshes forced", name, tally.forced_total(env)));
    end
  endtask
endclass
