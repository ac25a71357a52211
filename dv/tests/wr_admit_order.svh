// Two writes admitted in consecutive cycles, new or merged

class wr_admit_order_test extends pick_race_base;
  localparam int CohSource = int'(SourceCoh);
  localparam int TargetNone = 0;
  localparam int TargetCoh = 1;
  localparam int TargetAxi = 2;
  int busy_cycles = 60;
  int offsets = 4;
  int watchdog = 3000;

  // Movers and target writers: port 0 and the coherent port, or ports 0 and 1
  // in the min build; AXI targets come from target_port
  int mover_source[2];
  int target_port;

  lmf_env bench;

  // Writes of the case per line slot and source, in issue order
  longint unsigned lines[2];
  line_data_t case_data[2][NumSources][$];
  line_mask_t case_mask[2][NumSources][$];
  int first_index;

  int cases;
  int consecutive;
  int outcomes[string];
  string required[$];

  function new();
    name   = "wr_admit_order";
    budget = 200000;
  endfunction

  // A long bank busy time keeps the targets from the select stage
  virtual function void configure(lmf_env env);
    foreach (env.backend[subch]) env.backend[subch].busy_cycles = busy_cycles;
  endfunction

  function string source_name(int source);
    return source == CohSource ? "coherent" : $sformatf("port %0d", source);
  endfunction

  function string kind(int source);
    return source == CohSource ? "coherent" : "AXI";
  endfunction

  function void note_write(int slot, int source, line_data_t data, line_mask_t mask);
    case_data[slot][source].push_back(data);
    case_mask[slot][source].push_back(mask);
  endfunction

  // Send a complete write that waits behind the busy bank
  function void send_target(int slot, int target);
    line_data_t data = gen.random_data();
    if (target == TargetCoh) begin
      bench.home.write_full(line_addr_t'(lines[slot]), data);
      note_write(slot, CohSource, data, '1);
    end else if (target == TargetAxi) begin
      axi_burst b = gen.line_write(lines[slot], 1);
      b.delay = 0;
      note_write(slot, target_port, b.wdata[0], b.wstrb[0]);
      send_write_nb(bench, target_port, b, 0);
    end
  endfunction

  // Send a mover: a partial write, now
  function void send_mover(int mover, int slot);
    int source = mover_source[mover];
    if (source == CohSource) begin
      line_data_t data = gen.random_data();
      line_mask_t mask = {$urandom, $urandom} | line_mask_t'(1);
      bench.home.write_partial(line_addr_t'(lines[slot]), data, mask);
      note_write(slot, CohSource, data, mask);
    end else begin
      axi_burst b = gen.line_write(lines[slot], 0);
      b.delay = 0;
      note_write(slot, source, b.wdata[0], b.wstrb[0]);
      send_write_nb(bench, source, b, 0);
    end
  endfunction

  // Line of a slot after the case's writes admitted ahead of index last
  function line_data_t line_before(int slot, int last);
    line_data_t result = env_line(lines[slot]);
    int taken[NumSources];
    for (int i = first_index; i < last && i < monitor.admits.size(); i++) begin
      wr_admit_t admit = monitor.admits[i];
      int source = admit.source;
      if (!admit.write || admit.line != lines[slot]) continue;
      if (taken[source] >= case_data[slot][source].size()) begin
        error($sformatf(
              "%s: write to line %0h admitted from %s, which sent none",
              name,
              lines[slot],
              source_name(
                  source
              )
              ));
        continue;
      end
      result = overlay(result, case_data[slot][source][taken[source]],
                       case_mask[slot][source][taken[source]]);
      taken[source]++;
    end
    return result;
  endfunction

  // How a mover was admitted: a new entry, or merged into a write of a kind
  function string disposition(int index);
    int target;
    if (!monitor.admits[index].merged) return "new";
    target = holder(index, monitor.admits[index].target);
    if (target < 0) return "merged into nothing";
    return {"into ", kind(monitor.admits[target].source)};
  endfunction

  function void count_outcome(string key);
    if (!outcomes.exists(key)) outcomes[key] = 0;
    outcomes[key]++;
  endfunction

  // One case: targets behind a busy bank, then the two movers offset cycles
  // apart, second_first sending mover 1 ahead
  task one_case(lmf_env env, bit same_line, int targets[2], bit second_first, int offset);
    string what;
    int bank = $urandom_range(NumBanks - 1);
    longint unsigned blocker = gen.line_in_bank(0, bank);
    longint unsigned start;
    int index[2];
    int first;
    int distance;
    string relation = same_line ? "same line" : "different lines";
    string dispositions[2];
    string lead;
    line_data_t seen;
    bit [1:0] resp;
    bit ok;

    lines[0] = gen.line_in_bank(0, bank);
    lines[1] = same_line ? lines[0] : gen.line_in_bank(0, bank);
    foreach (case_data[slot, source]) begin
      case_data[slot][source].delete();
      case_mask[slot][source].delete();
    end
    lead = source_name(mover_source[second_first]);
    what = $sformatf(
        "%s case %0d (%s, targets %0d %0d, %s first by %0d)",
        name,
        cases,
        relation,
        targets[0],
        targets[1],
        lead,
        offset
    );
    first_index = monitor.admits.size();
    start = env.cycle();

    // Busy the bank with a read of another row, then place the targets
    send_probe(env, 2, blocker);
    env.wait_cycles(8);
    send_target(0, targets[0]);
    if (!same_line) send_target(1, targets[1]);
    env.wait_cycles(16);

    // Send the movers offset cycles apart
    fork
      begin
        if (second_first) env.wait_cycles(offset);
        send_mover(0, 0);
      end
      begin
        if (!second_first) env.wait_cycles(offset);
        send_mover(1, same_line ? 0 : 1);
      end
    join
    if (csr.coh_built) wait_coherent(env, what);
    settle_case(env, what, watchdog);
    check_merges(start, what);
    collect_probe(env, 2, what, seen, ok);
    if (ok) compare_line({what, " blocker"}, blocker, seen, env_line(blocker));

    // Find each mover's admission and check whether it had to merge
    for (int mover = 0; mover < 2; mover++) begin
      int slot = same_line ? 0 : mover;
      index[mover] = monitor.find_admit(lines[slot], 1, mover_source[mover], start);
      if (index[mover] < first_index) begin
        error($sformatf("%s: %s write never admitted", what, source_name(mover_source[mover])));
        return;
      end
      dispositions[mover] = disposition(index[mover]);
    end
    first = monitor.admits[index[0]].cycle <= monitor.admits[index[1]].cycle ? 0 : 1;
    distance = int'(monitor.admits[index[!first]].cycle - monitor.admits[index[first]].cycle);
    for (int mover = 0; mover < 2; mover++) begin
      int slot = same_line ? 0 : mover;
      bit leads = !same_line || mover == first;
      string who = $sformatf(
          "%s write admitted at %0d",
          source_name(
              mover_source[mover]
          ),
          monitor.admits[index[mover]].cycle
      );
      if (targets[slot] == TargetAxi && leads && !monitor.admits[index[mover]].merged) begin
        error($sformatf("%s: %s took its own entry behind a complete waiting AXI write", what, who
              ));
      end
      if (targets[slot] == TargetCoh && leads && monitor.admits[index[mover]].merged) begin
        error($sformatf("%s: %s merged into a coherent write, which is marked", what, who));
      end
      if (!leads && distance == 1 && monitor.admits[index[mover]].merged) begin
        error($sformatf(
              "%s: %s merged into a line admitted or merged into in the cycle before", what, who));
      end
      if (targets[slot] == TargetCoh && leads && dispositions[mover] == "new") begin
        dispositions[mover] = "new behind coherent";
      end
    end

    // Count the outcome when the movers were admitted in consecutive cycles
    if (distance == 1) begin
      string prefix = $sformatf("%s first, %s: ", source_name(mover_source[first]), relation);
      bit plain = 1;
      consecutive++;
      for (int mover = 0; mover < 2; mover++) begin
        if (dispositions[mover] == "new") continue;
        count_outcome({prefix, kind(mover_source[mover]), " ", dispositions[mover]});
        plain = 0;
      end
      if (plain) count_outcome({prefix, "both new"});
    end

    // Read back every line
    for (int slot = 0; slot < (same_line ? 1 : 2); slot++) begin
      probe_line(env, monitor, 2, lines[slot], seen, resp);
      if (monitor.probe_admit < first_index) begin
        error($sformatf("%s: read-back of line %0h has no admit event", what, lines[slot]));
      end else begin
        compare_line($sformatf(
                     "%s read-back (%s %s at %0d, %s %s at %0d)",
                     what,
                     source_name(
                         mover_source[0]
                     ),
                     dispositions[0],
                     monitor.admits[index[0]].cycle,
                     source_name(
                         mover_source[1]
                     ),
                     dispositions[1],
                     monitor.admits[index[1]].cycle
                     ), lines[slot], seen, line_before(slot, monitor.probe_admit));
      end
      if (resp != RespOkay) error($sformatf("%s: read-back RRESP %0d", what, resp));
    end
    cases++;
  endtask

  task wait_coherent(lmf_env env, string what);
    longint unsigned begin_wait = env.cycle();
    while (!env.home.quiet() && env.cycle() - begin_wait < watchdog) @(posedge env.sys.clk);
    if (!env.home.quiet()) error($sformatf("%s: coherent requests still outstanding", what));
  endtask

  // Outcomes that the sweep must reach with the movers in consecutive cycles
  function void require_outcomes();
    string firsts[2];
    foreach (mover_source[mover]) firsts[mover] = source_name(mover_source[mover]);
    foreach (firsts[i]) begin
      string same = {firsts[i], " first, same line: "};
      string apart = {firsts[i], " first, different lines: "};
      required.push_back({same, "both new"});
      required.push_back({apart, "both new"});
      if (!csr.coh_built) begin
        required.push_back({same, "AXI into AXI"});
        required.push_back({apart, "AXI into AXI"});
        continue;
      end
      required.push_back({same, kind(mover_source[i]), " into AXI"});
      required.push_back({same, kind(mover_source[i]), " new behind coherent"});
      required.push_back({apart, "AXI into AXI"});
      required.push_back({apart, "coherent into AXI"});
      required.push_back({apart, "AXI new behind coherent"});
      required.push_back({apart, "coherent new behind coherent"});
    end
  endfunction

  virtual task body(lmf_env env);
    int kinds[$];
    bench = env;
    mover_source[0] = 0;
    mover_source[1] = csr.coh_built ? CohSource : 1;
    target_port = csr.coh_built ? 1 : 2;
    kinds = csr.coh_built ? '{TargetNone, TargetCoh, TargetAxi} : '{TargetNone, TargetAxi};
    require_outcomes();

    // Sweep one line with one target, then two lines with a target each
    foreach (kinds[t]) begin
      for (int order = 0; order < 2; order++) begin
        for (int offset = 0; offset < offsets; offset++) begin
          one_case(env, 1, '{kinds[t], TargetNone}, order, offset);
        end
      end
      $display("[%0d] %s: same line, target kind %0d done, %0d of %0d cases consecutive",
               env.cycle(), name, kinds[t], consecutive, cases);
    end
    foreach (kinds[t0]) begin
      foreach (kinds[t1]) begin
        for (int order = 0; order < 2; order++) begin
          for (int offset = 0; offset < offsets; offset++) begin
            one_case(env, 0, '{kinds[t0], kinds[t1]}, order, offset);
          end
        end
        $display("[%0d] %s: different lines, target kinds %0d and %0d done, %0d of %0d consecutive",
                 env.cycle(), name, kinds[t0], kinds[t1], consecutive, cases);
      end
    end

    // Print the outcomes and check that every required one was seen
    print_checks();
    foreach (outcomes[key]) $display("%s: %0d x %s", name, outcomes[key], key);
    foreach (required[i]) begin
      if (!outcomes.exists(required[i])) begin
        error($sformatf("%s: no case with the writes in consecutive cycles as %s", name, required[i]
              ));
      end
    end
    $display("%s: %0d cases, %0d with the two writes admitted in consecutive cycles", name, cases,
             consecutive);
  endtask
endclass
