// IDLE held low while W data is missing

class quiesce_wait_data_test extends wr_test_base;
  int rounds = 8;
  int idle_limit = 1000;

  function new();
    name   = "quiesce_wait_data";
    budget = 40000;
  endfunction

  // A write on a fresh line, one line or four beats, its last beat held
  function wr_gated_driver held_write(lmf_env env, int port, int form);
    axi_burst b;
    wr_gated_driver driver;
    b = gen.single_line(gen.random_line() & ~64'h3);
    b.delay = 0;
    if (form == 1) begin
      b.len = 3;
      if ($urandom_range(1) == 1) b.size = LineOffsetWidth - 2;
    end
    gen.fill(b, $urandom_range(1));
    driver = new(env, monitor, port, b, null);
    driver.held = 1;
    driver.hold_beat = b.len;
    return driver;
  endfunction

  // Forms: 0 no beat sent, 1 every beat but the last, 2 a complete write
  // ahead of one without data, 3 one write without data on each of two ports
  task one_round(lmf_env env, int round);
    string what = $sformatf("%s round %0d", name, round);
    int form = round % 4;
    int hold = $urandom_range(800, 200);
    int port = $urandom_range(NumAxiPorts - 1);
    wr_gated_driver drivers[$];
    longint unsigned writes_before[NumAxiPorts];
    longint unsigned start = env.cycle();
    longint unsigned quiesce_at;
    longint unsigned first_idle = 0;
    longint unsigned last_beat = 0;
    int low_polls = 0;
    bit idle;
    bit [1:0] mode;

    foreach (writes_before[p]) writes_before[p] = env.master[p].writes_done;
    case (form)
      2: begin
        wr_gated_driver complete = held_write(env, port, 0);
        complete.held = 0;
        drivers.push_back(complete);
        drivers.push_back(held_write(env, port, 0));
      end
      3: begin
        drivers.push_back(held_write(env, port, 0));
        drivers.push_back(held_write(env, (port + 1) % NumAxiPorts, 0));
      end
      default: drivers.push_back(held_write(env, port, form));
    endcase
    foreach (drivers[i]) start_gated(drivers[i]);

    // Wait for the AWs and the beats not held, then set QUIESCE
    while (env.cycle() - start < 500) begin
      bit sent = 1;
      foreach (drivers[i]) begin
        if (drivers[i].write.accept_cycle == 0) sent = 0;
        if (!drivers[i].held && !drivers[i].done) sent = 0;
      end
      if (sent) break;
      @(posedge env.sys.clk);
    end
    env.wait_cycles(20);
    csr.write(env, CsrCtrl, 32'h1);
    quiesce_at = env.cycle();
    $display("[%0d] %s: form %0d, QUIESCE set, W data released %0d cycles later", env.cycle(),
             what, form, hold);

    // Release the held beats, those of the first of two ports half-way
    fork
      begin
        int released = 0;
        foreach (drivers[i]) begin
          if (!drivers[i].held) continue;
          env.wait_cycles((form == 3 && released == 0) ? hold / 2 : hold - released * (hold / 2));
          drivers[i].held = 0;
          released++;
        end
      end
    join_none

    // Poll IDLE back to back until it rises
    forever begin
      bit missing = 0;
      foreach (drivers[i]) if (!drivers[i].done) missing = 1;
      csr.read_status(env, idle, mode);
      if (idle) begin
        first_idle = env.cycle();
        break;
      end
      if (missing) low_polls++;
      if (env.cycle() - quiesce_at > hold + idle_limit) break;
    end

    // Check that IDLE rose only with every beat in and every write answered
    foreach (drivers[i]) begin
      if (!drivers[i].done) begin
        error($sformatf(
              "%s: IDLE high at %0d with port %0d W data still held",
              what,
              first_idle,
              drivers[i].port
              ));
      end
    end
    foreach (drivers[i]) begin
      longint unsigned beat = monitor.last_w_cycle[drivers[i].port];
      if (beat > last_beat) last_beat = beat;
    end
    if (first_idle == 0) begin
      error($sformatf(
            "%s: IDLE still low %0d cycles after the last W beat at %0d",
            what,
            env.cycle() - last_beat,
            last_beat
            ));
    end else begin
      $display(
          "[%0d] %s: IDLE low in %0d polls while data was missing, high %0d cycles after the last W beat",
          env.cycle(), what, low_polls, first_idle - last_beat);
      if (low_polls == 0) error($sformatf("%s: IDLE never polled while data was missing", what));
      foreach (writes_before[p]) begin
        int expected = 0;
        foreach (drivers[i]) if (drivers[i].port == p) expected++;
        if (env.master[p].writes_done - writes_before[p] != expected) begin
          error($sformatf("%s: IDLE high with port %0d writes unanswered", what, p));
        end
      end
    end
    csr.write(env, CsrCtrl, 32'h0);
    drain(env, 5000, what);

    // Read back every line written
    foreach (drivers[i]) begin
      axi_burst b = drivers[i].write;
      for (int beat = 0; beat <= b.len; beat++) begin
        longint unsigned line = b.beat_line(beat);
        line_data_t expected = env.line_ref.initial_data(line_addr_t'(line));
        line_data_t seen;
        bit [1:0] resp;
        if (!b.run_starts(beat)) continue;
        for (int k = beat; k <= b.len && b.beat_line(k) == line; k++) begin
          expected = overlay(expected, b.wdata[k], b.wstrb[k]);
        end
        probe_line(env, monitor, $urandom_range(NumAxiPorts - 1), line, seen, resp);
        compare_line($sformatf("%s line %0h", what, line), line, seen, expected);
      end
    end
  endtask

  virtual task body(lmf_env env);
    for (int round = 0; round < rounds; round++) begin
      one_round(env, round);
      env.wait_cycles($urandom_range(40, 10));
    end
  endtask
endclass
