// Same-ID reads that wait across the ROB halves

class rob_limits_test extends lmf_test;
  int rounds   = 3;
  int younger  = 70;
  int blockers = 24;

  function new();
    name   = "rob_limits";
    budget = 150000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].check_data = 1;
  endfunction

  function axi_burst read_to_bank(read_gen gen, int subch, dram_addr_t bank, int id);
    dram_addr_t dram;
    axi_burst   b;
    dram = dram_addr_t'({$urandom, $urandom});
    dram.rank = bank.rank;
    dram.bank_group = bank.bank_group;
    dram.bank = bank.bank;
    b = gen.single_line(longint'(gen.line_ref.encode(subch, dram)));
    b.id = AxiIdWidth'(id);
    b.delay = 0;
    return b;
  endfunction

  function axi_burst read_avoiding(read_gen gen, int subch, dram_addr_t bank, int id);
    axi_burst   b;
    dram_addr_t dram;
    do begin
      dram = dram_addr_t'({$urandom, $urandom});
      dram.row = row_t'($urandom);
    end while (bank_of(
        dram
    ) == bank_of(
        bank
    ));
    b = gen.single_line(longint'(gen.line_ref.encode(subch, dram)));
    b.id = AxiIdWidth'(id);
    b.delay = 0;
    return b;
  endfunction

  // Port 2 fills one bank in each subchannel up to the bank cap while the
  // banks are slow. Port 0 then reads one line of the capped bank in subch 1
  // and many lines of subch 0 with one ID, and port 1 the reverse, so that
  // each port's younger lines fill its share of one ROB half while its older
  // line waits for the other half.
  virtual task run(lmf_env env);
    read_gen gen = new(env.line_ref);
    dram_addr_t capped[NumSubch];
    longint unsigned younger_admitted[2];
    longint unsigned older_base[2];
    bit older_seen[2];
    int id;

    for (int round = 0; round < rounds; round++) begin
      foreach (env.backend[subch]) env.backend[subch].busy_cycles = 120;
      foreach (capped[subch]) capped[subch] = dram_addr_t'({$urandom, $urandom});

      // Cap one bank per subchannel from port 2
      for (int i = 0; i < blockers; i++) begin
        foreach (capped[subch]) env.master[2].read(read_to_bank(gen, subch, capped[subch], 1));
      end
      env.wait_cycles(200);

      // Older line on the capped bank of the other subchannel, then younger lines
      id = $urandom_range(255);
      for (int port = 0; port < 2; port++) begin
        older_base[port] = env.rob_admits[port][1-port];
        older_seen[port] = 0;
        env.master[port].read(read_to_bank(gen, 1 - port, capped[1-port], id));
        for (int i = 0; i < younger; i++) begin
          env.master[port].read(read_avoiding(gen, port, capped[port], id));
        end
      end
      $display("[%0d] rob_limits: round %0d, ID %0h, %0d younger lines per port", env.cycle(),
               round, id, younger);

      // Note how far the younger lines got before each older line was admitted
      while (!(older_seen[0] && older_seen[1]) && !env.quiet()) begin
        env.wait_cycles(1);
        for (int port = 0; port < 2; port++) begin
          if (!older_seen[port] && env.rob_admits[port][1-port] != older_base[port]) begin
            older_seen[port] = 1;
            younger_admitted[port] = env.rob_admits[port][port];
            $display("[%0d] rob_limits: port %0d older line admitted, %0d lines held in half %0d",
                     env.cycle(), port,
                     env.rob_admits[port][port] - env.master[port].runs_done[port], port);
          end
        end
      end
      env.wait_cycles(500);
      foreach (env.backend[subch]) env.backend[subch].busy_cycles = 4;
      env.wait_quiet(40000, $sformatf("rob_limits round %0d", round));
    end
  endtask
endclass
