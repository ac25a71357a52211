// Registered-pick race cases

virtual class pick_race_base extends wr_test_base;
  lmf_line_ref line_ref;
  int idle_gap = 40;
  longint unsigned pin_checks;
  longint unsigned merge_checks;

  virtual task run(lmf_env env);
    line_ref = env.line_ref;
    super.run(env);
  endtask

  // Issue a one-line probe read now and collect its data later
  function void send_probe(lmf_env env, int port, longint unsigned line);
    axi_burst b = new();
    b.id = AxiIdWidth'(wr_monitor::ProbeIdFirst + port);
    b.addr = line << LineOffsetWidth;
    b.len = 0;
    b.size = LineOffsetWidth;
    b.delay = 0;
    env.master[port].read(b);
  endfunction

  task collect_probe(lmf_env env, int port, string what, output line_data_t data, output bit ok,
                     input int limit = 4000);
    int id = wr_monitor::ProbeIdFirst + port;
    longint unsigned start = env.cycle();
    bit [1:0] resp;
    while (!(monitor.probe_data[port].exists(
        id
    ) && monitor.probe_data[port][id].size() > 0) && env.cycle() - start < limit) begin
      @(posedge env.sys.clk);
    end
    ok = monitor.probe_data[port].exists(id) && monitor.probe_data[port][id].size() > 0;
    if (!ok) begin
      error($sformatf("%s: probe read on port %0d not answered in %0d cycles", what, port, limit));
      data = 'x;
      return;
    end
    monitor.take_probe(port, id, data, resp);
    if (resp != RespOkay) error($sformatf("%s: probe read RRESP %0d", what, resp));
  endtask

  // Wait until the pool is empty and the banks are idle again
  task settle_case(lmf_env env, string what, int limit = 4000);
    drain(env, limit, what);
    env.wait_cycles(idle_gap);
  endtask

  // Admission record of the write that held an entry when admits[index] came
  function int holder(int index, int entry);
    for (int i = index - 1; i >= 0; i--) begin
      if (monitor.admits[i].subch != monitor.admits[index].subch) continue;
      if (monitor.admits[i].merged || monitor.admits[i].entry != entry) continue;
      return monitor.admits[i].write ? i : -1;
    end
    return -1;
  endfunction

  // Check that no write was picked while a forwarded read still pinned it.
  // The pin drops at the read's registered pick, and the write is picked four
  // cycles after the read's select at the earliest.
  function void check_pins(longint unsigned since, string what);
    foreach (monitor.admits[i]) begin
      wr_admit_t read = monitor.admits[i];
      int source;
      if (read.cycle < since || !read.forwarded) continue;
      source = holder(i, read.target);
      pin_checks++;
      if (source < 0) begin
        error($sformatf(
              "%s: read admitted at %0d forwarded from entry %0d, which holds no write",
              what,
              read.cycle,
              read.target
              ));
        continue;
      end
      if (read.pick_cycle == 0 || monitor.admits[source].pick_cycle == 0) continue;
      if (monitor.admits[source].pick_cycle <= read.pick_cycle) begin
        error($sformatf(
              "%s: write in entry %0d picked at %0d while the read admitted at %0d still pinned it (read picked at %0d)",
              what,
              read.target,
              monitor.admits[source].pick_cycle,
              read.cycle,
              read.pick_cycle
              ));
      end else if (monitor.admits[source].pick_cycle < read.pick_cycle + 4) begin
        error($sformatf(
              "%s: pinned write in entry %0d picked %0d cycles after its forwarded read, expected 4 or more",
              what,
              read.target,
              monitor.admits[source].pick_cycle - read.pick_cycle
              ));
      end
    end
  endfunction

  // Check that a merge target is picked no earlier than the cycle after the
  // merged data can be written, which is the edge after the merge's lookup
  function void check_merges(longint unsigned since, string what);
    foreach (monitor.admits[i]) begin
      wr_admit_t merge = monitor.admits[i];
      int target;
      if (merge.cycle < since || !merge.merged) continue;
      target = holder(i, merge.target);
      merge_checks++;
      if (target < 0) begin
        error($sformatf(
              "%s: write admitted at %0d merged into entry %0d, which holds no write",
              what,
              merge.cycle,
              merge.target
              ));
        continue;
      end
      if (monitor.admits[target].pick_cycle != 0 &&
          monitor.admits[target].pick_cycle < merge.cycle + 2) begin
        error($sformatf(
              "%s: merge target in entry %0d picked at %0d, two cycles after the merge at %0d is the earliest",
              what,
              merge.target,
              monitor.admits[target].pick_cycle,
              merge.cycle
              ));
      end
    end
  endfunction

  // Check that a forward or merge never took a target whose last W beat came
  // later than the cycle before the lookup
  function void check_target_data(int index, longint unsigned last_w, string what);
    wr_admit_t admit = monitor.admits[index];
    if (!(admit.forwarded || admit.merged)) return;
    if (last_w + 2 > admit.cycle) begin
      error($sformatf(
            "%s: %s at %0d into entry %0d, whose last W beat was taken at %0d",
            what,
            admit.merged ? "merge" : "forward",
            admit.cycle,
            admit.target,
            last_w
            ));
    end
  endfunction

  // Line after the writes admitted to it since a cycle, in admission order,
  // up to an admission index. Each source writes the line at most once per case.
  function line_data_t expected_line(longint unsigned line, longint unsigned since,
                                     line_data_t data[int], line_mask_t mask[int],
                                     int last_index = -1);
    line_data_t result = env_line(line);
    foreach (monitor.admits[i]) begin
      wr_admit_t admit = monitor.admits[i];
      if (last_index >= 0 && i >= last_index) break;
      if (admit.cycle < since || admit.line != line || !admit.write) continue;
      if (!data.exists(admit.source)) begin
        error($sformatf("line %0h: unexpected write admitted from source %0d", line, admit.source));
        continue;
      end
      result = overlay(result, data[admit.source], mask[admit.source]);
    end
    return result;
  endfunction

  function line_data_t env_line(longint unsigned line);
    return line_ref.initial_data(line_addr_t'(line));
  endfunction

  function void print_checks();
    $display("%s: %0d forwarded reads and %0d merges checked", name, pin_checks, merge_checks);
  endfunction
endclass
