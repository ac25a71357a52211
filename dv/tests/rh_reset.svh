// Reset of the block in mid-hammering, and ENABLE set after traffic

class rh_reset_test extends rh_test_base;
  int subch;
  int bank;
  int rows[$];
  longint unsigned takes[NumSubch][NumBankSets];
  bit counting_takes;

  function new();
    name   = "rh_reset";
    budget = 150000;
  endfunction

  task count_takes(lmf_env env);
    while (counting_takes) begin
      @(negedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) continue;
      foreach (env.backend[s]) begin
        be_model backend = env.backend[s];
        if (backend.vif.manage_valid === 1'b1 && backend.vif.manage_ready === 1'b1) begin
          takes[s][int'(backend.vif.manage.rank) * NumBanksPerGroup + int'(backend.vif.manage.bank)]++;
        end
      end
    end
  endtask

  // Setting ENABLE loads every count with RAAMMT, at or above RAAIMT, so every
  // set of both subchannels asks for management at once
  task check_every_set_taken(lmf_env env, string what);
    int missing = 0;
    foreach (takes[s, set]) if (takes[s][set] == 0) missing++;
    $display("[%0d] %s: %0d sets of %0d without a request taken", env.cycle(), what, missing,
             NumSubch * NumBankSets);
    if (missing != 0) error($sformatf("%s: %0d sets never asked for management", what, missing));
  endtask

  task hammer_for(lmf_env env, int cycles);
    fork
      hammer(env, subch, bank, rows);
    join_none
    env.wait_cycles(cycles);
    hammering = 0;
  endtask

  virtual task rh_body(lmf_env env);
    be_model backend;
    bit [31:0] status;
    longint unsigned start;
    longint unsigned takes_before;
    subch = $urandom_range(NumSubch - 1);
    bank = $urandom_range(NumBanks - 1);
    backend = env.backend[subch];
    rows.push_back($urandom_range((1 << RowWidth) - 1));
    $display("[%0d] %s: subch %0d bank %0d hammered by row %05h", env.cycle(), name, subch, bank,
             rows[0]);
    counting_takes = 1;
    fork
      count_takes(env);
    join_none

    program_tracking(env, 1, name);
    settle_tracking(env, 20000, {name, " after ENABLE"});
    check_every_set_taken(env, {name, " after ENABLE"});

    // Hammer with the operations started late, and reset the block while a
    // request of the bank's set is taken and not yet performed
    backend.manage_start_delay = 400;
    backend.manage_start_limit = 2000;
    fork
      hammer(env, subch, bank, rows);
    join_none
    start = env.cycle();
    while (backend.taken_requests.size() == 0 && env.cycle() - start < 20000) @(posedge env.sys.clk);
    env.wait_cycles($urandom_range(200, 20));
    hammering = 0;
    if (backend.taken_requests.size() == 0) begin
      error($sformatf("%s: no request taken while hammering", name));
    end
    $display("[%0d] %s: reset with %0d requests taken and not performed, count %0d", env.cycle(),
             name, backend.taken_requests.size(), backend.raa[bank]);
    env.reset_block($urandom_range(12, 1));
    csr.reset();
    env.wait_open(5000);
    backend.manage_start_delay = 2;
    backend.manage_start_limit = 768;
    $display("[%0d] %s: block open again, %0d requests still taken", env.cycle(), name,
             backend.taken_requests.size());
    if (backend.manage_outstanding()) error($sformatf("%s: the block opened before the taken request was reported", name));
    drain(env, 20000, name);
    csr.check_all(env, "after the reset");
    csr.read(env, CsrErrStatus, status);
    if (status[ErrStatusManage]) error($sformatf("%s: MANAGE error after the reset", name));

    // Traffic with ENABLE clear: no request and no hold
    takes_before = backend.manage_takes;
    hammer_for(env, 8000);
    drain(env, 20000, name);
    if (backend.manage_takes != takes_before) begin
      error($sformatf("%s: %0d requests taken with ENABLE clear", name,
                      backend.manage_takes - takes_before));
    end
    read_counters(env, {name, " with ENABLE clear"});

    // ENABLE set after the traffic
    foreach (takes[s, set]) takes[s][set] = 0;
    program_tracking(env, 1, {name, " after traffic"});
    settle_tracking(env, 20000, {name, " after ENABLE"});
    check_every_set_taken(env, {name, " after ENABLE set again"});
    tally.start(env);
    hammer_for(env, 10000);
    drain(env, 20000, name);
    settle_tracking(env, 5000, {name, " after the traffic"});
    report_peak(env, subch, bank);
    read_counters(env, name);
    counting_takes = 0;
  endtask
endclass
