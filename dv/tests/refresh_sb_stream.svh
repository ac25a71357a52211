// A row-hit stream into a set that falls due

class refresh_sb_stream_test extends refresh_sb_base;
  int rounds = 4;
  int stream_depth = 8;
  int run_cycles = 400;
  int refresh_slack = 16;
  int resume_limit = 500;
  int subch;
  int set;
  int bank;
  int row;
  bit feeding;
  bank_turn_check turns;

  function new();
    name   = "refresh_sb_stream";
    periodic = 0;
    budget = 40000;
  endfunction

  // Ports 0 and 1 read one row of the bank, port 2 the other sets
  task feed(lmf_env env);
    while (feeding) begin
      for (int port = 0; port < 2; port++) begin
        if (env.master[port].ar_queued < stream_depth) begin
          env.master[port].read(set_read(gen.line_in_bank(subch, bank, row), $urandom_range(15)));
        end
      end
      if (env.master[2].ar_queued < stream_depth) begin
        int other;
        do other = $urandom_range(NumBanks - 1); while (set_of_bank(other) == set);
        env.master[2].read(set_read(gen.line_in_bank(subch, other), $urandom_range(15)));
      end
      @(posedge env.sys.clk);
    end
  endtask

  function bit of_set(wr_admit_t admit);
    return admit.subch == subch && !admit.merged &&
        monitor.env.set_of_line(line_addr_t'(admit.line)) == set;
  endfunction

  task round(lmf_env env, int index);
    string what = $sformatf("%s round %0d", name, index);
    be_model backend = env.backend[subch];
    int from = monitor.admits.size();
    longint unsigned due_at;
    longint unsigned refresh_start;
    longint unsigned refresh_end;
    longint unsigned last_before = 0;
    longint unsigned start;
    int held = 0;
    int unsent_before = 0;
    int resumed = 0;

    due_at = env.cycle() + 2;
    backend.place_due(set, due_at);
    wait_set_refresh(env, subch, set, due_at - 1, 3000, what, refresh_start);
    if (refresh_start == 0) return;
    refresh_end = refresh_start + longint'(backend.set_refresh_length);
    if (backend.set_refresh_kind[set] != SetRefreshEarly) begin
      error($sformatf("%s: the refresh of set %0d at %0d was not early", what, set, refresh_start));
    end

    // Wait for the stream to come back after the refresh
    start = env.cycle();
    while (env.cycle() - start < resume_limit) begin
      resumed = 0;
      for (int i = from; i < monitor.admits.size(); i++) begin
        if (of_set(monitor.admits[i]) && monitor.admits[i].pick_cycle > refresh_end) resumed++;
      end
      if (resumed > 0) break;
      env.wait_cycles(8);
    end

    // Reads of the set around the rise of the due level
    for (int i = 0; i < monitor.admits.size(); i++) begin
      wr_admit_t admit = monitor.admits[i];
      if (!of_set(admit) || admit.cycle > refresh_start) continue;
      if (admit.pick_cycle != 0 && admit.pick_cycle < due_at) continue;
      if (admit.cycle <= due_at) begin
        if (admit.pick_cycle != 0 && admit.pick_cycle < refresh_start) begin
          if (admit.pick_cycle > last_before) last_before = admit.pick_cycle;
        end else begin
          unsent_before++;
        end
      end else if (admit.pick_cycle == 0 || admit.pick_cycle > refresh_start) begin
        held++;
      end else if (admit.tier != TierUrgent) begin
        error($sformatf(
              "%s: read of line %0h admitted at %0d while set %0d was due, picked at %0d from tier %0d before the refresh at %0d",
              what,
              admit.line,
              admit.cycle,
              set,
              admit.pick_cycle,
              admit.tier,
              refresh_start
              ));
      end
    end
    $display(
        "[%0d] %s: due at %0d, last read admitted before it sent at %0d, refresh at %0d, %0d reads held, %0d of the earlier reads waited for the refresh, stream resumed with %0d reads",
        env.cycle(), what, due_at, last_before, refresh_start, held, unsent_before, resumed);
    if (held == 0) error($sformatf("%s: no read of the set was held by the due level", what));
    if (last_before != 0 && refresh_start > last_before + longint'(refresh_slack)) begin
      error($sformatf("%s: refresh at %0d, %0d cycles after the last read admitted before the rise",
                      what, refresh_start, refresh_start - last_before));
    end
    if (resumed == 0) begin
      error($sformatf("%s: no read of the set picked within %0d cycles of the refresh's end", what,
                      resume_limit));
    end
  endtask

  // Reserve ROB lines for ports 0 and 1 so that the ROB line rule never
  // refuses their heads, which leaves the turns at the bank's last place to
  // judge with equal weights and no token buckets
  task reserve_rob_lines(lmf_env env);
    bit reached;
    quiesce_and_idle(env, csr, 2000, name, reached);
    if (reached) csr.write(env, 12'h148, 32'h00041010);
    csr.write(env, CsrCtrl, 32'h0);
    $display("[%0d] %s: ROB reserves 16, 16 and 4 lines", env.cycle(), name);
  endtask

  virtual task sb_body(lmf_env env);
    subch = $urandom_range(NumSubch - 1);
    bank = $urandom_range(NumBanks - 1);
    set = set_of_bank(bank);
    row = $urandom_range((1 << RowWidth) - 1);
    $display("[%0d] %s: subch %0d, bank %0d of set %0d, row %0h", env.cycle(), name, subch, bank,
             set, row);
    place_only(env);
    reserve_rob_lines(env);
    turns = new(env, name, subch, bank, 3'b011);
    turns.load(csr);
    turns.run();
    turns.start_count();
    feeding = 1;
    fork
      feed(env);
    join_none
    for (int index = 0; index < rounds; index++) begin
      env.wait_cycles(run_cycles);
      round(env, index);
    end
    feeding = 0;
    drain(env, 10000, name);
    turns.stop();
    turns.report("");
    if (turns.turns_judged == 0) error($sformatf("%s: no turn at the last place judged", name));
    if (tally.forced_total(env) != 0) begin
      error($sformatf("%s: %0d refreshes forced", name, tally.forced_total(env)));
    end
  endtask
endclass
