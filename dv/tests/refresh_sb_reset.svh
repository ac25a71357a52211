// Block resets while a set refreshes and another is due

class refresh_sb_reset_test extends refresh_sb_base;
  localparam int IdleRise = 3;
  int rounds = 4;
  int watch_limit = 3000;
  int situation_rounds;
  longint unsigned reset_rise;
  int idle_checked;

  function new();
    name = "refresh_sb_reset";
    budget = 120000;
    reads_only = 0;
  endfunction

  virtual function void configure(lmf_env env);
    super.configure(env);
    foreach (env.master[port]) begin
      env.master[port].rready_percent = 90;
      env.master[port].bready_percent = 90;
    end
    foreach (env.backend[subch]) begin
      env.backend[subch].latency_min = 20;
      env.backend[subch].latency_max = 120;
    end
  endfunction

  function int queued(lmf_env env);
    int count = 0;
    foreach (env.master[port]) count += env.master[port].ar_queued + env.master[port].aw_queued;
    return count;
  endfunction

  function void queue_traffic(lmf_env env, int count);
    for (int i = 0; i < count; i++) begin
      foreach (env.master[port]) begin
        if ($urandom_range(1) == 0) env.master[port].write(gen.random_write());
        else env.master[port].read(gen.hot_read());
      end
    end
  endfunction

  // be_set_idle after rst_n rises in cycle r: low in r to r + 2, then high for
  // each set until two cycles before the first admit event of the set. A low
  // bit is judged a cycle late, because the lookup that may excuse it shows
  // as an admit event in the next cycle.
  task watch_idle(lmf_env env);
    bit done[NumSubch][NumBankSets];
    bit low_before[NumSubch][NumBankSets];
    int open_sets = NumSubch * NumBankSets;
    longint unsigned cycle;
    @(posedge env.sys.rst_n);
    reset_rise = env.cycle();
    while (open_sets > 0 && env.cycle() < reset_rise + longint'(watch_limit)) begin
      @(negedge env.sys.clk);
      cycle = env.cycle();
      if (env.sys.rst_n !== 1'b1) break;
      for (int subch = 0; subch < NumSubch; subch++) begin
        admit_evt_t admit = env.events.admit_evt[subch];
        logic [NumBankSets-1:0] idle = env.backend[subch].vif.set_idle;
        int admit_set = admit.valid === 1'b1 ? env.set_of_line(admit.line) : -1;
        for (int set = 0; set < NumBankSets; set++) begin
          if (done[subch][set]) continue;
          if (cycle < reset_rise + IdleRise) begin
            if (idle[set] !== 1'b0) begin
              error($sformatf(
                    "%s: subch %0d be_set_idle of set %0d not low in cycle %0d, %0d after rst_n rose",
                    name, subch, set, cycle, cycle - reset_rise));
            end
            continue;
          end
          if (set == admit_set) begin
            done[subch][set] = 1;
            open_sets--;
            continue;
          end
          if (low_before[subch][set]) begin
            error($sformatf(
                  "%s: subch %0d be_set_idle of set %0d low in cycle %0d, %0d after rst_n rose, before any lookup to the set",
                  name, subch, set, cycle - 1, cycle - 1 - reset_rise));
            done[subch][set] = 1;
            open_sets--;
            continue;
          end
          low_before[subch][set] = idle[set] !== 1'b1;
          idle_checked++;
        end
      end
    end
  endtask

  task round(lmf_env env, int index);
    string what = $sformatf("%s round %0d", name, index);
    int length = $urandom_range(12, 1);
    int subch = $urandom_range(NumSubch - 1);
    be_model backend = env.backend[subch];
    int refreshing;
    int due;
    longint unsigned placed;
    bit [31:0] value;
    int waited = 0;

    // Traffic in flight, then a refresh of one set and a due level on another
    queue_traffic(env, 20);
    do begin
      env.wait_cycles(1);
      waited++;
    end while ((queued(env) > 0 && waited < 3000) || waited < 200 + 37 * index);
    do refreshing = $urandom_range(NumBankSets - 1);
    while (backend.set_in_refresh(refreshing, env.cycle() + 2));
    do due = $urandom_range(NumBankSets - 1); while (due == refreshing);
    placed = env.cycle() + 2;
    backend.early_off[due] = 1;
    backend.place_refresh(refreshing, placed);
    backend.place_due(due, placed);
    while (env.cycle() < placed + longint'($urandom_range(20, 2))) @(posedge env.sys.clk);
    if (backend.set_in_refresh(refreshing, env.cycle() + 1) && backend.set_due(due)) begin
      situation_rounds++;
    end
    $display("[%0d] %s: reset for %0d cycles, subch %0d set %0d refreshing since %0d, set %0d owes %0d",
             env.cycle(), what, length, subch, refreshing, placed, due, backend.owed[due]);

    fork
      watch_idle(env);
      env.reset_block(length);
    join_none
    while (env.sys.rst_n !== 1'b0) @(posedge env.sys.clk);
    @(negedge env.sys.clk);
    @(posedge env.sys.clk);
    while (env.sys.rst_n !== 1'b1) @(posedge env.sys.clk);
    env.wait_open();
    backend.early_off[due] = 0;
    csr.reset();

    // REFRESH_AWARE is clear after the reset; set it again under quiesce
    csr.read(env, CsrSchBank, value);
    if (value[16] !== 1'b0) error($sformatf("%s: REFRESH_AWARE reads 1 after the reset", what));
    csr.check(env, CsrSchBank, "after the reset");
    write_refresh_aware(env, csr, 1, what);

    // Traffic after the reset
    queue_traffic(env, 10);
    drain(env, 30000, what);
  endtask

  virtual task sb_body(lmf_env env);
    gen.make_hot_pages(2);
    gen.hot_percent = 50;
    for (int index = 0; index < rounds; index++) round(env, index);
    $display("%s: %0d of %0d resets came while a set refreshed and another was due, %0d idle bits checked after them",
             name, situation_rounds, rounds, idle_checked);
    if (situation_rounds != rounds) begin
      error($sformatf("%s: only %0d of %0d resets met a refresh and a due set", name,
                      situation_rounds, rounds));
    end
    foreach (env.backend[subch]) begin
      if (env.backend[subch].missed_deadlines != 0) begin
        error($sformatf("%s: subch %0d missed %0d refresh deadlines", name, subch,
                        env.backend[subch].missed_deadlines));
      end
    end
  endtask
endclass
