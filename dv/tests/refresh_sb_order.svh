// A row hit behind a held order predecessor in a due set

class refresh_sb_order_test extends refresh_sb_base;
  int rounds = 4;
  int predecessor_busy = 100;
  int idle_slack = 8;
  int round_limit = 3000;
  int set;
  int busy_group;
  int hit_group;
  int held_rounds;
  bit feeding;

  function new();
    name   = "refresh_sb_order";
    periodic = 0;
    budget = 40000;
  endfunction

  // Ports 1 and 2 read at random, one read in eight to the set, away from
  // the two banks of the round
  task feed(lmf_env env);
    while (feeding) begin
      for (int port = 1; port < NumAxiPorts; port++) begin
        if (env.master[port].ar_queued == 0) begin
          longint unsigned line;
          if ($urandom_range(7) == 0) begin
            int group;
            do group = $urandom_range(NumBankGroups - 1);
            while (group == busy_group || group == hit_group);
            line = line_in_set(0, set, group, -1);
          end else begin
            do line = gen.random_line();
            while (monitor.env.line_ref.subch_of(line_addr_t'(line)) == 0 &&
                   monitor.env.set_of_line(line_addr_t'(line)) == set);
          end
          env.master[port].read(set_read(line, $urandom_range(15)));
        end
      end
      env.wait_cycles($urandom_range(8, 1));
    end
  endtask

  function bit of_set(wr_admit_t admit);
    return admit.subch == 0 && !admit.merged &&
        monitor.env.set_of_line(line_addr_t'(admit.line)) == set;
  endfunction

  task round(lmf_env env, int index);
    string what = $sformatf("%s round %0d", name, index);
    be_model backend = env.backend[0];
    int busy_bank;
    int hit_bank;
    int hit_row = $urandom_range((1 << RowWidth) - 1);
    int busy_row = $urandom_range((1 << RowWidth) - 1);
    int from = monitor.admits.size();
    int opener;
    int blocker;
    int predecessor;
    int follower;
    longint unsigned hit_line;
    longint unsigned predecessor_line;
    longint unsigned follower_line;
    longint unsigned due_at;
    longint unsigned refresh_start;
    longint unsigned idle_rise;
    longint unsigned reference;
    bit follower_hit;
    axi_burst b;
    wr_admit_t p;
    wr_admit_t e;

    set = $urandom_range(NumBankSets - 1);
    busy_group = $urandom_range(NumBankGroups - 1);
    hit_group = (busy_group + 1 + $urandom_range(NumBankGroups - 2)) % NumBankGroups;
    busy_bank = bank_in_set(set, busy_group);
    hit_bank = bank_in_set(set, hit_group);

    // Open the row of E's bank, and keep P's bank busy
    hit_line = line_in_set(0, set, hit_group, hit_row);
    env.master[0].read(set_read(hit_line, 8'h20 + index));
    wait_admission(env, from, 0, hit_line, 0, 2000, {what, ": row opener"}, opener);
    if (opener < 0) return;
    wait_pick(env, opener, 2000, {what, ": row opener"});
    backend.busy_next_command(busy_bank, predecessor_busy);
    predecessor_line = line_in_set(0, set, busy_group, busy_row);
    env.master[0].read(set_read(predecessor_line, 8'h28 + index));
    wait_admission(env, from, 0, predecessor_line, 0, 2000, {what, ": bank blocker"}, blocker);
    if (blocker < 0) return;
    wait_pick(env, blocker, 2000, {what, ": bank blocker"});

    // P, a row miss in the busy bank, then E, a row hit, both non-modifiable with one ID
    do predecessor_line = line_in_set(0, set, busy_group, -1);
    while (predecessor_line == monitor.admits[blocker].line);
    do follower_line = line_in_set(0, set, hit_group, hit_row); while (follower_line == hit_line);
    b = set_read(predecessor_line, 8'h60 + index);
    b.cache = 4'b0000;
    env.master[0].read(b);
    b = set_read(follower_line, 8'h60 + index);
    b.cache = 4'b0000;
    env.master[0].read(b);
    wait_admission(env, from, 0, predecessor_line, 0, 2000, {what, ": P"}, predecessor);
    wait_admission(env, from, 0, follower_line, 0, 2000, {what, ": E"}, follower);
    if (predecessor < 0 || follower < 0) return;
    follower_hit = backend.row_open[hit_bank] && backend.open_row[hit_bank] == row_t'(hit_row);

    // The set falls due with both waiting
    due_at = env.cycle() + 2;
    backend.place_due(set, due_at);
    wait_set_refresh(env, 0, set, due_at - 1, round_limit, what, refresh_start);
    if (refresh_start == 0) return;
    idle_rise = backend.idle_rise[set];
    wait_pick(env, predecessor, round_limit, {what, ": P"});
    wait_pick(env, follower, round_limit, {what, ": E"});
    p = monitor.admits[predecessor];
    e = monitor.admits[follower];

    // be_set_idle rises once the set's other entries have gone; a lookup to
    // the set keeps it low through two cycles after the admit event
    reference = due_at;
    for (int i = from; i < monitor.admits.size(); i++) begin
      wr_admit_t admit = monitor.admits[i];
      if (!of_set(admit)) continue;
      if (admit.pick_cycle >= due_at && admit.pick_cycle < idle_rise && !admit.forwarded &&
          admit.pick_cycle > reference)
        reference = admit.pick_cycle;
      if (admit.cycle >= due_at && admit.cycle < idle_rise && admit.cycle + 2 > reference)
        reference = admit.cycle + 2;
    end
    $display(
        "[%0d] %s: set %0d, P admitted at %0d, E at %0d (%0s), due at %0d, idle from %0d, last activity of the set at %0d, refresh at %0d (%s), P picked at %0d, E at %0d",
        env.cycle(), what, set, p.cycle, e.cycle, follower_hit ? "row hit" : "not a row hit",
        due_at, idle_rise, reference, refresh_start,
        backend.set_refresh_kind[set] == SetRefreshEarly ? "early" : "not early", p.pick_cycle,
        e.pick_cycle);

    if (idle_rise == be_model::Never || idle_rise < due_at || idle_rise > reference +
        longint'(idle_slack)) begin
      error($sformatf("%s: be_set_idle of set %0d rose at %0d, more than %0d cycles after %0d",
                      what, set, idle_rise, idle_slack, reference));
    end
    if (backend.set_refresh_kind[set] != SetRefreshEarly) begin
      error($sformatf("%s: the refresh of set %0d at %0d was not early", what, set, refresh_start));
    end
    if (p.pick_cycle < refresh_start + longint'(backend.set_refresh_length) ||
        e.pick_cycle <= p.pick_cycle) begin
      error($sformatf("%s: P picked at %0d and E at %0d, expected after the refresh at %0d, E after P",
                      what, p.pick_cycle, e.pick_cycle, refresh_start));
    end
    if (follower_hit && e.cycle < due_at && (e.pick_cycle == 0 || e.pick_cycle > idle_rise))
      held_rounds++;
    env.wait_cycles(200);
  endtask

  virtual task sb_body(lmf_env env);
    busy_group = -1;
    hit_group = -1;
    set = 0;
    feeding = 1;
    fork
      feed(env);
    join_none
    for (int index = 0; index < rounds; index++) round(env, index);
    feeding = 0;
    drain(env, 10000, name);
    $display("%s: E held as a row hit admitted before the due level in %0d of %0d rounds", name,
             held_rounds, rounds);
    if (held_rounds == 0) begin
      error($sformatf("%s: E was never held as a row hit admitted before the due level", name));
    end
    if (tally.forced_total(env) != 0) begin
      error($sformatf("%s: %0d refreshes forced", name, tally.forced_total(env)));
    end
  endtask
endclass
