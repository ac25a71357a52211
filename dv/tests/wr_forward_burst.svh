// Read-back of just-written lines under continuous returns

class wr_forward_burst_test extends wr_test_base;
  int rounds = 12;
  int lines_per_round = 8;
  bit feeding;

  function new();
    name   = "wr_forward_burst";
    budget = 80000;
  endfunction

  // A fixed read latency keeps one return in every cycle once the stream runs
  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) begin
      env.backend[subch].latency_min = 24;
      env.backend[subch].latency_max = 24;
      env.backend[subch].busy_cycles = 1;
      env.backend[subch].row_miss_extra = 1;
    end
  endfunction

  // Ports 1 and 2 keep subchannel 0 busy with reads
  task feed(lmf_env env);
    while (feeding) begin
      for (int port = 1; port < NumAxiPorts; port++) begin
        if (env.master[port].ar_queued < 8) begin
          axi_burst r = gen.single_line(gen.line_in_subch(0));
          r.delay = 0;
          env.master[port].read(r);
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Port 0 writes eight full lines and reads them back as soon as B arrives
  virtual task body(lmf_env env);
    int forwarded = 0;
    if (!env.cfg.fwd_en) begin
      error($sformatf("%s needs read forwarding, which this build leaves out", name));
      return;
    end
    feeding = 1;
    fork
      feed(env);
    join_none
    env.wait_cycles(200);
    for (int round = 0; round < rounds; round++) begin
      longint unsigned lines[$];
      longint unsigned start = env.cycle();
      longint unsigned b_before = env.master[0].writes_done;
      int round_forwards = 0;
      int round_waiting = 0;
      for (int i = 0; i < lines_per_round; i++) begin
        lines.push_back(gen.line_in_subch(0));
        send_write_nb(env, 0, gen.line_write(lines[i], 1), 0);
      end
      wait_writes_done(env, 0, b_before + lines_per_round, 2000, name);
      foreach (lines[i]) begin
        axi_burst r = gen.single_line(lines[i]);
        r.delay = 0;
        env.master[0].read(r);
      end
      while (env.master[0].reads_outstanding + env.master[0].ar_queued > 0 &&
             env.cycle() - start < 5000) begin
        @(posedge env.sys.clk);
      end
      // Count forwards, and the reads that found their write still waiting
      foreach (lines[i]) begin
        int index = monitor.find_admit(lines[i], 0, 0, start);
        int write_index = monitor.find_admit(lines[i], 1, 0, start);
        if (index >= 0 && monitor.admits[index].forwarded) round_forwards++;
        if (index >= 0 && write_index >= 0 &&
            (monitor.admits[write_index].pick_cycle == 0 ||
             monitor.admits[write_index].pick_cycle > monitor.admits[index].cycle)) begin
          round_waiting++;
        end
      end
      forwarded += round_forwards;
      $display(
          "[%0d] %s: round %0d, %0d of %0d reads forwarded, %0d admitted before their write was picked, %0d returns so far",
          env.cycle(), name, round, round_forwards, lines_per_round, round_waiting,
          env.backend[0].returns_sent);
    end
    feeding = 0;
    drain(env, 20000, name);
    if (forwarded == 0) error($sformatf("%s: no read-back was forwarded", name));
  endtask
endclass
