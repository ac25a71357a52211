// Activation tracking test base

// Program the tracking fields and RH_CTRL under QUIESCE, read them back and
// release QUIESCE. Setting ENABLE loads every count with 1,023, and IDLE
// rises again only when every set's requests have brought its counts below
// RAAIMT, so IDLE is polled before QUIESCE is cleared.
task automatic write_tracking(lmf_env env, csr_map csr, rh_regs_t regs, string what);
  bit reached;
  int waited;
  quiesce_and_idle(env, csr, 20000, what, reached);
  if (reached) begin
    csr.write(env, CsrRhRaa, (32'(regs.raammt) << 16) | 32'(regs.raaimt));
    csr.write(env, CsrRhDec, (32'(regs.row_min) << 16) | 32'(regs.ref_dec));
    csr.write(env, CsrRhCtrl, {30'b0, regs.name_enable, regs.enable});
    csr.check(env, CsrRhCtrl, what);
    csr.check(env, CsrRhRaa, what);
    csr.check(env, CsrRhDec, what);
    if (env.rh != regs) error($sformatf("%s: the bench did not see the tracking fields written", what));
    if (regs.enable) foreach (env.backend[subch]) env.backend[subch].clear_row_counts();
    csr.wait_idle(env, 40000, what, waited);
    if (waited >= 0) $display("[%0d] %s: IDLE %0d cycles after the writes", env.cycle(), what, waited);
    foreach (env.backend[subch]) begin
      foreach (env.backend[subch].raa[bank]) env.backend[subch].raa_peak[bank] = env.backend[subch].raa[bank];
    end
  end
  csr.write(env, CsrCtrl, 32'h0);
  $display("[%0d] %s: tracking %s, RAAIMT %0d, RAAMMT %0d, REF_DEC %0d, ROW_MIN %0d, naming %s",
           env.cycle(), what, regs.enable ? "on" : "off", regs.raaimt, regs.raammt, regs.ref_dec,
           regs.row_min, regs.name_enable ? "on" : "off");
endtask

// Every request performed and every bank's count below RAAIMT
function automatic bit tracking_settled(lmf_env env);
  foreach (env.backend[subch]) begin
    if (env.backend[subch].manage_outstanding() || env.backend[subch].offer_seen) return 0;
    foreach (env.backend[subch].raa[bank]) begin
      if (env.backend[subch].raa[bank] >= int'(env.rh.raaimt)) return 0;
    end
  end
  return 1;
endfunction

// Wait for the requests that setting ENABLE starts, as every count loads
// RAAMMT, or for the end of a traffic's requests
task automatic wait_tracking_settled(lmf_env env, int limit, string what);
  longint unsigned start = env.cycle();
  while (!tracking_settled(env) && env.cycle() - start < limit) @(posedge env.sys.clk);
  if (!tracking_settled(env)) begin
    error($sformatf("%s: tracking not settled after %0d cycles", what, limit));
  end else begin
    $display("[%0d] %s: every count below RAAIMT after %0d cycles", env.cycle(), what,
             env.cycle() - start);
  end
endtask

// Management operations of a set, and the rows named in them per bank
class rh_tally;
  longint unsigned takes_base[NumSubch];
  longint unsigned ops_base[NumSubch];
  longint unsigned acts_base[NumSubch];

  function void start(lmf_env env);
    foreach (env.backend[subch]) begin
      takes_base[subch] = env.backend[subch].manage_takes;
      ops_base[subch] = env.backend[subch].manage_ops;
      acts_base[subch] = env.backend[subch].acts;
    end
  endfunction

  function longint unsigned takes(lmf_env env, int subch);
    return env.backend[subch].manage_takes - takes_base[subch];
  endfunction

  function longint unsigned ops(lmf_env env, int subch);
    return env.backend[subch].manage_ops - ops_base[subch];
  endfunction

  function longint unsigned acts(lmf_env env, int subch);
    return env.backend[subch].acts - acts_base[subch];
  endfunction

  function void print(lmf_env env, string label);
    foreach (env.backend[subch]) begin
      $display("%s: subch %0d %0d ACTs, %0d requests taken, %0d operations, worst start %0d cycles after the take",
               label, subch, acts(env, subch), takes(env, subch), ops(env, subch),
               env.backend[subch].worst_manage_start);
    end
  endfunction
endclass

virtual class rh_test_base extends wr_test_base;
  rh_tally tally;
  bit all_bank_refresh = 1;
  bit refresh_off = 0;

  // Tracking fields of the test
  int raaimt = 64;
  int raammt = 192;
  int ref_dec = 32;
  int row_min = 4;
  bit name_enable = 1;

  // Rows named per bank of the subchannel under test, by row
  int named[NumBanks][int];
  longint unsigned named_ops;
  longint unsigned plain_ops;
  int watch_subch;
  bit watching_named;

  // Bank timing with every row closed after use, so that every command to a
  // bank is an ACT, and refresh close to DDR5 at 360 MHz
  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].check_data = 1;
    foreach (env.backend[subch]) begin
      env.backend[subch].close_percent = 100;
      if (refresh_off) begin
        continue;
      end else if (all_bank_refresh) begin
        env.backend[subch].refresh_period = 1400;
        env.backend[subch].refresh_length = 120;
      end else begin
        env.backend[subch].start_same_bank(0);
      end
    end
    $display("%s: %s, rows closed after use", name, refresh_off ? "no refresh" : all_bank_refresh ?
                 "all-bank refresh every 1400 cycles for 120" : "same-bank refresh");
  endfunction

  virtual task body(lmf_env env);
    tally = new();
    rh_body(env);
    tally.print(env, name);
    foreach (env.backend[subch]) begin
      $display("%s: subch %0d %0d ACT reports, %0d refresh reports, worst report %0d cycles after its start",
               name, subch, env.backend[subch].act_reports_sent,
               env.backend[subch].ref_reports_sent, env.backend[subch].worst_report_delay);
    end
  endtask

  pure virtual task rh_body(lmf_env env);

  function bit [31:0] raa_word(int imt, int mmt);
    return (32'(mmt) << 16) | 32'(imt);
  endfunction

  function bit [31:0] dec_word(int dec, int min);
    return (32'(min) << 16) | 32'(dec);
  endfunction

  function rh_regs_t test_regs(bit enable);
    rh_regs_t regs;
    regs.enable = enable;
    regs.name_enable = name_enable;
    regs.raaimt = RaaWidth'(raaimt);
    regs.raammt = RaaWidth'(raammt);
    regs.ref_dec = RaaWidth'(ref_dec);
    regs.row_min = TrackCountWidth'(row_min);
    return regs;
  endfunction

  task program_tracking(lmf_env env, bit enable, string what);
    write_tracking(env, csr, test_regs(enable), what);
  endtask

  task settle_tracking(lmf_env env, int limit, string what);
    wait_tracking_settled(env, limit, what);
  endtask

  // Record the rows named in each operation of a subchannel as it is taken
  task watch_named(lmf_env env, int subch);
    be_model backend = env.backend[subch];
    watch_subch = subch;
    watching_named = 1;
    while (watching_named) begin
      @(negedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) continue;
      if (backend.vif.manage_valid === 1'b1 && backend.vif.manage_ready === 1'b1) begin
        manage_req_t request = backend.vif.manage;
        int set = int'(request.rank) * NumBanksPerGroup + int'(request.bank);
        if (request.row_valid == '0) plain_ops++;
        else named_ops++;
        for (int group = 0; group < NumBankGroups; group++) begin
          if (request.row_valid[group]) named[bank_in_set(set, group)][int'(request.row[group])]++;
        end
      end
    end
  endtask

  // Every row named in a bank is one of the rows the bank activated
  function void check_named_rows(lmf_env env, int subch, int bank);
    foreach (named[bank][row]) begin
      if (!env.backend[subch].row_acts[bank].exists(row)) begin
        error($sformatf("%s: subch %0d bank %0d row %0h named %0d times, never activated", name,
                        subch, bank, row, named[bank][row]));
      end
    end
  endfunction

  // Print the activations of each row of a bank, in all and since last named
  function void print_rows(lmf_env env, int subch, int bank);
    be_model backend = env.backend[subch];
    foreach (backend.row_acts[bank][row]) begin
      $display("%s: subch %0d bank %0d row %05h: %0d ACTs, %0d since last named, named %0d times",
               name, subch, bank, row, backend.row_acts[bank][row],
               backend.row_acts_since_named[bank][row],
               named[bank].exists(row) ? named[bank][row] : 0);
    end
  endfunction

  // Keep up to depth reads per port to the listed rows of one bank
  // outstanding, in the order of the list, until stopped. A weight list
  // repeats rows.
  bit hammering;
  task hammer(lmf_env env, int subch, int bank, int rows[$], int ports = NumAxiPorts,
              int depth = 8);
    int next = 0;
    hammering = 1;
    while (hammering) begin
      for (int port = 0; port < ports; port++) begin
        axi_master master = env.master[port];
        if (master.ar_queued + int'(master.reads_accepted - master.reads_done) < depth) begin
          axi_burst b = gen.single_line(gen.line_in_bank(subch, bank, rows[next]));
          b.id = AxiIdWidth'($urandom_range(15));
          b.qos = 4'd0;
          b.delay = 0;
          env.master[port].read(b);
          next = (next + 1) % rows.size();
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // The peak count of a bank since ENABLE was set, against RAAMMT
  function void report_peak(lmf_env env, int subch, int bank);
    $display("%s: subch %0d bank %0d count peaked at %0d (RAAMMT %0d, margin %0d)", name, subch,
             bank, env.backend[subch].raa_peak[bank], raammt, env.backend[subch].hold_margin);
  endfunction

  // Read the counters of requests and hold cycles, checked by the model
  task read_counters(lmf_env env, string what);
    bit [31:0] requests;
    bit [31:0] hold;
    csr.read(env, CsrRhRequests, requests);
    csr.read(env, CsrRhHold, hold);
    $display("[%0d] %s: RH_REQUESTS %08h, RH_HOLD %08h", env.cycle(), what, requests, hold);
  endtask
endclass

// Hammering of one bank by a list of rows, checked after a drain
virtual class rh_hammer_base extends rh_test_base;
  int hammer_cycles = 20000;
  int hammer_ports = NumAxiPorts;
  int subch;
  int bank;
  int set;
  int rows[$];
  int order[$];
  longint unsigned set_takes;

  // Rows of the pattern and the order in which they are read
  pure virtual function void choose_rows();

  virtual task rh_body(lmf_env env);
    phase(env);
  endtask

  // One bank hammered by the pattern, then drained and checked
  task phase(lmf_env env);
    int previous = bank;
    subch = $urandom_range(NumSubch - 1);
    do bank = $urandom_range(NumBanks - 1); while (bank == previous);
    set = set_of_bank(bank);
    rows.delete();
    order.delete();
    set_takes = 0;
    named_ops = 0;
    plain_ops = 0;
    foreach (named[b]) named[b].delete();
    choose_rows();
    $display("[%0d] %s: subch %0d bank %0d (set %0d), %0d rows in a pattern of %0d reads",
             env.cycle(), name, subch, bank, set, rows.size(), order.size());
    if (!env.rh.enable) begin
      program_tracking(env, 1, name);
      settle_tracking(env, 20000, {name, " after ENABLE"});
    end

    tally.start(env);
    hammering = 1;
    fork
      watch_named(env, subch);
      count_set_takes(env);
      hammer(env, subch, bank, order, hammer_ports);
    join_none
    for (int step = 0; step < hammer_cycles / 5000; step++) begin
      env.wait_cycles(5000);
      $display("[%0d] %s: %0d ACTs on the bank, %0d requests of its set taken, count %0d",
               env.cycle(), name, env.backend[subch].bank_acts[bank], set_takes,
               env.backend[subch].raa[bank]);
    end
    env.wait_cycles(hammer_cycles % 5000);
    hammering = 0;
    drain(env, 20000, name);
    settle_tracking(env, 5000, {name, " after the traffic"});
    watching_named = 0;
    read_counters(env, name);

    print_rows(env, subch, bank);
    report_peak(env, subch, bank);
    $display("%s: %0d requests of set %0d taken, %0d operations named rows, %0d were plain", name,
             set_takes, set, named_ops, plain_ops);
    check_named_rows(env, subch, bank);
    if (set_takes == 0) error($sformatf("%s: no request of set %0d taken", name, set));
    check_pattern(env);
  endtask

  // Checks of the pattern itself
  virtual function void check_pattern(lmf_env env);
  endfunction

  task count_set_takes(lmf_env env);
    be_model backend = env.backend[subch];
    while (hammering) begin
      @(negedge env.sys.clk);
      if (env.sys.rst_n === 1'b1 && backend.vif.manage_valid === 1'b1 &&
          backend.vif.manage_ready === 1'b1) begin
        manage_req_t request = backend.vif.manage;
        if (int'(request.rank) * NumBanksPerGroup + int'(request.bank) == set) set_takes++;
      end
    end
  endtask

  function int times_named(int row);
    return named[bank].exists(row) ? named[bank][row] : 0;
  endfunction

  // A random row with room for its two neighbours
  function int random_row();
    return $urandom_range((1 << RowWidth) - 2, 1);
  endfunction
endclass
