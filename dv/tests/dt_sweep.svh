// Dynamic-threshold sweep of the best-effort class

class dt_sweep_test extends wr_test_base;
  localparam int ReserveBe = 2;
  localparam int ExponentMin = -3;
  localparam int ExponentMax = 3;
  int load_cycles = 500;
  int measure_cycles = 2000;
  bit feeding;
  bit tracking;
  bit measuring;
  int reserve[NumClasses];

  // Class of every pool entry, from the event ports
  int entry_class[NumSubch][PoolEntries];
  int occupancy[NumSubch][NumClasses];
  int peak[NumSubch];
  int model_peak[NumSubch];
  int register_peak[NumSubch];
  longint unsigned occupancy_sum[NumSubch];
  longint unsigned samples;
  int below_bound;

  function new();
    name   = "dt_sweep";
    budget = 80000;
  endfunction

  // Picks are held to about 0.4 per cycle by slow credit returns, so the
  // pool fills up to the class limit. A short read latency keeps the ROB
  // limits from binding first.
  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].check_data = 1;
      env.master[port].rready_percent = 100;
    end
    foreach (env.backend[subch]) begin
      env.backend[subch].credit_delay_min = 30;
      env.backend[subch].credit_delay_max = 50;
      env.backend[subch].latency_min = 4;
      env.backend[subch].latency_max = 10;
    end
    $display("dt_sweep: credit delay 30 to 50, read latency 4 to 10");
  endfunction

  // Occupancy at which the class rule first refuses a request of class cls,
  // with every other class empty
  function int refusal_occupancy(int cls, int exponent);
    int shared = PoolEntries;
    foreach (reserve[c]) shared -= reserve[c];
    for (int occ = 0; occ <= PoolEntries; occ++) begin
      int over = (occ > reserve[cls]) ? occ - reserve[cls] : 0;
      int free_shared = shared - over;
      bit admit;
      if (occ < reserve[cls]) admit = 1;
      else if (exponent >= 0) admit = over < free_shared * (1 << exponent);
      else admit = over * (1 << -exponent) < free_shared;
      if (!admit) return occ;
    end
    return PoolEntries;
  endfunction

  // Follow the class occupancy from the admit and pick events. Both trail
  // their step by one cycle, so the count is exact one cycle late.
  task track(lmf_env env);
    forever begin
      @(negedge env.sys.clk);
      if (!tracking || !env.sys.rst_n) continue;
      foreach (entry_class[subch]) begin
        admit_evt_t admit = env.events.admit_evt[subch];
        pick_evt_t  pick = env.events.pick_evt[subch];
        int         cls;
        if (pick.valid === 1'b1 && entry_class[subch][pick.entry] >= 0) begin
          occupancy[subch][entry_class[subch][pick.entry]]--;
          entry_class[subch][pick.entry] = -1;
        end
        if (admit.valid === 1'b1 && !admit.merged) begin
          if (entry_class[subch][admit.entry] >= 0) begin
            error($sformatf("%s: subch %0d entry %0d admitted while held", name, subch, admit.entry
                  ));
          end
          cls = int'(admit.cls);
          entry_class[subch][admit.entry] = cls;
          occupancy[subch][cls]++;
        end
        if (occupancy[subch][ClassBe] > peak[subch]) peak[subch] = occupancy[subch][ClassBe];
        if (lmf_model_occupancy(subch, ClassBe) > model_peak[subch])
          model_peak[subch] = lmf_model_occupancy(subch, ClassBe);
        if (measuring) occupancy_sum[subch] += longint'(occupancy[subch][ClassBe]);
      end
      if (measuring) samples++;
    end
  endtask

  // Best-effort single-line reads on every port, on random lines
  task feed(lmf_env env);
    while (feeding) begin
      foreach (env.master[port]) begin
        while (env.master[port].ar_queued < 16) begin
          axi_burst b = gen.single_line(gen.random_line());
          b.id = AxiIdWidth'($urandom_range(255));
          b.qos = 4'd0;
          b.delay = 0;
          env.master[port].read(b);
        end
      end
      env.wait_cycles(2);
    end
  endtask

  // Quiesce and program the best-effort exponent (and the reserves once)
  task program_alpha(lmf_env env, int exponent, bit reserves);
    bit reached;
    bit [31:0] alpha = 32'h00000100;
    quiesce_and_idle(env, csr, 2000, $sformatf("%s k=%0d", name, exponent), reached);
    if (!reached) return;
    if (reserves) begin
      csr.write(
          env, 12'h140, {
          8'(reserve[ClassWr]), 8'(reserve[ClassBe]), 8'(reserve[ClassRt]), 8'(reserve[ClassCoh])});
    end
    alpha[8*int'(ClassBe)+:3] = 3'(exponent);
    csr.write(env, 12'h144, alpha);
    csr.check(env, 12'h144, "after programming the exponent");
    csr.write(env, CsrCtrl, 32'h0);
  endtask

  // Read OCC0 and OCC1 for a number of cycles and keep the peak of BE
  task poll_registers(lmf_env env, int cycles);
    longint unsigned stop = env.cycle() + longint'(cycles);
    bit [31:0] data;
    while (env.cycle() < stop) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        int be;
        csr.read(env, 12'h018 + 4 * subch, data);
        be = int'((data >> 16) & 32'h7f);
        if (be > register_peak[subch]) register_peak[subch] = be;
      end
    end
  endtask

  virtual task body(lmf_env env);
    int bound;
    int failures = 0;
    admit_regs_t defaults = admit_regs_default(env.cfg);
    foreach (reserve[cls]) reserve[cls] = int'(defaults.reserve[cls]);
    reserve[ClassBe] = ReserveBe;
    foreach (entry_class[subch, entry]) entry_class[subch][entry] = -1;
    $display(
        "%s: reserves C %0d RT %0d BE %0d W %0d, shared part %0d", name, reserve[ClassCoh],
        reserve[ClassRt], reserve[ClassBe], reserve[ClassWr],
        PoolEntries - reserve[ClassCoh] - reserve[ClassRt] - reserve[ClassBe] - reserve[ClassWr]);
    fork
      track(env);
    join_none

    for (int exponent = ExponentMin; exponent <= ExponentMax; exponent++) begin
      program_alpha(env, exponent, exponent == ExponentMin);
      bound = refusal_occupancy(ClassBe, exponent);
      foreach (peak[subch]) begin
        peak[subch] = 0;
        model_peak[subch] = 0;
        register_peak[subch] = 0;
        occupancy_sum[subch] = 0;
      end
      samples  = 0;

      // Load the class, then measure
      tracking = 1;
      feeding  = 1;
      fork
        feed(env);
      join_none
      poll_registers(env, load_cycles);
      measuring = 1;
      poll_registers(env, measure_cycles);
      measuring = 0;
      feeding   = 0;
      drain(env, 20000, $sformatf("%s k=%0d", name, exponent));
      foreach (occupancy[subch, cls]) begin
        if (occupancy[subch][cls] != 0) begin
          error($sformatf(
                "%s: subch %0d class %0d still counts %0d entries after the drain",
                name,
                subch,
                cls,
                occupancy[subch][cls]
                ));
        end
      end

      // Measured figures next to the rule
      foreach (peak[subch]) begin
        $display(
            "%s: alpha 2^%0d subch %0d: BE peak %0d (registers %0d, model %0d), mean %0.1f; rule refuses at %0d",
            name, exponent, subch, peak[subch], register_peak[subch], model_peak[subch],
            samples == 0 ? 0.0 : real'(occupancy_sum[subch]) / real'(samples), bound);
        if (peak[subch] > bound || register_peak[subch] > bound) begin
          error($sformatf(
                "%s: alpha 2^%0d subch %0d: BE occupancy reached %0d (registers %0d), above %0d",
                name,
                exponent,
                subch,
                peak[subch],
                register_peak[subch],
                bound
                ));
        end
        if (peak[subch] <= reserve[ClassBe]) begin
          error($sformatf(
                "%s: alpha 2^%0d subch %0d: BE occupancy never passed its reserve",
                name,
                exponent,
                subch
                ));
        end
        if (peak[subch] < bound) begin
          cover_hit("dt_sweep_peak_below_rule");
          below_bound++;
        end
      end
    end
    tracking = 0;
  endtask
endclass
