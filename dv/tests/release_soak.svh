// Long mixed random traffic

class release_soak_test extends coh_test_base;
  int phases = 8;
  bit feeding;
  int bursts_per_phase = 330;
  int fixed_percent = 3;
  int beyond_percent = 5;
  int pair_percent = 8;
  longint unsigned line_target = 20000;
  int reset_phase;
  bit coh_feeding;
  int issued[NumAxiPorts];
  longint unsigned coherent_sent;
  longint unsigned fixed_sent;
  longint unsigned pairs_sent;

  function new();
    name   = "release_soak";
    budget = 900000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) begin
      env.master[port].allow_return_errors = 1;
      env.master[port].check_data = 0;
    end
    env.home.allow_return_errors = 1;
    env.home.return_gap_percent = 20;
    foreach (env.backend[subch]) begin
      env.backend[subch].refresh_period = 1400;
      env.backend[subch].refresh_length = 120;
    end
    env.progress_interval = 5000;
  endfunction

  // Draw the port, back-end and generator settings of one phase
  function void draw_phase(lmf_env env, int phase);
    int ready_choice[4] = '{100, 90, 50, 15};
    int id_choice[4] = '{1, 3, 7, 31};
    bit stall = $urandom_range(3) == 0;
    int latency = $urandom_range(2);
    int error_percent = ($urandom_range(1) == 0) ? 0 : 2;

    foreach (env.master[port]) begin
      env.master[port].rready_percent = ready_choice[$urandom_range(3)];
      env.master[port].bready_percent = ready_choice[$urandom_range(3)];
      env.master[port].w_gap_percent  = $urandom_range(30);
    end
    foreach (env.backend[subch]) begin
      env.backend[subch].credit_delay_min = stall ? 20 : 1;
      env.backend[subch].credit_delay_max = stall ? 120 : 3;
      env.backend[subch].latency_min = (latency == 0) ? 8 : (latency == 1) ? 2 : 30;
      env.backend[subch].latency_max = (latency == 0) ? 40 : (latency == 1) ? 10 : 150;
      env.backend[subch].error_percent = error_percent;
    end
    gen.id_max = id_choice[$urandom_range(3)];
    gen.wrap_percent = $urandom_range(50, 10);
    gen.narrow_percent = $urandom_range(60, 20);
    gen.make_hot_pages($urandom_range(4, 1));
    foreach (gen.hot_pages[i]) begin
      repeat (8) begin
        if (!env.line_ref.is_beyond(line_addr_t'(gen.hot_pages[i] << 6))) break;
        gen.hot_pages[i] = gen.random_line() >> 6;
      end
    end
    gen.hot_percent = $urandom_range(80, 30);
    if (csr.coh_built) home.send_gap_percent = ($urandom_range(2) == 0) ? 20 : 0;
    $display(
        "[%0d] %s: phase %0d, R ready %0d/%0d/%0d%%, B ready %0d/%0d/%0d%%, IDs 0 to %0d, back end %s, read latency %0d to %0d, return errors %0d%%",
        env.cycle(), name, phase, env.master[0].rready_percent, env.master[1].rready_percent,
        env.master[2].rready_percent, env.master[0].bready_percent, env.master[1].bready_percent,
        env.master[2].bready_percent, gen.id_max, stall ? "stalling credits" : "at full rate",
        env.backend[0].latency_min, env.backend[0].latency_max, error_percent);
  endfunction

  // A random burst, redrawn a few times while it starts beyond capacity. A map
  // with fewer row bits puts up to half of the random lines beyond capacity,
  // and those requests take no entry.
  function axi_burst draw_burst(lmf_env env, bit write);
    axi_burst b;
    repeat (4) begin
      b = write ? gen.random_write() : gen.hot_read();
      if (!env.line_ref.is_beyond(b.beat_line(0)) || $urandom_range(99) < beyond_percent) break;
    end
    return b;
  endfunction

  // A burst of a form the block answers with SLVERR
  function axi_burst fixed_burst(bit write);
    axi_burst b = gen.random_read();
    b.burst = BurstFixed;
    b.len   = $urandom_range(3);
    if (write) begin
      b.write = 1;
      gen.fill(b, 1);
    end
    return b;
  endfunction

  // A write on one port and a read of the same line on another, in one cycle
  function void send_pair(lmf_env env);
    longint unsigned line;
    int writer = $urandom_range(NumAxiPorts - 1);
    int reader = (writer + $urandom_range(NumAxiPorts - 1, 1)) % NumAxiPorts;
    axi_burst w;
    axi_burst r;
    line = (gen.hot_pages[$urandom_range(gen.hot_pages.size() - 1)] << 6) |
        longint'($urandom_range(63));
    w = gen.line_write(line, $urandom_range(1));
    r = gen.single_line(line);
    w.delay = 0;
    r.delay = 0;
    env.master[writer].write(w);
    env.master[reader].read(r);
    issued[writer]++;
    issued[reader]++;
    pairs_sent++;
  endfunction

  // Keep a few bursts queued on every port until the phase has issued its share
  task feed_axi(lmf_env env);
    while (feeding) begin
      if ($urandom_range(99) < pair_percent) send_pair(env);
      foreach (env.master[port]) begin
        if (issued[port] >= bursts_per_phase) continue;
        if (env.master[port].ar_queued + env.master[port].aw_queued >= 6) continue;
        if ($urandom_range(99) < fixed_percent) begin
          bit write = $urandom_range(1);
          if (write) env.master[port].write(fixed_burst(1));
          else env.master[port].read(fixed_burst(0));
          fixed_sent++;
        end else if ($urandom_range(1) == 0) begin
          env.master[port].write(draw_burst(env, 1));
        end else begin
          env.master[port].read(draw_burst(env, 0));
        end
        issued[port]++;
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Keep the home node's queue topped up, so it sends on every credit
  task feed_home(lmf_env env);
    while (coh_feeding) begin
      if (home.queue.size() < 6) begin
        longint unsigned line;
        if ($urandom_range(99) < 70) begin
          line = (gen.hot_pages[$urandom_range(gen.hot_pages.size() - 1)] << 6) |
              longint'($urandom_range(63));
        end else begin
          line = gen.random_line();
        end
        random_request(line_addr_t'(line), 40);
        coherent_sent++;
      end
      @(posedge env.sys.clk);
    end
  endtask

  function bit phase_issued();
    foreach (issued[port]) if (issued[port] < bursts_per_phase) return 0;
    return 1;
  endfunction

  // Random QoS regulators and ROB caps, legal for the build
  task new_regulators(lmf_env env);
    int lines = csr.coh_built ? 48 : 64;
    bit [31:0] caps = 0;
    for (int port = 0; port < NumAxiPorts; port++) begin
      int reserve = int'(csr.field(csr.value[12'h148], 8 * port, 7));
      caps |= 32'($urandom_range(lines, reserve)) << (8 * port);
    end
    csr.write(env, 12'h154, caps);
    csr.write(env, 12'h184, ($urandom_range(3) == 0) ? {8'd0, 8'($urandom_range(255, 64)),
                                                       8'($urandom_range(255, 64)),
                                                       8'($urandom_range(255, 64))} : 32'h0);
    csr.write(env, 12'h188, {8'd0, 8'($urandom_range(32)), 8'($urandom_range(32)),
                             8'($urandom_range(32))});
    csr.write(env, 12'h18C, $urandom_range(15));
    csr.write(env, 12'h190, ($urandom_range(1) == 0) ? 32'h0 : {8'($urandom_range(60, 8)),
                                                               8'($urandom_range(60, 8)),
                                                               8'($urandom_range(60, 8)),
                                                               8'($urandom_range(60, 8))});
  endtask

  // Print the protected registers as programmed, so a failing phase can be rerun
  function void print_config(lmf_env env);
    string line = $sformatf("[%0d] %s: registers", env.cycle(), name);
    foreach (csr.regs[offset]) begin
      if (csr.regs[offset].access == AccessProt) begin
        line = {line, $sformatf(" %03h=%08h", offset, csr.value[offset])};
      end
    end
    $display("%s", line);
  endfunction

  // Quiesce in mid-traffic and reprogram every protected group
  task reprogram(lmf_env env, int phase);
    int lines = csr.coh_built ? 48 : 64;
    int waited;
    csr.write(env, CsrCtrl, 32'h1);
    csr.wait_idle(env, 60000, $sformatf("%s phase %0d", name, phase), waited);
    if (waited < 0) begin
      csr.write(env, CsrCtrl, 32'h0);
      return;
    end
    $display("[%0d] %s: IDLE %0d cycles after QUIESCE, reprogramming", env.cycle(), name, waited);

    // Raise every cap first, so that any new reserve fits under it
    csr.write(env, 12'h154, {8'd0, 8'(lines), 8'(lines), 8'(lines)});
    new_map(env, $urandom_range(1));
    new_limits(env);
    new_regulators(env);
    csr.check_config(env, "after reprogramming");
    print_config(env);
    csr.write(env, CsrCtrl, 32'h0);
  endtask

  // Reset the block in mid-traffic and carry on under the reset values
  task reset_in_traffic(lmf_env env);
    int length = $urandom_range(12, 1);
    env.wait_cycles($urandom_range(1500, 300));
    $display("[%0d] %s: reset for %0d cycles, %0d and %0d reads in the back ends", env.cycle(),
             name, length, env.backend[0].pending_returns(), env.backend[1].pending_returns());
    if (csr.coh_built && home.outstanding[0] + home.outstanding[1] > 0) begin
      cover_hit("coh_reset_in_flight");
    end
    foreach (env.backend[subch]) env.backend[subch].reset_policy = 0;
    env.reset_block(length);
    csr.reset();
    env.wait_open();
    $display("[%0d] %s: block open again", env.cycle(), name);
  endtask

  // Both builds run the soak. The min build has no home node, so its ports
  // send more bursts to reach the same line count.
  virtual task body(lmf_env env);
    home = env.home;
    if (!csr.coh_built) bursts_per_phase = 420;
    coh_body(env);
  endtask

  virtual task coh_body(lmf_env env);
    longint unsigned lines;
    reset_phase = $urandom_range(phases - 2, 1);
    $display("[%0d] %s: %0d phases of %0d bursts per port, reset in phase %0d, %s", env.cycle(),
             name, phases, bursts_per_phase, reset_phase,
             csr.coh_built ? "coherent traffic at full credit" : "min build");

    for (int phase = 0; phase < phases; phase++) begin
      draw_phase(env, phase);
      foreach (issued[port]) issued[port] = 0;
      feeding = 1;
      coh_feeding = csr.coh_built;
      fork
        feed_axi(env);
        if (csr.coh_built) feed_home(env);
      join_none
      if (phase == reset_phase) reset_in_traffic(env);
      while (!phase_issued()) env.wait_cycles(100);
      feeding = 0;
      coh_feeding = 0;
      @(posedge env.sys.clk);
      if (phase < phases - 1) reprogram(env, phase);
      $display("[%0d] %s: phase %0d issued, %0d lines admitted so far", env.cycle(), name, phase,
               env.admits[0] + env.admits[1]);
    end

    // Everything answered, every entry picked, every credit back
    if (csr.coh_built) begin
      wait_home_quiet(env, 60000, name);
    end
    drain(env, 100000, name);
    if (csr.coh_built) wait_credits(env, 1000, name);

    lines = env.admits[0] + env.admits[1];
    $display("%s: %0d line requests admitted, %0d merged, %0d forwarded, %0d coherent requests",
             name, lines, monitor.merges, monitor.forwards, coherent_sent);
    $display("%s: %0d FIXED bursts, %0d same-line pairs, %0d resets", name, fixed_sent, pairs_sent,
             env.resets);
    if (csr.coh_built) home.report(name);
    if (lines < line_target) begin
      error($sformatf("%s: only %0d line requests admitted, below %0d", name, lines, line_target));
    end
  endtask
endclass
