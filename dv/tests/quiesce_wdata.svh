// Quiesce while write data is still arriving

class quiesce_wdata_test extends wr_test_base;
  int rounds = 3;

  function new();
    name   = "quiesce_wdata";
    budget = 60000;
  endfunction

  // Writes on ports 0 and 1 are accepted with their W data held back, then
  // QUIESCE is set. IDLE must stay low while data is missing, the W beats
  // must still be taken, and IDLE must rise once the writes are answered.
  // Port 2 takes no AW, and its ARs only while ports 0 and 1 owe W data.
  task one_round(lmf_env env, int round);
    int stall = 300 + 100 * round;
    axi_burst held[$];
    longint unsigned ar_before;
    longint unsigned breaches_before;
    longint unsigned b_before[2];
    longint unsigned start;
    int waited;
    bit idle;
    bit [1:0] mode;

    for (int port = 0; port < 2; port++) begin
      axi_burst b = gen.single_line(gen.random_line() & ~64'h3f);
      b.len   = 3;
      b.write = 1;
      gen.fill(b, $urandom_range(1));
      b_before[port] = env.master[port].writes_done;
      send_write_nb(env, port, b, stall, 1 + port);
      held.push_back(b);
    end
    env.wait_cycles(10);
    ar_before = env.ar_under_quiesce[2];
    breaches_before = env.quiesce_breaches();
    csr.write(env, CsrCtrl, 32'h1);
    if (!env.quiesce) error($sformatf("%s: the bench did not see QUIESCE set", name));
    start = env.cycle();

    // New AWs wait at the port while QUIESCE is set
    for (int i = 0; i < 4; i++) begin
      env.master[2].read(gen.random_read());
      env.master[2].write(gen.random_write());
    end

    // IDLE stays low while the held data is missing
    while (env.cycle() - start < stall - 40) begin
      csr.read_status(env, idle, mode);
      if (idle) begin
        error($sformatf(
              "%s: round %0d, IDLE high %0d cycles into QUIESCE with W data missing",
              name,
              round,
              env.cycle() - start
              ));
        break;
      end
      env.wait_cycles(20);
    end

    // The held beats are taken and answered, then IDLE rises
    for (int port = 0; port < 2; port++)
      wait_writes_done(env, port, b_before[port] + 1, 2000, name);
    csr.wait_idle(env, 3000, name, waited);
    if (waited >= 0) begin
      $display("[%0d] %s: round %0d, IDLE %0d cycles after QUIESCE, W held %0d cycles",
               env.cycle(), name, round, env.cycle() - start, stall);
    end
    if (env.quiesce_breaches() != breaches_before) begin
      error($sformatf(
            "%s: round %0d, %0d AW, or AR while no port owed W data, taken under QUIESCE",
            name,
            round,
            env.quiesce_breaches() - breaches_before
            ));
    end
    $display("[%0d] %s: round %0d, %0d AR taken on port 2 while W data was owed", env.cycle(), name,
             round, env.ar_under_quiesce[2] - ar_before);
    csr.write(env, 12'h168, 32'h0000_1004, 4'hf, waited >= 0);
    csr.write(env, CsrCtrl, 32'h0);
    drain(env, 10000, $sformatf("%s round %0d", name, round));
  endtask

  virtual task body(lmf_env env);
    for (int round = 0; round < rounds; round++) one_round(env, round);
  endtask
endclass
