// Coherent partial write merging into a waiting AXI write

class coh_merge_edge_test extends pick_race_base;
  localparam int CohSource = int'(SourceCoh);
  int write_delays[6] = '{0, 1, 3, 6, 12, 20};
  int coherent_offsets = 9;
  int busy_cycles = 40;
  int coherent_merges;
  int watchdog = 3000;

  function new();
    name   = "coh_merge_edge";
    budget = 300000;
  endfunction

  // A long bank busy time keeps the AXI write from the select stage
  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) env.backend[subch].busy_cycles = busy_cycles;
  endfunction

  task one_case(lmf_env env, int write_delay, int coherent_offset, bit coherent_read);
    string what = $sformatf("%s delay %0d offset %0d", name, write_delay, coherent_offset);
    int bank = $urandom_range(NumBanks - 1);
    longint unsigned line = gen.line_in_bank(0, bank);
    longint unsigned blocker = gen.line_in_bank(0, bank);
    axi_burst partial = gen.line_write(line, 0);
    line_data_t coherent_data = gen.random_data();
    line_mask_t coherent_mask = {$urandom, $urandom} | line_mask_t'(1);
    line_data_t data[int];
    line_mask_t mask[int];
    longint unsigned start = env.cycle();
    int coherent_index;
    int probe_index;
    line_data_t seen;
    bit [1:0] resp;
    bit ok;

    // Busy the bank with a read of another row, then write the line
    send_probe(env, 2, blocker);
    env.wait_cycles(8);
    fork
      send_write(env, 0, partial, write_delay);
      begin
        env.wait_cycles(coherent_offset);
        env.home.write_partial(line_addr_t'(line), coherent_data, coherent_mask);
        env.wait_cycles(1);
        if (coherent_read) env.home.read(line_addr_t'(line));
        else send_probe(env, 1, line);
      end
    join
    wait_coherent(env, what);
    settle_case(env, what, watchdog);
    check_merges(start, what);

    // The blocker read sees the reset contents
    collect_probe(env, 2, what, seen, ok);
    if (ok) compare_line({what, " blocker"}, blocker, seen, env_line(blocker));

    // The line holds the bytes of both writes in admission order
    data[0] = partial.wdata[0];
    mask[0] = partial.wstrb[0];
    data[CohSource] = coherent_data;
    mask[CohSource] = coherent_mask;
    coherent_index = monitor.find_admit(line, 1, CohSource, start);
    if (coherent_index >= 0) begin
      check_target_data(coherent_index, monitor.last_w_cycle[0], what);
      if (monitor.admits[coherent_index].merged) coherent_merges++;
    end else begin
      error($sformatf("%s: coherent write never admitted", what));
    end
    if (!coherent_read) begin
      probe_index = monitor.find_admit(line, 0, 1, start);
      collect_probe(env, 1, what, seen, ok);
      if (ok && probe_index >= 0) begin
        compare_line({what, " read"}, line, seen, expected_line(line, start, data, mask, probe_index
                     ));
      end
    end
    probe_line(env, monitor, 2, line, seen, resp);
    compare_line({what, " read-back"}, line, seen, expected_line(line, start, data, mask));
    if (resp != RespOkay) error($sformatf("%s: probe read RRESP %0d", what, resp));
  endtask

  task wait_coherent(lmf_env env, string what);
    longint unsigned begin_wait = env.cycle();
    while (!env.home.quiet() && env.cycle() - begin_wait < watchdog) @(posedge env.sys.clk);
    if (!env.home.quiet()) error($sformatf("%s: coherent requests still outstanding", what));
  endtask

  virtual task body(lmf_env env);
    if (!csr.coh_built) begin
      error($sformatf("%s needs the coherent port, which this build leaves out", name));
      return;
    end
    foreach (write_delays[i]) begin
      for (int offset = 0; offset < coherent_offsets; offset++) begin
        one_case(env, write_delays[i], offset, offset % 2);
      end
      $display("[%0d] %s: write delay %0d done, %0d coherent merges", env.cycle(), name,
               write_delays[i], coherent_merges);
    end
    print_checks();
    $display("%s: %0d coherent writes merged into an AXI write", name, coherent_merges);
    if (coherent_merges == 0) error($sformatf("%s: no coherent write merged", name));
  endtask
endclass
