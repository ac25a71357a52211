// Same-bank refresh test base

localparam int CsrSchTimeout = 12'h164;
localparam int CsrSchBank = 12'h168;

// Set or clear SCH_BANK.REFRESH_AWARE under quiesce and read it back
task automatic write_refresh_aware(lmf_env env, csr_map csr, bit aware, string what);
  bit reached;
  bit [31:0] value;
  quiesce_and_idle(env, csr, 20000, what, reached);
  if (reached) begin
    value = csr.value[CsrSchBank];
    value[16] = aware;
    csr.write(env, CsrSchBank, value);
    csr.check(env, CsrSchBank, "after writing REFRESH_AWARE");
    if (env.refresh_aware != aware) begin
      error($sformatf("%s: the bench saw REFRESH_AWARE %0d, written %0d", what, env.refresh_aware,
                      aware));
    end
  end
  csr.write(env, CsrCtrl, 32'h0);
  $display("[%0d] %s: REFRESH_AWARE %0s", env.cycle(), what, aware ? "set" : "clear");
endtask

// Early and forced refreshes of each subchannel since a start
class sb_refresh_tally;
  longint unsigned early_base[NumSubch];
  longint unsigned forced_base[NumSubch];
  longint unsigned placed_base[NumSubch];

  function void start(lmf_env env);
    foreach (env.backend[subch]) begin
      early_base[subch]  = env.backend[subch].early_refreshes;
      forced_base[subch] = env.backend[subch].forced_refreshes;
      placed_base[subch] = env.backend[subch].placed_refreshes;
    end
  endfunction

  function longint unsigned early(lmf_env env, int subch);
    return env.backend[subch].early_refreshes - early_base[subch];
  endfunction

  function longint unsigned forced(lmf_env env, int subch);
    return env.backend[subch].forced_refreshes - forced_base[subch];
  endfunction

  function longint unsigned placed(lmf_env env, int subch);
    return env.backend[subch].placed_refreshes - placed_base[subch];
  endfunction

  function longint unsigned forced_total(lmf_env env);
    longint unsigned total = 0;
    foreach (env.backend[subch]) total += forced(env, subch);
    return total;
  endfunction

  function void print(lmf_env env, string label);
    foreach (env.backend[subch]) begin
      $display("%s: subch %0d %0d early and %0d forced same-bank refreshes", label, subch,
               early(env, subch), forced(env, subch));
    end
  endfunction
endclass

virtual class refresh_sb_base extends wr_test_base;
  sb_refresh_tally tally;
  bit reads_only = 1;
  bit periodic = 1;

  // Same-bank mode from the start; the directed tests place their due times.
  // The masters check read data against the reset pattern, which holds while
  // nothing is written.
  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].check_data = reads_only;
    foreach (env.backend[subch]) begin
      env.backend[subch].start_same_bank(0);
      if (!periodic) env.backend[subch].stop_due_times();
    end
    $display("%s: same-bank refresh, t_REFI %0d, t_RFCsb %0d, limit %0d, %s", name,
             env.backend[0].refresh_interval, env.backend[0].set_refresh_length,
             env.backend[0].postpone_limit, periodic ? "due times every t_REFI" :
                 "due times placed by the test");
  endfunction

  virtual task body(lmf_env env);
    tally = new();
    tally.start(env);
    write_refresh_aware(env, csr, 1, name);
    sb_body(env);
    tally.print(env, name);
  endtask

  pure virtual task sb_body(lmf_env env);

  // Set WAIT_LIMIT under quiesce
  task write_wait_limit(lmf_env env, int limit);
    bit reached;
    bit [31:0] value = csr.value[CsrSchTimeout];
    quiesce_and_idle(env, csr, 20000, name, reached);
    value[27:16] = 12'(limit);
    if (reached) csr.write(env, CsrSchTimeout, value);
    csr.write(env, CsrCtrl, 32'h0);
    $display("[%0d] %s: wait_limit %0d", env.cycle(), name, limit);
  endtask

  // Wait for every AXI and coherent request to be answered
  task drain_all(lmf_env env, int limit);
    longint unsigned start = env.cycle();
    while (!env.home.quiet() && env.cycle() - start < limit) @(posedge env.sys.clk);
    if (!env.home.quiet()) error($sformatf("%s: coherent requests unanswered after %0d cycles", name,
                                           limit));
    drain(env, limit, name);
  endtask

  // Leave every due time to the test
  function void place_only(lmf_env env);
    foreach (env.backend[subch]) env.backend[subch].stop_due_times();
  endfunction

  // Line of a bank set: the group picks the bank within the set
  function longint unsigned line_in_set(int subch, int set, int group, int row);
    return gen.line_in_bank(subch, bank_in_set(set, group), row);
  endfunction

  function axi_burst set_read(longint unsigned line, int id);
    axi_burst b = gen.single_line(line);
    b.id = AxiIdWidth'(id);
    b.qos = 4'd0;
    b.delay = 0;
    return b;
  endfunction

  // First admission of a line from a source since an index of the monitor, or -1
  function int admission(int from, int source, longint unsigned line, bit write);
    for (int i = from; i < monitor.admits.size(); i++) begin
      wr_admit_t admit = monitor.admits[i];
      if (admit.source == source && admit.line == line && admit.write == write && !admit.merged)
        return i;
    end
    return -1;
  endfunction

  // Wait for an admission and return its index, or -1 after the limit
  task wait_admission(lmf_env env, int from, int source, longint unsigned line, bit write,
                      int limit, string what, output int index);
    longint unsigned start = env.cycle();
    index = admission(from, source, line, write);
    while (index < 0 && env.cycle() - start < limit) begin
      @(posedge env.sys.clk);
      index = admission(from, source, line, write);
    end
    if (index < 0) error($sformatf("%s: not admitted in %0d cycles", what, limit));
  endtask

  // Wait for the pick of an admitted entry
  task wait_pick(lmf_env env, int index, int limit, string what);
    longint unsigned start = env.cycle();
    while (monitor.admits[index].pick_cycle == 0 && env.cycle() - start < limit) begin
      @(posedge env.sys.clk);
    end
    if (monitor.admits[index].pick_cycle == 0) begin
      error($sformatf("%s: admitted at %0d, not picked in %0d cycles", what,
                      monitor.admits[index].cycle, limit));
    end
  endtask

  // Wait until a refresh of the set starts after a cycle, and return its start
  task wait_set_refresh(lmf_env env, int subch, int set, longint unsigned after, int limit,
                        string what, output longint unsigned start);
    be_model backend = env.backend[subch];
    longint unsigned began = env.cycle();
    start = 0;
    while (env.cycle() - began < limit) begin
      if (backend.set_refreshed[set] && backend.set_refresh_start[set] > after &&
          backend.set_refresh_start[set] <= env.cycle()) begin
        start = backend.set_refresh_start[set];
        return;
      end
      @(posedge env.sys.clk);
    end
    error($sformatf("%s: no refresh of set %0d after cycle %0d within %0d cycles", what, set, after,
                    limit));
  endtask
endclass
