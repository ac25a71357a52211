// AXI writes behind coherent writes to one line

class coh_axi_merge_test extends pick_race_base;
  localparam int CohSource = int'(SourceCoh);
  localparam int CohWaitLimit = 256;
  int w_delays[5] = '{0, 1, 5, 15, 40};
  int axi_offsets[4] = '{0, 3, 6, 10};
  int watchdog = 3000;
  int chained;
  int coherent_writes;

  function new();
    name   = "coh_axi_merge";
    budget = 400000;
  endfunction

  task one_case(lmf_env env, int w_delay, int axi_offset, bit coherent_full);
    string what = $sformatf("%s W delay %0d offset %0d %s", name, w_delay, axi_offset,
                            coherent_full ? "full" : "partial");
    longint unsigned line = gen.line_in_bank(0, $urandom_range(NumBanks - 1));
    axi_burst axi_write = gen.line_write(line, $urandom_range(1));
    line_data_t coherent_data = gen.random_data();
    line_mask_t coherent_mask = coherent_full ? '1 : ({$urandom, $urandom} | line_mask_t'(1));
    line_data_t data[int];
    line_mask_t mask[int];
    longint unsigned start = env.cycle();
    int probe_index;
    line_data_t seen;
    bit [1:0] resp;
    bit ok;

    // Send the coherent write, then the AXI write and a read of the line
    if (coherent_full) env.home.write_full(line_addr_t'(line), coherent_data);
    else env.home.write_partial(line_addr_t'(line), coherent_data, coherent_mask);
    env.wait_cycles(axi_offset);
    fork
      send_write(env, 0, axi_write, w_delay);
      begin
        env.wait_cycles($urandom_range(2));
        send_probe(env, 1, line);
      end
    join
    wait_coherent(env, what);
    settle_case(env, what, watchdog);
    check_merges(start, what);
    check_coherent(start, what);

    // Check the read and the line in admission order
    data[0] = axi_write.wdata[0];
    mask[0] = axi_write.wstrb[0];
    data[CohSource] = coherent_data;
    mask[CohSource] = coherent_mask;
    probe_index = monitor.find_admit(line, 0, 1, start);
    collect_probe(env, 1, what, seen, ok);
    if (ok && probe_index >= 0)
      compare_line({what, " read"}, line, seen, expected_line(line, start, data, mask, probe_index));
    probe_line(env, monitor, 2, line, seen, resp);
    compare_line({what, " read-back"}, line, seen, expected_line(line, start, data, mask));
    if (resp != RespOkay) error($sformatf("%s: probe read RRESP %0d", what, resp));
  endtask

  // Check that no AXI write merged into a coherent write, which is marked from
  // its admission, and the coherent wait
  function void check_coherent(longint unsigned since, string what);
    foreach (monitor.admits[i]) begin
      wr_admit_t admit = monitor.admits[i];
      int target;
      longint unsigned dispatch;
      if (admit.cycle < since || !admit.write) continue;
      target = admit.merged ? holder(i, admit.target) : -1;
      if (admit.source != CohSource) begin
        if (target >= 0 && monitor.admits[target].source == CohSource)
          error($sformatf("%s: AXI write admitted at %0d merged into coherent write entry %0d",
                          what, admit.cycle, admit.target));
        else if (!admit.merged) chained++;
        continue;
      end

      // A merged coherent write leaves with its target
      coherent_writes++;
      dispatch = target >= 0 ? monitor.admits[target].pick_cycle : admit.pick_cycle;
      if (dispatch == 0)
        error($sformatf("%s: coherent write admitted at %0d never dispatched", what, admit.cycle));
      else if (dispatch > admit.cycle + CohWaitLimit)
        error($sformatf("%s: coherent write admitted at %0d dispatched at %0d, over %0d cycles",
                        what, admit.cycle, dispatch, CohWaitLimit));
    end
  endfunction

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
    foreach (w_delays[i]) begin
      foreach (axi_offsets[j]) begin
        one_case(env, w_delays[i], axi_offsets[j], 1);
        one_case(env, w_delays[i], axi_offsets[j], 0);
      end
      $display("[%0d] %s: W delay %0d done, %0d AXI writes took their own entry", env.cycle(),
               name, w_delays[i], chained);
    end
    print_checks();
    $display("%s: %0d coherent writes checked, %0d AXI writes chained", name, coherent_writes,
             chained);
    if (coherent_writes == 0) error($sformatf("%s: no coherent write admitted", name));
  endtask
endclass
