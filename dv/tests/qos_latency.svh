// QoS latency timers

class qos_latency_test extends coh_test_base;
  localparam int Prescale = 3;
  localparam int Limit = 8;
  localparam int CohPrescale = 0;
  localparam int CohLimit = 1;
  // The command in progress on the bank (a row miss) plus the pick pipeline
  localparam int PickSlack = 20;
  int rounds = 3;
  int bank;
  int hit_row;
  bit feeding;
  bit [3:0] hit_qos;
  int held_urgent[NumClasses];
  int held_control[NumClasses];
  int coh_urgent[2];

  function new();
    name   = "qos_latency";
    budget = 200000;
  endfunction

  // Both builds run the test; the min build has no QoS and no home node
  virtual task body(lmf_env env);
    home = env.home;
    coh_body(env);
  endtask

  // Row hits to one bank of subchannel 0 from ports 0 and 1
  task feed_hits(lmf_env env);
    while (feeding) begin
      for (int port = 0; port < 2; port++) begin
        if (env.master[port].ar_queued < 8) begin
          axi_burst b = gen.single_line(gen.line_in_bank(0, bank, hit_row));
          b.id = AxiIdWidth'($urandom_range(15));
          b.qos = hit_qos;
          b.delay = 0;
          env.master[port].read(b);
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Quiesce and program the timer of one class, every other class off
  task program_timer(lmf_env env, int cls, int prescale, int limit);
    bit reached;
    quiesce_and_idle(env, csr, 20000, $sformatf("%s timer setup", name), reached);
    csr.write(env, 12'h18C, prescale);
    csr.write(env, 12'h190, limit << (8 * cls));
    csr.write(env, CsrCtrl, 32'h0);
  endtask

  // Cycles from the admit event after which the entry must be urgent
  function int latest_urgent(int prescale, int limit);
    return limit * (prescale + 1) + 1;
  endfunction

  function int earliest_urgent(int prescale, int limit);
    return (limit - 1) * (prescale + 1) + 2;
  endfunction

  // One row miss of the class under test behind the row hits, measured from its
  // admit event to its pick event
  task victim_round(lmf_env env, int cls, bit timer_on);
    longint unsigned line;
    longint unsigned start;
    int index;
    int waited;
    int tier;
    int row;
    int earliest = earliest_urgent(Prescale, Limit);
    int latest = latest_urgent(Prescale, Limit);
    string what = $sformatf("%s class %0d timer %s", name, cls, timer_on ? "on" : "off");

    // Load the bank with row hits first
    feeding = 1;
    fork
      feed_hits(env);
    join_none
    env.wait_cycles(300);

    do row = $urandom_range((1 << RowWidth) - 1); while (row == hit_row);
    line = gen.line_in_bank(0, bank, row);
    start = env.cycle();
    if (cls == ClassWr) begin
      axi_burst b = gen.line_write(line, 1);
      b.delay = 0;
      env.master[2].write(b);
    end else begin
      axi_burst b = gen.single_line(line);
      b.id = AxiIdWidth'(8'h40);
      b.qos = (cls == ClassRt) ? 4'hF : 4'h0;
      b.delay = 0;
      env.master[2].read(b);
    end

    // Wait for the pick of the victim
    index = -1;
    while (env.cycle() - start < 3000) begin
      @(posedge env.sys.clk);
      index = monitor.find_admit(line, cls == ClassWr, 2, start);
      if (index >= 0 && monitor.admits[index].pick_cycle != 0) break;
    end
    feeding = 0;
    if (index < 0 || monitor.admits[index].pick_cycle == 0) begin
      error($sformatf("%s: the row miss was not picked within 3000 cycles", what));
      drain(env, 20000, what);
      return;
    end
    waited = int'(monitor.admits[index].pick_cycle - monitor.admits[index].cycle);
    tier = monitor.admits[index].tier;
    $display("[%0d] %s: row miss picked %0d cycles after its admission, tier %0d", env.cycle(),
             what, waited, tier);

    // With the timer the miss turns urgent in its window, without it only by
    // starvation. The min build has no timers, so its rounds are all controls.
    if (timer_on && csr.coh_built) begin
      if (tier == TierUrgent && waited < earliest) begin
        error($sformatf("%s: urgent after %0d cycles, before the earliest %0d", what, waited,
                        earliest));
      end else if (tier == TierUrgent && waited <= latest + PickSlack) begin
        held_urgent[cls]++;
      end else if (waited > latest + PickSlack) begin
        error($sformatf("%s: picked after %0d cycles from tier %0d, above %0d plus %0d", what,
                        waited, tier, latest, PickSlack));
      end
    end else begin
      if (tier == TierUrgent && waited <= latest + PickSlack) begin
        error($sformatf("%s: urgent after %0d cycles with no timer", what, waited));
      end
      if (waited > latest + PickSlack) held_control[cls]++;
    end
    drain(env, 20000, what);
  endtask

  // Coherent reads of other rows of the bank behind the row hits
  task coh_round(lmf_env env, bit timer_on);
    longint unsigned start;
    int urgent = 0;
    int picks = 0;
    string what = $sformatf("%s coherent timer %s", name, timer_on ? "on" : "off");
    feeding = 1;
    fork
      feed_hits(env);
    join_none
    env.wait_cycles(300);
    start = env.cycle();
    for (int i = 0; i < 8; i++) begin
      int row;
      do row = $urandom_range((1 << RowWidth) - 1); while (row == hit_row);
      home.read(line_addr_t'(gen.line_in_bank(0, bank, row)));
    end
    wait_home_quiet(env, 5000, what);
    feeding = 0;
    drain(env, 20000, what);
    foreach (monitor.admits[i]) begin
      if (monitor.admits[i].cycle < start || monitor.admits[i].source != SourceCoh) continue;
      picks++;
      if (monitor.admits[i].tier == TierUrgent) urgent++;
    end
    $display("[%0d] %s: %0d of %0d coherent reads picked urgent", env.cycle(), what, urgent, picks);
    coh_urgent[timer_on] += urgent;
  endtask

  virtual task coh_body(lmf_env env);
    int classes[3] = '{ClassBe, ClassRt, ClassWr};
    bank = $urandom_range(NumBanks - 1);
    hit_row = $urandom_range((1 << RowWidth) - 1);
    $display("[%0d] %s: bank %0d row %0h of subchannel 0 kept busy with row hits, timer tick %0d cycles, limit %0d ticks",
             env.cycle(), name, bank, hit_row, Prescale + 1, Limit);

    // A row miss of each AXI class, with and without its timer
    foreach (classes[i]) begin
      int cls = classes[i];
      hit_qos = (cls == ClassBe) ? 4'hF : 4'h0;
      for (int on = 1; on >= 0; on--) begin
        program_timer(env, cls, Prescale, on ? Limit : 0);
        for (int round = 0; round < rounds; round++) victim_round(env, cls, on);
      end
      $display("%s: class %0d: %0d rounds urgent by the timer, %0d held past its window without it",
               name, cls, held_urgent[cls], held_control[cls]);
      if (csr.coh_built && held_urgent[cls] == 0) begin
        error($sformatf("%s: class %0d never turned urgent by its timer", name, cls));
      end
      if (held_control[cls] == 0) begin
        error($sformatf("%s: class %0d was never held past the timer window without it", name,
                        cls));
      end
    end

    // Coherent reads: one tick of one cycle makes every waiting read urgent
    if (csr.coh_built) begin
      hit_qos = 4'h0;
      for (int on = 1; on >= 0; on--) begin
        program_timer(env, ClassCoh, CohPrescale, on ? CohLimit : 0);
        for (int round = 0; round < rounds; round++) coh_round(env, on);
      end
      if (coh_urgent[1] == 0) error($sformatf("%s: no coherent read turned urgent", name));
      if (coh_urgent[0] != 0) begin
        error($sformatf("%s: %0d coherent reads urgent with the timer off", name, coh_urgent[0]));
      end
    end
  endtask
endclass
