// One slow line among the reads of one port

class rob_slow_line_test extends lmf_test;
  localparam int RingSlots = 64;
  int slow_latency = 5000;
  int others = 200;

  function new();
    name   = "rob_slow_line";
    budget = 40000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].check_data = 1;
  endfunction

  // A single-line read of port 0 that avoids the slow line's bank
  function axi_burst read_elsewhere(read_gen gen, int bank, int id);
    axi_burst b;
    int subch;
    dram_addr_t dram;
    bit beyond;
    do begin
      b = gen.single_line(gen.random_line());
      locate(gen, b, subch, dram, beyond);
    end while (int'(bank_of(dram)) == bank);
    b.id = AxiIdWidth'(id);
    b.delay = 0;
    return b;
  endfunction

  function void locate(read_gen gen, axi_burst b, output int subch, output dram_addr_t dram,
                           output bit beyond);
    gen.line_ref.decode(line_addr_t'(b.addr >> LineOffsetWidth), subch, dram, beyond);
  endfunction

  function bit still_waiting(axi_master master, axi_burst b);
    int id = int'(b.id);
    return master.reads.exists(id) && master.reads[id].size() > 0 && master.reads[id][0] == b;
  endfunction

  virtual task run(lmf_env env);
    read_gen gen = new(env.line_ref);
    axi_master master = env.master[0];
    axi_burst slow;
    int slow_id;
    int subch;
    int bank;
    int id;
    dram_addr_t dram;
    bit beyond;
    longint unsigned done_before;
    longint unsigned done_during;
    longint unsigned start;

    // Slow line on a random bank
    slow_id = $urandom_range(255);
    slow = gen.single_line(gen.random_line());
    slow.id = AxiIdWidth'(slow_id);
    slow.delay = 0;
    locate(gen, slow, subch, dram, beyond);
    bank = int'(bank_of(dram));
    env.backend[subch].slow_key = dram_key(subch, dram);
    env.backend[subch].slow_latency = slow_latency;
    $display("[%0d] %s: ID %0h reads line %0h, subch %0d bank %0d, returned after %0d cycles",
             env.cycle(), name, slow_id, slow.addr >> LineOffsetWidth, subch, bank, slow_latency);
    master.read(slow);

    // Wait for its AR handshake
    start = env.cycle();
    while (slow.accept_cycle == 0 && env.cycle() - start < 1000) @(posedge env.sys.clk);
    if (slow.accept_cycle == 0) error($sformatf("%s: slow read not accepted", name));
    done_before = master.reads_done;

    // Other IDs on other banks, with later reads of the slow ID among them
    master.read(read_elsewhere(gen, bank, slow_id));
    for (int i = 0; i < others; i++) begin
      do id = $urandom_range(255); while (id == slow_id);
      master.read(read_elsewhere(gen, bank, id));
      if (i == others / 2) master.read(read_elsewhere(gen, bank, slow_id));
    end
    $display("[%0d] %s: %0d reads of other IDs queued behind it", env.cycle(), name, others);

    // Count the bursts answered while the slow line is outstanding
    start = env.cycle();
    while (still_waiting(master, slow) && env.cycle() - start < slow_latency + 4000) begin
      env.wait_cycles(1);
      if ((env.cycle() - start) % 500 == 0) begin
        $display("[%0d] %s: %0d bursts answered, slow line outstanding", env.cycle(), name,
                 master.reads_done - done_before);
      end
    end
    if (still_waiting(master, slow)) begin
      error($sformatf("%s: slow read not answered in %0d cycles", name, env.cycle() - start));
      done_during = master.reads_done - done_before;
    end else begin
      done_during = master.reads_done - done_before - 1;
    end
    $display("[%0d] %s: %0d bursts answered while the slow line was outstanding, expected above %0d",
             env.cycle(), name, done_during, RingSlots);
    if (done_during <= RingSlots) begin
      error($sformatf(
            "%s: only %0d bursts answered behind the slow line, expected more than %0d",
            name,
            done_during,
            RingSlots
            ));
    end

    env.backend[subch].slow_key = '1;
    env.wait_quiet(20000, name);
  endtask
endclass
