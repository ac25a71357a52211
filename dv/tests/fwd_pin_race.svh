// Forwarded read against the pick of its write

class fwd_pin_race_test extends pick_race_base;
  int read_delays = 7;
  int coherent_phases = 10;
  int coherent_reads = 12;
  int coherent_banks = 3;
  int reuse_delays[6] = '{0, 2, 5, 10, 15, 20};
  int window_cases;
  int held_cases;
  int reused_cases;

  function new();
    name   = "fwd_pin_race";
    budget = 300000;
  endfunction

  // Reuse the write's entry with a write to another line as soon as the
  // write's pick event is seen
  task reuse_entry(lmf_env env, longint unsigned line, longint unsigned start, axi_burst reuse,
                   int reuse_delay);
    int index = -1;
    while (index < 0 && env.cycle() - start < 2000) begin
      @(posedge env.sys.clk);
      index = monitor.find_admit(line, 1, 0, start);
    end
    while (index >= 0 && monitor.admits[index].pick_cycle == 0 && env.cycle() - start < 2000) begin
      @(posedge env.sys.clk);
    end
    send_write(env, 2, reuse, reuse_delay);
  endtask

  task one_case(lmf_env env, int read_delay, int phase, int reuse_delay);
    string what = $sformatf(
        "%s read %0d phase %0d reuse delay %0d", name, read_delay, phase, reuse_delay
    );
    int bank = $urandom_range(NumBanks - 1);
    longint unsigned line = gen.line_in_bank(0, bank);
    longint unsigned other = gen.line_in_bank(
        0, (bank + 1 + $urandom_range(NumBanks - 2)) % NumBanks
    );
    axi_burst first = gen.line_write(line, 1);
    axi_burst reuse = gen.line_write(other, 1);
    longint unsigned start;
    int write_index;
    int read_index;
    int reuse_index;
    line_data_t seen;
    bit [1:0] resp;
    bit ok;

    // Queue coherent reads to other banks, one row per bank
    if (phase >= 0) begin
      int rows[int];
      for (int i = 0; i < coherent_reads; i++) begin
        int coherent_bank = (bank + 1 + i % coherent_banks) % NumBanks;
        if (!rows.exists(coherent_bank)) rows[coherent_bank] = $urandom_range(1023);
        env.home.read(line_addr_t'(gen.line_in_bank(0, coherent_bank, rows[coherent_bank])));
      end
      env.wait_cycles(coherent_reads + 2 + phase);
    end

    // Send the write with its beat, the read on another port, then the reuse
    start = env.cycle();
    fork
      send_write(env, 0, first, 0);
      begin
        env.wait_cycles(read_delay);
        send_probe(env, 1, line);
      end
      reuse_entry(env, line, start, reuse, reuse_delay);
    join
    settle_case(env, what);
    check_pins(start, what);

    // Compare the read with the write it was admitted behind
    write_index = monitor.find_admit(line, 1, 0, start);
    read_index  = monitor.find_admit(line, 0, 1, start);
    reuse_index = monitor.find_admit(other, 1, 2, start);
    collect_probe(env, 1, what, seen, ok);
    if (ok && write_index >= 0 && read_index >= 0) begin
      compare_line({what, " read"}, line, seen,
                   read_index > write_index ? first.wdata[0] : env_line(line));
      check_target_data(read_index, monitor.last_w_cycle[0], what);
      if (monitor.admits[read_index].forwarded &&
          monitor.admits[read_index].cycle == monitor.admits[write_index].cycle + 2) begin
        window_cases++;
        if (monitor.admits[read_index].pick_cycle >= monitor.admits[read_index].cycle + 5)
          held_cases++;
      end
    end
    if (reuse_index >= 0 && write_index >= 0 &&
        monitor.admits[reuse_index].entry == monitor.admits[write_index].entry) begin
      reused_cases++;
    end
    probe_line(env, monitor, 2, other, seen, resp);
    compare_line({what, " reuse"}, other, seen, reuse.wdata[0]);
    if (resp != RespOkay) error($sformatf("%s: probe read RRESP %0d", what, resp));
  endtask

  virtual task body(lmf_env env);
    if (!env.cfg.fwd_en || !csr.coh_built) begin
      error($sformatf("%s needs forwarding and the coherent port, which this build leaves out", name
            ));
      return;
    end
    for (int read_delay = 0; read_delay < read_delays; read_delay++) begin
      for (int phase = -1; phase < coherent_phases; phase++) begin
        one_case(env, read_delay, phase, reuse_delays[$urandom_range(5)]);
      end
      $display("[%0d] %s: read delay %0d done, %0d forwarded in the race window, %0d of them held",
               env.cycle(), name, read_delay, window_cases, held_cases);
    end
    wait_coherent(env);
    print_checks();
    $display(
        "%s: %0d cases forwarded two cycles after the write, %0d held past their first select, %0d entries reused",
        name, window_cases, held_cases, reused_cases);
    if (window_cases == 0) error($sformatf("%s: no read was forwarded in the race window", name));
  endtask

  task wait_coherent(lmf_env env);
    longint unsigned begin_wait = env.cycle();
    while (!env.home.quiet() && env.cycle() - begin_wait < 4000) @(posedge env.sys.clk);
    if (!env.home.quiet()) error($sformatf("%s: coherent reads still outstanding", name));
  endtask
endclass
