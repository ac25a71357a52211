// Two ports sharing one full bank

class bank_share_test extends wr_test_base;
  localparam int Weight0 = 3;
  localparam int Weight1 = 1;
  int turn_admissions = 600;
  int share_admissions = 2000;
  int share_warmup = 200;
  real target = 0.75;
  real tolerance = 0.03;
  int stream_depth = 8;
  int subch;
  int bank;
  int row;
  bit feeding;
  bit third_port;
  bank_turn_check turns;

  function new();
    name   = "bank_share";
    budget = 80000;
  endfunction

  // Nothing is written, so the masters check read data against the reset pattern
  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].check_data = 1;
      env.master[port].rready_percent = 100;
    end
    foreach (env.backend[port]) begin
      env.backend[port].credit_delay_min = 1;
      env.backend[port].credit_delay_max = 2;
      env.backend[port].latency_min = 10;
      env.backend[port].latency_max = 40;
    end
  endfunction

  function axi_burst stream_read(longint unsigned line);
    axi_burst b = gen.single_line(line);
    b.id = AxiIdWidth'($urandom_range(15));
    b.qos = 4'd0;
    b.delay = 0;
    return b;
  endfunction

  // Keep reads of the one bank queued at ports 0 and 1, and with third_port
  // reads of the subchannel's other banks at port 2
  task feed(lmf_env env);
    while (feeding) begin
      for (int port = 0; port < 2; port++) begin
        while (env.master[port].ar_queued < stream_depth) begin
          env.master[port].read(stream_read(gen.line_in_bank(subch, bank, row)));
        end
      end
      while (third_port && env.master[2].ar_queued < stream_depth) begin
        int other;
        do other = $urandom_range(NumBanks - 1); while (other == bank);
        env.master[2].read(stream_read(gen.line_in_bank(subch, other)));
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Write one protected register under quiesce
  task write_quiesced(lmf_env env, int offset, bit [31:0] value, string what);
    bit reached;
    quiesce_and_idle(env, csr, 2000, name, reached);
    if (reached) begin
      csr.write(env, offset, value);
      csr.check(env, offset, what);
    end
    csr.write(env, CsrCtrl, 32'h0);
  endtask

  // Stream until the bank has taken a number of places since the count began
  task stream(lmf_env env, int admissions, string phase);
    longint unsigned start = env.cycle();
    longint unsigned next_report = 500;
    feeding = 1;
    fork
      feed(env);
    join_none
    while (turns.admitted[0] + turns.admitted[1] < admissions &&
           env.cycle() - start < longint'(budget) / 2) begin
      env.wait_cycles(20);
      if (turns.admitted[0] + turns.admitted[1] >= next_report) begin
        $display("[%0d] %s%s: %0d of %0d places, %0d to port 0 and %0d to port 1", env.cycle(),
                 name, phase, turns.admitted[0] + turns.admitted[1], admissions, turns.admitted[0],
                 turns.admitted[1]);
        next_report += 500;
      end
    end
    feeding = 0;
    if (turns.admitted[0] + turns.admitted[1] < admissions) begin
      error($sformatf(
            "%s%s: only %0d places taken in %0d cycles",
            name,
            phase,
            turns.admitted[0] + turns.admitted[1],
            env.cycle() - start
            ));
    end
  endtask

  // Equal weights, port 2 taking admission slots for other banks: every
  // turn at the last place is judged
  task turn_phase(lmf_env env);
    string phase = " equal weights";
    third_port = 1;
    turns.judge_turns = 1;
    turns.start_count();
    stream(env, turn_admissions, phase);
    drain(env, 10000, {name, phase});
    turns.report(phase);
    if (turns.turns_judged == 0) error($sformatf("%s%s: no turn judged", name, phase));
    if (turns.slots_judged == 0) error($sformatf("%s%s: no free place judged", name, phase));
  endtask

  // Weights 3:1 with port 2 idle: the share decides before the turn, and the
  // share account is not visible, so only the shares and the unused places
  // are judged
  task share_phase(lmf_env env);
    string phase = " weights 3:1";
    longint unsigned warm[2];
    longint unsigned lines[2];
    real share;
    third_port = 0;
    write_quiesced(env, 12'h150, {8'd0, 8'd1, 8'(Weight1), 8'(Weight0)}, "after the weights");
    $display("[%0d] %s: weights %0d, %0d and 1", env.cycle(), name, Weight0, Weight1);
    turns.judge_turns = 0;
    turns.start_count();
    stream(env, share_warmup, phase);
    warm[0] = turns.admitted[0];
    warm[1] = turns.admitted[1];
    stream(env, share_warmup + share_admissions, phase);
    lines[0] = turns.admitted[0] - warm[0];
    lines[1] = turns.admitted[1] - warm[1];
    drain(env, 10000, {name, phase});
    turns.report(phase);
    share = real'(lines[0]) / real'(lines[0] + lines[1]);
    $display(
        "%s%s: after %0d places of warmup, port 0 took %0d and port 1 %0d while both streamed, share %0.3f, target %0.2f within %0.2f",
        name, phase, share_warmup, lines[0], lines[1], share, target, tolerance);
    if (share < target - tolerance || share > target + tolerance) begin
      error($sformatf(
            "%s%s: port 0 share %0.3f outside %0.2f to %0.2f",
            name,
            phase,
            share,
            target - tolerance,
            target + tolerance
            ));
    end
    if (turns.slots_judged == 0) error($sformatf("%s%s: no free place judged", name, phase));
  endtask

  virtual task body(lmf_env env);
    subch = $urandom_range(NumSubch - 1);
    bank  = $urandom_range(NumBanks - 1);
    row   = $urandom_range((1 << RowWidth) - 1);
    $display("[%0d] %s: ports 0 and 1 read row %0h of subch %0d bank %0d", env.cycle(), name, row,
             subch, bank);

    // Reserve ROB lines for ports 0 and 1 so that the ROB line rule never
    // refuses their heads; weights stay equal and token buckets off
    write_quiesced(env, 12'h148, 32'h00041010, "after the ROB reserves");
    turns = new(env, name, subch, bank, 3'b011);
    turns.load(csr);
    turns.judge_slots = 1;
    turns.run();

    turn_phase(env);
    if (env.cfg.qos_en) share_phase(env);
    else $display("%s: weights act only with QoS, which the min build leaves out", name);
    turns.stop();
  endtask
endclass
