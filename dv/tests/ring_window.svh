// Read lines of one subchannel passing a held bank of the other

class ring_window_test extends wr_test_base;
  localparam int RingSlots = 64;
  int held_reads = 40;
  int passing_reads = 20;
  int window_reads = 150;
  int hold_cycles = 3000;
  int stream_depth = 16;
  int bank;
  int rank;

  function new();
    name   = "ring_window";
    budget = 40000;
  endfunction

  // Nothing is written, so the masters check read data against the reset pattern
  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].check_data = 1;
      env.master[port].rready_percent = 100;
    end
  endfunction

  // Hold the bank's rank of subchannel 0 in all-bank refresh from the next cycle
  function void hold_rank(lmf_env env);
    be_model backend = env.backend[0];
    backend.refresh_period = 1 << 30;
    backend.refresh_length = hold_cycles;
    backend.refresh_offset[rank] = int'(env.cycle()) + 1;
    backend.refresh_offset[1-rank] = be_model::Never;
    $display("[%0d] %s: rank %0d of subch 0 in refresh for %0d cycles", env.cycle(), name, rank,
             hold_cycles);
  endfunction

  function axi_burst single(longint unsigned line, int id);
    axi_burst b = gen.single_line(line);
    b.id = AxiIdWidth'(id);
    b.qos = 4'd0;
    b.delay = 0;
    return b;
  endfunction

  function bit answered(axi_burst b);
    return b.beats_seen > b.len;
  endfunction

  // Lines of the held bank beyond a read queue's 32, then lines of subchannel 1
  task split_phase(lmf_env env);
    axi_master master = env.master[0];
    axi_burst held[$];
    axi_burst passing[$];
    longint unsigned start;
    longint unsigned worst = 0;
    int done = 0;
    int waiting = 0;

    hold_rank(env);
    start = env.cycle();
    for (int i = 0; i < held_reads; i++) begin
      held.push_back(single(gen.line_in_bank(0, bank), 1));
      master.read(held[$]);
    end
    for (int i = 0; i < passing_reads; i++) begin
      passing.push_back(single(gen.line_in_bank(1, $urandom_range(NumBanks - 1)), 2));
      master.read(passing[$]);
    end
    $display("[%0d] %s: port 0 sent %0d reads of subch 0 bank %0d, then %0d of subch 1",
             env.cycle(), name, held_reads, bank, passing_reads);

    // Every line of subchannel 1 must come back while the bank is held
    while (env.cycle() - start < longint'(hold_cycles) - 100) begin
      done = 0;
      foreach (passing[i]) done += answered(passing[i]);
      if (done == passing_reads) break;
      env.wait_cycles(4);
    end
    foreach (passing[i]) begin
      if (answered(passing[i]) && env.cycle() - passing[i].accept_cycle > worst) begin
        worst = env.cycle() - passing[i].accept_cycle;
      end
    end
    foreach (held[i]) waiting += !answered(held[i]);
    $display("[%0d] %s: %0d of %0d reads of subch 1 answered, %0d reads of the held bank waiting",
             env.cycle(), name, done, passing_reads, waiting);
    if (done < passing_reads) begin
      error($sformatf(
            "%s: %0d reads of subch 1 unanswered %0d cycles into the hold, behind %0d reads of a held bank",
            name,
            passing_reads - done,
            env.cycle() - start,
            waiting
            ));
    end
    if (waiting == 0) error($sformatf("%s: the bank was not held", name));
    drain(env, hold_cycles + 4000, {name, " split phase"});
  endtask

  // One read of ID 3 waits for the full held bank while ID 4 reads of
  // subchannel 1 stream past it through the ring
  task window_phase(lmf_env env);
    axi_master master = env.master[0];
    axi_burst blocked;
    axi_burst stream[$];
    longint unsigned start;
    int done = 0;

    hold_rank(env);
    for (int i = 0; i < 3; i++) env.master[1].read(single(gen.line_in_bank(0, bank), 5));
    env.wait_cycles(20);
    blocked = single(gen.line_in_bank(0, bank), 3);
    master.read(blocked);
    start = env.cycle();
    while (blocked.accept_cycle == 0 && env.cycle() - start < 200) @(posedge env.sys.clk);
    if (blocked.accept_cycle == 0) error($sformatf("%s: the blocked read was not accepted", name));

    for (int i = 0; i < window_reads; i++) begin
      while (master.ar_queued >= stream_depth) @(posedge env.sys.clk);
      stream.push_back(single(gen.line_in_bank(1, $urandom_range(NumBanks - 1)), 4));
      master.read(stream[$]);
    end
    while (!answered(
        stream[$]
    ) && !answered(
        blocked
    ) && env.cycle() - start < longint'(hold_cycles) - 100) begin
      env.wait_cycles(4);
    end
    foreach (stream[i]) done += answered(stream[i]);
    $display("[%0d] %s: %0d of %0d reads of ID 4 answered while the read of ID 3 waited, %0s",
             env.cycle(), name, done, window_reads, answered(blocked
             ) ? "since answered" : "still waiting");
    if (answered(blocked)) error($sformatf("%s: the bank was not held", name));
    if (done < window_reads) begin
      error($sformatf(
            "%s: %0d reads of ID 4 answered behind one waiting line, expected all %0d",
            name,
            done,
            window_reads
            ));
    end
    if (done <= RingSlots) begin
      error($sformatf(
            "%s: only %0d reads passed, not more than the ring's %0d slots", name, done, RingSlots
            ));
    end
    drain(env, hold_cycles + 4000, {name, " window phase"});
  endtask

  virtual task body(lmf_env env);
    bank = $urandom_range(NumBanks - 1);
    rank = bank >> (BankGroupWidth + BankWidth);
    split_phase(env);
    window_phase(env);
  endtask
endclass
