// A lone read held by a due refresh while its set runs empty

class refresh_sb_lone_test extends refresh_sb_base;
  int rounds = 8;
  int bank_busy = 200;
  int free_slack = 4;
  int answer_limit = 95;
  int held_rounds;

  function new();
    name   = "refresh_sb_lone";
    periodic = 0;
    budget = 40000;
  endfunction

  virtual function void configure(lmf_env env);
    super.configure(env);
    foreach (env.backend[subch]) env.backend[subch].busy_cycles = bank_busy;
    $display("%s: bank busy %0d cycles per command", name, bank_busy);
  endfunction

  task round(lmf_env env, int index);
    be_model backend = env.backend[0];
    string what = $sformatf("%s round %0d", name, index);
    int set = $urandom_range(NumBankSets - 1);
    int first_group = $urandom_range(NumBankGroups - 1);
    int second_group = $urandom_range(1) ? first_group : (first_group + 1 + $urandom_range(
        NumBankGroups - 2)) % NumBankGroups;
    int first_row = $urandom_range((1 << RowWidth) - 1);
    int second_row = (first_row + 1 + $urandom_range(1000)) % (1 << RowWidth);
    longint unsigned first_line = line_in_set(0, set, first_group, first_row);
    longint unsigned second_line = line_in_set(0, set, second_group, second_row);
    int port = index % NumAxiPorts;
    int first;
    int second;
    longint unsigned bank_free;
    longint unsigned due_at;
    longint unsigned refresh_start;
    wr_admit_t lone;

    // R0 opens its bank for bank_busy cycles
    env.master[port].read(set_read(first_line, 8'h40 + index));
    wait_admission(env, 0, port, first_line, 0, 2000, {what, ": R0"}, first);
    if (first < 0) return;
    wait_pick(env, first, 2000, {what, ": R0"});
    if (monitor.admits[first].pick_cycle == 0) return;
    bank_free = backend.bank_ready[bank_in_set(set, first_group)];

    // S falls due 40 to 100 cycles before R0's bank is free, inside the hold
    // limit, then R1 follows
    due_at = bank_free - longint'($urandom_range(100, 40));
    if (due_at <= env.cycle()) due_at = env.cycle() + 1;
    backend.place_due(set, due_at);
    while (env.cycle() < due_at) @(posedge env.sys.clk);
    env.wait_cycles($urandom_range(16));
    env.master[port].read(set_read(second_line, 8'h50 + index));
    wait_admission(env, first + 1, port, second_line, 0, 2000, {what, ": R1"}, second);
    if (second < 0) return;
    wait_set_refresh(env, 0, set, due_at - 1, 2000, what, refresh_start);
    if (refresh_start == 0) return;
    if (backend.set_refresh_kind[set] != SetRefreshEarly) begin
      error($sformatf("%s: the refresh of set %0d at %0d was not early", what, set, refresh_start));
    end
    wait_pick(env, second, 2000, {what, ": R1"});
    lone = monitor.admits[second];
    $display(
        "[%0d] %s: set %0d, R0 picked at %0d, bank free at %0d, due at %0d, R1 (bank %0d) admitted at %0d, refresh at %0d, R1 picked at %0d",
        env.cycle(), what, set, monitor.admits[first].pick_cycle, bank_free, due_at, bank_in_set(
        set, second_group), lone.cycle, refresh_start, lone.pick_cycle);

    // R1 held while due, the refresh early behind R0 and R1 soon after it
    if (lone.cycle > due_at && lone.cycle < refresh_start) held_rounds++;
    if (refresh_start < bank_free || refresh_start > bank_free + longint'(free_slack)) begin
      error($sformatf("%s: refresh of set %0d at %0d, R0's bank free at %0d", what, set,
                      refresh_start, bank_free));
    end
    if (lone.pick_cycle != 0 && lone.pick_cycle <= refresh_start) begin
      error($sformatf("%s: R1 picked at %0d, not after the refresh at %0d", what, lone.pick_cycle,
                      refresh_start));
    end
    if (lone.pick_cycle > refresh_start + longint'(answer_limit)) begin
      error($sformatf("%s: R1 picked %0d cycles after the refresh, above %0d", what,
                      lone.pick_cycle - refresh_start, answer_limit));
    end

    // Let R1's bank run out and keep the periodic due times away
    place_only(env);
    env.wait_cycles(bank_busy + 50);
  endtask

  virtual task sb_body(lmf_env env);
    place_only(env);
    for (int index = 0; index < rounds; index++) round(env, index);
    drain(env, 5000, name);
    $display("%s: R1 held while its set was due in %0d of %0d rounds", name, held_rounds, rounds);
    if (held_rounds != rounds) begin
      error($sformatf("%s: R1 was admitted while its set was due in %0d of %0d rounds", name,
                      held_rounds, rounds));
    end
    if (tally.forced_total(env) != 0) begin
      error($sformatf("%s: %0d refreshes forced", name, tally.forced_total(env)));
    end
  endtask
endclass
