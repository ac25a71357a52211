// Held entries of a set whose due level never falls, against the current mode,
// and the hold limit

class refresh_sb_stuck_test extends refresh_sb_base;
  localparam int StreamNone = 0;
  localparam int StreamReads = 1;
  localparam int StreamWrites = 2;
  int rounds = 4;
  int wait_limit = 16;
  int slack = 16;
  int late_slack = 12;
  int late_picks;
  int stream_depth = 8;
  int settle_cycles = 300;
  int stream = StreamNone;
  int set;
  int held_picks;
  bit feeding;

  function new();
    name = "refresh_sb_stuck";
    periodic = 0;
    budget = 40000;
    reads_only = 0;
  endfunction

  // Ports 0 and 1 stream reads or full-line writes to the other sets of
  // subchannel 0
  task feed(lmf_env env);
    while (feeding) begin
      for (int port = 0; port < 2; port++) begin
        int bank;
        do bank = $urandom_range(NumBanks - 1); while (set_of_bank(bank) == set);
        if (stream == StreamReads && env.master[port].ar_queued < stream_depth) begin
          env.master[port].read(set_read(gen.line_in_bank(0, bank), $urandom_range(15)));
        end
        if (stream == StreamWrites && env.master[port].aw_queued < stream_depth) begin
          axi_burst b = gen.line_write(gen.line_in_bank(0, bank), 1);
          b.id = AxiIdWidth'($urandom_range(15));
          b.delay = 0;
          env.master[port].write(b);
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // A line of the set on a row that is not open in its bank
  function longint unsigned row_miss_line(lmf_env env);
    be_model backend = env.backend[0];
    int group = $urandom_range(NumBankGroups - 1);
    int bank = bank_in_set(set, group);
    int row;
    do row = $urandom_range((1 << RowWidth) - 1);
    while (backend.row_open[bank] && backend.open_row[bank] == row_t'(row));
    return line_in_set(0, set, group, row);
  endfunction

  // Lower the set's due level for a few cycles and raise it again, so that
  // the block holds the set for up to 64 cycles from the rise
  task rearm(lmf_env env);
    be_model backend = env.backend[0];
    int owed = backend.owed[set];
    backend.owe(set, 0);
    env.wait_cycles(4);
    backend.owe(set, owed);
    env.wait_cycles(2);
  endtask

  // A read of the mode's kind, admitted well after the level rose, is not
  // held: it goes before it could turn urgent
  task late_request(lmf_env env, int index);
    string what = $sformatf("%s late read round %0d", name, index);
    longint unsigned line = row_miss_line(env);
    int from = monitor.admits.size();
    int late;
    wr_admit_t entry;
    longint unsigned waited;
    rearm(env);
    env.wait_cycles(int'(csr.value[CsrSchBank][31:24]) + late_slack);
    env.master[2].read(set_read(line, 8'h60 + index));
    wait_admission(env, from, 2, line, 0, 2000, what, late);
    if (late < 0) return;
    wait_pick(env, late, 2000, what);
    entry = monitor.admits[late];
    if (entry.pick_cycle == 0) return;
    waited = entry.pick_cycle - entry.cycle;
    $display("[%0d] %s: line %0h admitted at %0d, picked at %0d from tier %0d, waited %0d cycles",
             env.cycle(), what, line, entry.cycle, entry.pick_cycle, entry.tier, waited);
    if (!env.backend[0].set_due(set)) error($sformatf("%s: set %0d no longer due", what, set));
    if (entry.tier == TierUrgent || waited >= wait_limit) begin
      error($sformatf("%s: picked from tier %0d after %0d cycles, expected before wait_limit %0d",
                      what, entry.tier, waited, wait_limit));
    end else begin
      late_picks++;
    end
  endtask

  // One held request from port 2, picked from the urgent tier in the mode
  // that the stream keeps
  task held_request(lmf_env env, bit write, int index);
    string what = $sformatf("%s %s round %0d", name, write ? "write" : "read", index);
    longint unsigned line = row_miss_line(env);
    int expected_mode = write ? ModeRead : ModeWrite;
    int from = monitor.admits.size();
    int held;
    wr_admit_t entry;
    longint unsigned waited;
    rearm(env);
    if (write) begin
      axi_burst b = gen.line_write(line, 1);
      b.id = AxiIdWidth'(8'h70 + index);
      b.delay = 0;
      env.master[2].write(b);
    end else begin
      env.master[2].read(set_read(line, 8'h70 + index));
    end
    wait_admission(env, from, 2, line, write, 2000, what, held);
    if (held < 0) return;
    wait_pick(env, held, 2000, what);
    entry = monitor.admits[held];
    if (entry.pick_cycle == 0) return;
    waited = entry.pick_cycle - entry.cycle;
    $display("[%0d] %s: line %0h admitted at %0d, picked at %0d from tier %0d in %s mode, waited %0d cycles",
             env.cycle(), what, line, entry.cycle, entry.pick_cycle, entry.tier,
             entry.mode == ModeWrite ? "write" : "read", waited);
    if (!env.backend[0].set_due(set)) error($sformatf("%s: set %0d no longer due", what, set));
    if (entry.tier != TierUrgent || entry.mode != expected_mode || waited < wait_limit ||
        waited > wait_limit + slack) begin
      error($sformatf(
            "%s: picked from tier %0d in mode %0d after %0d cycles, expected the urgent tier in mode %0d after %0d to %0d",
            what,
            entry.tier,
            entry.mode,
            waited,
            expected_mode,
            wait_limit,
            wait_limit + slack
            ));
    end else begin
      held_picks++;
    end
  endtask

  // Bring the set to its deadline between the two halves: it owes the limit,
  // so its next due time forces a refresh and leaves it due
  task reach_deadline(lmf_env env);
    be_model backend = env.backend[0];
    longint unsigned deadline = env.cycle() + 2;
    longint unsigned start;
    backend.owe(set, backend.postpone_limit);
    backend.place_due(set, deadline);
    wait_set_refresh(env, 0, set, deadline - 1, 100, name, start);
    if (start == 0) return;
    $display("[%0d] %s: %s refresh of set %0d at its deadline %0d, %0d still owed", env.cycle(),
             name, backend.set_refresh_kind[set] == SetRefreshForced ? "forced" : "unforced", set,
             start, backend.owed[set]);
    if (backend.set_refresh_kind[set] != SetRefreshForced || !backend.set_due(set)) begin
      error($sformatf("%s: the refresh at the deadline of set %0d was not forced, or left it not due",
                      name, set));
    end
    while (env.cycle() < start + longint'(backend.set_refresh_length)) @(posedge env.sys.clk);
  endtask

  virtual task sb_body(lmf_env env);
    be_model backend = env.backend[0];
    set = $urandom_range(NumBankSets - 1);
    place_only(env);
    write_wait_limit(env, wait_limit);

    // The set stays due and is refreshed only at its deadline, by a back end
    // that keeps the level high through the refresh as well
    backend.early_off[set] = 1;
    backend.due_while_owed = 1;
    backend.place_due(set, env.cycle() + 2);
    $display("[%0d] %s: set %0d of subch 0 due from cycle %0d, no early refresh", env.cycle(), name,
             set, env.cycle() + 2);
    feeding = 1;
    fork
      feed(env);
    join_none

    stream = StreamReads;
    env.wait_cycles(settle_cycles);
    for (int index = 0; index < rounds; index++) held_request(env, 1, index);
    for (int index = 0; index < rounds; index++) late_request(env, index);
    stream = StreamWrites;
    reach_deadline(env);
    env.wait_cycles(settle_cycles);
    for (int index = 0; index < rounds; index++) held_request(env, 0, index);
    stream = StreamNone;
    feeding = 0;
    drain(env, 20000, name);

    $display("%s: %0d of %0d held requests picked from the urgent tier against the mode", name,
             held_picks, 2 * rounds);
    if (held_picks != 2 * rounds) begin
      error($sformatf("%s: %0d of %0d held requests went as expected", name, held_picks,
                      2 * rounds));
    end
    if (late_picks != rounds) begin
      error($sformatf("%s: %0d of %0d late reads went before wait_limit", name, late_picks,
                      rounds));
    end
    if (tally.early(env, 0) != 0 || tally.forced(env, 0) != 1) begin
      error($sformatf("%s: %0d early and %0d forced refreshes, expected only the one at the deadline",
                      name, tally.early(env, 0), tally.forced(env, 0)));
    end
  endtask
endclass
