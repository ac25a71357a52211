// Turns at a full bank's last place

// One line request that the test issued, with its admission as seen on the
// admit event port
class turn_line;
  int port;
  bit write;
  int subch;
  int bank;
  longint unsigned line;
  axi_burst burst;
  longint unsigned admitted;
  longint unsigned done;
  bit merged;
  bit forwarded;

  function bit is_admitted();
    return admitted != 0;
  endfunction

  // First cycle in which the line can be its port's head
  function longint unsigned present(int read_latency, int write_latency);
    if (write) return burst.w_done_cycle == 0 ? '1 : burst.w_done_cycle + longint'(write_latency);
    return burst.accept_cycle == 0 ? '1 : burst.accept_cycle + longint'(read_latency);
  endfunction
endclass

// One admission into a bank's last place
class turn_taking;
  longint unsigned cycle;
  int subch;
  int bank;
  int port;
  bit write;
  bit merged;
  bit forwarded;
  int previous;
  int first;
  bit [NumAxiPorts-1:0] contenders;
  turn_line taken;
endclass

// Bank counts and last-served ports rebuilt from the admit and pick events
class turn_tracker;
  lmf_env env;
  wr_monitor monitor;
  write_gen gen;
  localparam int RunMax = 16;
  int bank_queue_max = 3;
  int read_latency = -1;
  int write_latency = -1;
  int rob_reserve = 4;
  int rob_cap;
  int rob_shared;

  turn_line lines[NumAxiPorts][NumSubch][2][$];
  int matched[NumAxiPorts][NumSubch][2];
  turn_line reading[NumAxiPorts][int][$];
  int record_bank[$];
  int bank_records[NumSubch][NumBanks][$];
  int next_record;
  int last_served[NumSubch][NumBanks];
  int run_length[NumSubch][NumBanks];
  turn_taking takings[$];
  longint unsigned cap_errors;
  longint unsigned turn_errors;
  longint unsigned order_errors;
  longint unsigned judged;
  bit sampling;

  function new(lmf_env env, wr_monitor monitor, write_gen gen, bit build_min);
    this.env = env;
    this.monitor = monitor;
    this.gen = gen;
    rob_cap = build_min ? 64 : 48;
    rob_shared = rob_cap - NumAxiPorts * rob_reserve;
    restart();
  endfunction

  // No port has taken any last place after reset, and port 0 is first in turn
  function void restart();
    foreach (last_served[subch, bank]) begin
      last_served[subch][bank] = -1;
      run_length[subch][bank] = 0;
    end
  endfunction

  function int first_in_turn(int subch, int bank);
    if (last_served[subch][bank] < 0) return 0;
    if (run_length[subch][bank] < RunMax) return last_served[subch][bank];
    return (last_served[subch][bank] + 1) % NumAxiPorts;
  endfunction

  function int bank_of_line(longint unsigned line, output int subch);
    dram_addr_t dram;
    bit beyond;
    env.line_ref.decode(line_addr_t'(line), subch, dram, beyond);
    return int'(bank_of(dram));
  endfunction

  function turn_line add(int port, axi_burst b, bit write);
    turn_line item = new();
    item.port = port;
    item.write = write;
    item.line = b.addr >> LineOffsetWidth;
    item.bank = bank_of_line(item.line, item.subch);
    item.burst = b;
    lines[port][item.subch][write].push_back(item);
    if (!write) reading[port][int'(b.id)].push_back(item);
    return item;
  endfunction

  // Issue a single-line read
  function turn_line read(int port, longint unsigned line, int id);
    axi_burst b = gen.single_line(line);
    b.id = AxiIdWidth'(id);
    b.delay = 0;
    env.master[port].read(b);
    return add(port, b, 0);
  endfunction

  // Issue a single-line write with its data and strobes offered with the AW
  function turn_line write(int port, longint unsigned line, int id, bit full);
    axi_burst b = gen.line_write(line, full);
    b.id = AxiIdWidth'(id);
    b.delay = 0;
    send_write_nb(env, port, b, 0);
    return add(port, b, 1);
  endfunction

  // Note the last R beat of every read the test issued
  task run();
    sampling = 1;
    fork
      while (sampling) begin
        @(negedge env.sys.clk);
        if (env.sys.rst_n !== 1'b1) continue;
        foreach (env.master[port]) begin
          virtual lmf_axi_if vif = env.master[port].vif;
          if (vif.rvalid && vif.rready && vif.r.last) note_done(port, int'(vif.r.id));
        end
      end
    join_none
  endtask

  function void note_done(int port, int id);
    turn_line item;
    if (!reading[port].exists(id) || reading[port][id].size() == 0) return;
    item = reading[port][id].pop_front();
    item.done = env.cycle();
  endfunction

  // Lines of a port held in a half at most, in cycle t
  function int rob_held(int port, int subch, longint unsigned t);
    int held = 0;
    foreach (lines[port][subch][0][i]) begin
      turn_line item = lines[port][subch][0][i];
      if (item.is_admitted() && item.admitted < t && (item.done == 0 || item.done >= t)) held++;
    end
    return held;
  endfunction

  // The ROB line rule surely admits a read of the port in cycle t
  function bit rob_surely(int port, int subch, longint unsigned t);
    int held = rob_held(port, subch, t);
    int shared_use = 0;
    if (held >= rob_cap) return 0;
    if (held < rob_reserve) return 1;
    for (int other = 0; other < NumAxiPorts; other++) begin
      int other_held = rob_held(other, subch, t);
      if (other_held > rob_reserve) shared_use += other_held - rob_reserve;
    end
    return shared_use < rob_shared;
  endfunction

  // Oldest line of a port and kind not admitted before cycle t
  function turn_line head_at(int port, int subch, bit write, longint unsigned t);
    foreach (lines[port][subch][write][i]) begin
      turn_line item = lines[port][subch][write][i];
      if (!item.is_admitted() || item.admitted >= t) return item;
    end
    return null;
  endfunction

  // The port surely has an eligible head for the bank in cycle t
  function bit contends(int port, int subch, int bank, longint unsigned t);
    for (int write = 0; write < 2; write++) begin
      turn_line head = head_at(port, subch, write[0], t);
      if (head == null || head.bank != bank) continue;
      if (head.present(read_latency, write_latency) > t) continue;
      if (!write && !rob_surely(port, subch, t)) continue;
      return 1;
    end
    return 0;
  endfunction

  // AXI entries that count in admission cycle t: admitted before t, pick event in t or later
  function int bank_count(int subch, int bank, longint unsigned t, int limit_index);
    int count = 0;
    foreach (bank_records[subch][bank][i]) begin
      wr_admit_t record;
      int index = bank_records[subch][bank][i];
      if (index >= limit_index) break;
      record = monitor.admits[index];
      if (record.merged || record.source >= NumAxiPorts) continue;
      if (record.cycle > t) continue;
      if (record.pick_cycle != 0 && record.pick_cycle < t) continue;
      count++;
    end
    return count;
  endfunction

  // Match new admit events to the issued lines, then judge the cap and the turn
  function void update();
    int first = next_record;
    for (int i = first; i < monitor.admits.size(); i++) begin
      wr_admit_t record = monitor.admits[i];
      int subch;
      int bank = bank_of_line(record.line, subch);
      record_bank.push_back(bank);
      bank_records[record.subch][bank].push_back(i);
      if (record.source < NumAxiPorts) match(record);
    end
    next_record = monitor.admits.size();
    for (int i = first; i < next_record; i++) begin
      if (monitor.admits[i].source < NumAxiPorts) judge(i);
    end
  endfunction

  function void match(wr_admit_t record);
    int kind = record.write;
    int index = matched[record.source][record.subch][kind];
    turn_line item;
    if (index >= lines[record.source][record.subch][kind].size()) begin
      order_errors++;
      error($sformatf(
            "bank_turn: port %0d %s admitted on line %0h at %0d, which the test did not issue",
            record.source,
            kind ? "write" : "read",
            record.line,
            record.cycle
            ));
      return;
    end
    item = lines[record.source][record.subch][kind][index];
    if (item.line != record.line) begin
      order_errors++;
      error($sformatf(
            "bank_turn: port %0d %s of line %0h admitted at %0d ahead of line %0h, out of split order",
            record.source,
            kind ? "write" : "read",
            record.line,
            record.cycle,
            item.line
            ));
    end
    item.admitted = record.cycle - 1;
    item.merged = record.merged;
    item.forwarded = record.forwarded;
    matched[record.source][record.subch][kind]++;
  endfunction

  function void judge(int index);
    wr_admit_t record = monitor.admits[index];
    longint unsigned t = record.cycle - 1;
    int bank = record_bank[index];
    int subch = record.subch;
    int count = bank_count(subch, bank, t, index);
    turn_taking taking;

    if (count >= bank_queue_max) begin
      cap_errors++;
      error($sformatf(
            "bank_turn: port %0d %s%s of line %0h admitted in cycle %0d while subch %0d bank %0d holds %0d AXI entries (cap %0d)",
            record.source,
            record.write ? "write" : "read",
            record.merged ? " (merged)" : record.forwarded ? " (forwarded)" : "",
            record.line,
            t,
            subch,
            bank,
            count,
            bank_queue_max
            ));
    end
    if (count != bank_queue_max - 1) return;

    // Last place: no port ahead of the taker in turn order may have contended
    taking = new();
    taking.cycle = t;
    taking.subch = subch;
    taking.bank = bank;
    taking.port = record.source;
    taking.write = record.write;
    taking.merged = record.merged;
    taking.forwarded = record.forwarded;
    taking.previous = last_served[subch][bank];
    taking.first = first_in_turn(subch, bank);
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (port != record.source) taking.contenders[port] = contends(port, subch, bank, t);
    end
    taking.contenders[record.source] = 1;
    for (int step = 0; step < NumAxiPorts; step++) begin
      int port = (taking.first + step) % NumAxiPorts;
      if (port == record.source) break;
      if (taking.contenders[port]) begin
        turn_errors++;
        error($sformatf(
              "bank_turn: last place of subch %0d bank %0d in cycle %0d taken by port %0d, but port %0d had an eligible head and comes first in turn (last served %0d, run %0d)",
              subch,
              bank,
              t,
              record.source,
              port,
              taking.previous,
              run_length[subch][bank]
              ));
        break;
      end
    end
    if ($countones(taking.contenders) > 1) judged++;
    if (last_served[subch][bank] == record.source) run_length[subch][bank]++;
    else run_length[subch][bank] = 1;
    last_served[subch][bank] = record.source;
    takings.push_back(taking);
  endfunction

  // Takings of one bank from a cycle on
  function void takings_of(int subch, int bank, longint unsigned since, ref turn_taking found[$]);
    found.delete();
    foreach (takings[i]) begin
      if (takings[i].subch == subch && takings[i].bank == bank && takings[i].cycle >= since)
        found.push_back(takings[i]);
    end
  endfunction

  function string sequence_text(turn_taking found[$]);
    string text = "";
    foreach (found[i]) begin
      text = {
        text,
        $sformatf(
            "%s%0d%s", i == 0 ? "" : " ", found[i].port, found[i].merged ? "m" : found[i].write ? "w" : ""
        )
      };
    end
    return text;
  endfunction
endclass

class bank_turn_test extends wr_test_base;
  lmf_env env_handle;
  turn_tracker tracker;
  int subch;
  int banks[$];
  int slow_busy = 24;

  function new();
    name   = "bank_turn";
    budget = 200000;
  endfunction

  virtual function void configure(lmf_env env);
    foreach (env.master[port]) env.master[port].check_data = 0;
  endfunction

  function int fresh_bank();
    return banks.pop_front();
  endfunction

  function longint unsigned line_in(int bank);
    return gen.line_in_bank(subch, bank);
  endfunction

  task wait_admitted(turn_line item, int limit, string what);
    longint unsigned start = env_cycle();
    while (!item.is_admitted() && env_cycle() - start < limit) begin
      @(posedge env_handle.sys.clk);
      tracker.update();
    end
    if (!item.is_admitted()) begin
      error($sformatf("%s: line %0h of port %0d not admitted in %0d cycles", what, item.line,
                      item.port, limit));
    end
  endtask

  function longint unsigned env_cycle();
    return env_handle.cycle();
  endfunction

  task settle_phase(string what, int limit = 20000);
    drain(env_handle, limit, what);
    tracker.update();
    env_handle.wait_cycles(60);
  endtask

  // Read a line back with a probe ID through the tracker, so its admission is matched too
  task read_back(int port, longint unsigned line, output line_data_t data, input string what);
    int id = wr_monitor::ProbeIdFirst + port;
    longint unsigned start = env_cycle();
    bit [1:0] resp;
    void'(tracker.read(port, line, id));
    while (!(monitor.probe_data[port].exists(
        id
    ) && monitor.probe_data[port][id].size() > 0) && env_cycle() - start < 4000) begin
      @(posedge env_handle.sys.clk);
    end
    tracker.update();
    if (!(monitor.probe_data[port].exists(id) && monitor.probe_data[port][id].size() > 0)) begin
      error($sformatf("%s: read-back of line %0h not answered", what, line));
      data = 'x;
      return;
    end
    monitor.take_probe(port, id, data, resp);
    if (resp != RespOkay) error($sformatf("%s: read-back RRESP %0d", what, resp));
  endtask

  // Make the next command to a bank hold it for a long time and wait for that command
  task hold_bank(int bank, int cycles, string what);
    turn_line opener;
    longint unsigned start;
    env_handle.backend[subch].busy_next_command(bank, cycles);
    opener = tracker.read(2, line_in(bank), 100);
    start = env_cycle();
    while (env_handle.backend[subch].busy_once[bank] >= 0 && env_cycle() - start < 500) begin
      @(posedge env_handle.sys.clk);
    end
    if (env_handle.backend[subch].busy_once[bank] >= 0) error($sformatf(
          "%s: no command to bank %0d", what, bank));
    env_handle.wait_cycles(8);
    tracker.update();
  endtask

  // Ports keep reads of one bank queued; each port takes the last place at least once in every
  // k takings, and on a bank untouched since reset the first turn goes to port 0
  task phase_streams(int ports, int bank, int reads, int extra, int extra_port, string what);
    turn_taking found[$];
    longint unsigned start = env_cycle();
    int first_index = -1;
    int windows = 0;
    int window = turn_tracker::RunMax * (ports - 1) + 1;
    turn_line issued[$];

    $display("[%0d] %s: ports 0 to %0d stream %0d reads to subch %0d bank %0d", env_cycle(), what,
             ports - 1, reads, subch, bank);
    for (int i = 0; i < reads + extra; i++) begin
      for (int port = 0; port < ports; port++) begin
        if (i < reads || port == extra_port) issued.push_back(tracker.read(port, line_in(bank), i % 16));
      end
    end
    settle_phase(what);

    tracker.takings_of(subch, bank, start, found);
    $display("[%0d] %s: %0d takings of the last place: %s", env_cycle(), what, found.size(),
             tracker.sequence_text(found));
    if (found.size() < 2 * ports) begin
      error($sformatf("%s: only %0d takings of the last place", what, found.size()));
      return;
    end

    // First taking with two or more ports contending
    if (found[0].previous < 0) begin
      if ($countones(found[0].contenders) < 2) begin
        error($sformatf(
              "%s: the first taking after reset had one contender (mask %b); the first turn was not tested",
              what,
              found[0].contenders
              ));
      end else if (found[0].port != 0) begin
        error($sformatf("%s: the first turn after reset went to port %0d, expected port 0", what,
                        found[0].port));
      end else begin
        $display("[%0d] %s: first turn after reset to port 0 with contenders %b", env_cycle(),
                 what, found[0].contenders);
      end
    end

    // Every window of 16(k - 1) + 1 takings while all k ports contend holds each port
    foreach (found[i]) begin
      bit [NumAxiPorts-1:0] seen = '0;
      bit all_active = 1;
      if (i + window > found.size()) break;
      for (int j = i; j < i + window; j++) begin
        if ($countones(found[j].contenders) < ports) all_active = 0;
        seen[found[j].port] = 1;
      end
      if (!all_active) continue;
      windows++;
      if ($countones(seen) != ports) begin
        error($sformatf(
              "%s: takings %0d to %0d of the last place (from cycle %0d) went to ports %b only",
              what,
              i,
              i + window - 1,
              found[i].cycle,
              seen
              ));
      end
    end
    $display("[%0d] %s: %0d windows of %0d takings with all %0d ports contending", env_cycle(),
             what, windows, window, ports);
    if (windows < 2 && reads > turn_tracker::RunMax) begin
      error($sformatf("%s: only %0d windows with every port contending", what, windows));
    end
  endtask

  // Port 0 has a read head, a younger read H and a complete write while other ports stream reads
  task phase_bound(int ports, int bank, bit write_last, string what);
    turn_taking found[$];
    turn_line first;
    turn_line held;
    turn_line written;
    int others = 0;
    int own = 0;
    int bound = turn_tracker::RunMax * (ports - 1);

    longint unsigned start = env_cycle();

    $display("[%0d] %s: ports 1 to %0d stream reads to subch %0d bank %0d", env_cycle(), what,
             ports - 1, subch, bank);
    for (int i = 0; i < 24; i++) begin
      for (int port = 1; port < ports; port++) void'(tracker.read(port, line_in(bank), i % 16));
    end
    env_handle.wait_cycles(40);
    if (!write_last) begin
      written = tracker.write(0, line_in(bank), 1, 1);
      env_handle.wait_cycles(4);
    end
    first = tracker.read(0, line_in(bank), 2);
    held = tracker.read(0, line_in(bank), 3);
    if (write_last) begin
      env_handle.wait_cycles(4);
      written = tracker.write(0, line_in(bank), 1, 1);
    end
    settle_phase(what);
    if (!first.is_admitted() || !held.is_admitted() || !written.is_admitted()) begin
      error($sformatf("%s: port 0's lines were not all admitted", what));
      return;
    end

    tracker.takings_of(subch, bank, start, found);
    $display("[%0d] %s: takings %s", env_cycle(), what, tracker.sequence_text(found));
    foreach (found[i]) begin
      if (found[i].cycle <= first.admitted || found[i].cycle >= held.admitted) continue;
      if (found[i].port == 0) own++;
      else others++;
    end
    $display(
        "[%0d] %s: read head admitted in cycle %0d, write in %0d, H in %0d; between them the last place went %0d times to other ports (bound %0d) and %0d times to port 0 (bound 2)",
        env_cycle(), what, first.admitted, written.admitted, held.admitted, others, bound, own);
    if (others > bound) begin
      error($sformatf("%s: other ports took the last place %0d times before H, bound %0d", what,
                      others, bound));
    end
    if (own > 2) begin
      error($sformatf("%s: port 0's other head took the last place %0d times before H, bound 2",
                      what, own));
    end
  endtask

  // A merge at the last place moves the last-served port; a read that would be
  // forwarded waits for a place
  task phase_merge(int bank, string what);
    longint unsigned line = line_in(bank);
    turn_line target;
    turn_line merges[2];
    turn_line racers[2];
    turn_line forward;
    turn_taking found[$];
    line_data_t seen;

    hold_bank(bank, 100, what);
    target = tracker.write(2, line, 20, 1);
    wait_admitted(target, 200, what);
    wait_admitted(tracker.read(2, line_in(bank), 21), 200, what);

    // Ports 0 then 1 merge into the pending write at the last place
    for (int port = 0; port < 2; port++) begin
      env_handle.wait_cycles(4);
      merges[port] = tracker.write(port, line, 22, 1);
      wait_admitted(merges[port], 200, what);
      if (!merges[port].merged) begin
        error($sformatf("%s: port %0d's complete write of line %0h was not merged into the pending write",
                        what, port, line));
      end
      if (tracker.last_served[subch][bank] != port) begin
        error($sformatf("%s: after port %0d's merge the bench's last-served port is %0d", what,
                        port, tracker.last_served[subch][bank]));
      end
    end

    // Ports 0 and 2 present reads in one cycle; after port 1's merge port 2 comes first
    env_handle.wait_cycles(4);
    racers[0] = tracker.read(0, line_in(bank), 23);
    racers[1] = tracker.read(2, line_in(bank), 24);
    wait_admitted(racers[1], 200, what);
    env_handle.wait_cycles(4);
    tracker.update();
    if (racers[0].burst.accept_cycle != racers[1].burst.accept_cycle) begin
      error($sformatf("%s: the racing ARs were accepted in cycles %0d and %0d, not one cycle",
                      what, racers[0].burst.accept_cycle, racers[1].burst.accept_cycle));
    end
    if (racers[0].is_admitted()) begin
      error($sformatf("%s: port 0 took the last place after port 1's merge; port 2 comes first",
                      what));
    end else begin
      $display("[%0d] %s: port 2 took the last place in cycle %0d after port 1's merge",
               env_cycle(), what, racers[1].admitted);
    end

    // With the bank full, a read of the line waits for a place
    if (!csr.build_min) begin
      forward = tracker.read(0, line, 25);
      env_handle.wait_cycles(24);
      tracker.update();
      if (forward.is_admitted()) begin
        error($sformatf(
              "%s: a read of line %0h was admitted in cycle %0d while its bank was full",
              what,
              line,
              forward.admitted
              ));
      end
    end
    settle_phase(what);
    if (forward != null) begin
      $display("[%0d] %s: the read of the merged line was admitted in cycle %0d%s", env_cycle(),
               what, forward.admitted, forward.forwarded ? ", forwarded" : ", not forwarded");
      if (!forward.forwarded) begin
        error($sformatf(
              "%s: the read of line %0h was not forwarded from the pending write; the forwarded case was not tested",
              what,
              line
              ));
      end
    end

    // The line holds the last merged write's data
    read_back(1, line, seen, what);
    compare_line(what, line, seen, merges[1].burst.wdata[0]);
  endtask

  // Two ports write one line in one cycle at a bank's last place
  task phase_same_cycle(int bank, bit full_first, string what);
    longint unsigned line = line_in(bank);
    turn_line writes[2];
    turn_line first;
    turn_line second;
    int expected_first;
    line_data_t expected;
    line_data_t seen;

    hold_bank(bank, 200, what);
    wait_admitted(tracker.read(2, line_in(bank), 30), 200, what);
    wait_admitted(tracker.read(2, line_in(bank), 31), 200, what);
    if (full_first) begin
      // Port 1 takes the last place first, so the turn stays with port 1
      wait_admitted(tracker.read(1, line_in(bank), 32), 200, what);
    end
    env_handle.wait_cycles(4);
    expected_first = tracker.first_in_turn(subch, bank);
    if (expected_first == 2) expected_first = 0;
    for (int port = 0; port < 2; port++) writes[port] = tracker.write(port, line, 33, 0);
    settle_phase(what);

    if (!writes[0].is_admitted() || !writes[1].is_admitted()) begin
      error($sformatf("%s: the writes were not both admitted", what));
      return;
    end
    if (writes[0].burst.accept_cycle != writes[1].burst.accept_cycle ||
        writes[0].burst.w_done_cycle != writes[1].burst.w_done_cycle) begin
      error($sformatf("%s: AWs in cycles %0d and %0d, data complete in %0d and %0d, not one cycle",
                      what, writes[0].burst.accept_cycle, writes[1].burst.accept_cycle,
                      writes[0].burst.w_done_cycle, writes[1].burst.w_done_cycle));
    end
    first  = writes[0].admitted < writes[1].admitted ? writes[0] : writes[1];
    second = writes[0].admitted < writes[1].admitted ? writes[1] : writes[0];
    $display("[%0d] %s: port %0d admitted in cycle %0d, port %0d in cycle %0d%s", env_cycle(),
             what, first.port, first.admitted, second.port, second.admitted,
             second.merged ? " (merged)" : "");
    if (first.port != expected_first) begin
      error($sformatf("%s: port %0d was admitted first, the turn gives port %0d", what, first.port,
                      expected_first));
    end
    if (second.admitted <= first.admitted + 1) begin
      error($sformatf("%s: the second write was admitted in cycle %0d, although the first took the last place in %0d",
                      what, second.admitted, first.admitted));
    end

    // Per byte, the data of the write admitted later where it wrote the byte
    expected = env_handle.line_ref.initial_data(line_addr_t'(line));
    expected = overlay(expected, first.burst.wdata[0], first.burst.wstrb[0]);
    expected = overlay(expected, second.burst.wdata[0], second.burst.wstrb[0]);
    read_back(2, line, seen, what);
    compare_line(what, line, seen, expected);
  endtask

  // A place frees while a second port's head arrives from one cycle before to
  // two cycles after; port 1 took the last place before, so it keeps the turn
  task phase_free_race(int bank, int offset, output longint unsigned free_cycle,
                       output longint unsigned presented, output int winner, input string what);
    turn_line waiting;
    turn_line late;
    turn_line opener[2];
    longint unsigned ready;
    longint unsigned target;
    int busy = 200;

    winner = -1;
    free_cycle = 0;
    presented = 0;
    hold_bank(bank, busy, what);
    ready = env_handle.backend[subch].bank_ready[bank];
    for (int i = 0; i < 2; i++) begin
      opener[i] = tracker.read(2, line_in(bank), 40 + i);
      wait_admitted(opener[i], 200, what);
    end
    wait_admitted(tracker.read(1, line_in(bank), 42), 200, what);
    waiting = tracker.read(0, line_in(bank), 43);

    // Present port 1's head around the pick that frees a place
    target = ready + longint'(offset);
    while (env_cycle() + 1 + longint'(tracker.read_latency) < target) @(posedge env_handle.sys.clk);
    late = tracker.read(1, line_in(bank), 44);
    settle_phase(what);

    foreach (monitor.admits[i]) begin
      if (monitor.admits[i].subch == subch && monitor.admits[i].line == opener[0].line &&
          monitor.admits[i].source == 2 && monitor.admits[i].pick_cycle != 0 &&
          monitor.admits[i].cycle - 1 == opener[0].admitted) begin
        free_cycle = monitor.admits[i].pick_cycle + 1;
      end
    end
    presented = late.present(tracker.read_latency, tracker.write_latency);
    if (waiting.admitted < late.admitted) winner = 0;
    else winner = 1;
  endtask

  task phase_free_sweep(string what);
    bit seen_offset[int];
    longint unsigned free_cycle;
    longint unsigned presented;
    int winner;
    int relative;
    int delay = 0;

    // Find where the freeing pick falls against the back end's ready cycle
    phase_free_race(fresh_bank(), 60, free_cycle, presented, winner, {what, " calibration"});
    if (free_cycle == 0) begin
      error($sformatf("%s: the freeing pick of the calibration case was not seen", what));
      return;
    end
    delay = int'(longint'(free_cycle) - longint'(presented)) + 60;
    $display("[%0d] %s: a place frees %0d cycles after the back end's ready cycle", env_cycle(),
             what, delay);
    for (int offset = delay - 3; offset <= delay + 4; offset++) begin
      string case_name = $sformatf("%s offset %0d", what, offset - delay);
      phase_free_race(fresh_bank(), offset, free_cycle, presented, winner, case_name);
      if (free_cycle == 0) begin
        error($sformatf("%s: the freeing pick was not seen", case_name));
        continue;
      end
      relative = int'(longint'(presented) - longint'(free_cycle));
      seen_offset[relative] = 1;
      $display("[%0d] %s: place free from cycle %0d, port 1's head from %0d (%0d), port %0d took it",
               env_cycle(), case_name, free_cycle, presented, relative, winner);
      if (relative <= 0 && winner != 1) begin
        error($sformatf("%s: port 1's head was there when the place freed but port 0 took it",
                        case_name));
      end
    end
    for (int relative = -1; relative <= 2; relative++) begin
      if (!seen_offset.exists(relative)) begin
        error($sformatf("%s: no case presented port 1's head %0d cycles from the free", what,
                        relative));
      end
    end
  endtask

  // Only a taking of the bank's own last place moves its last-served port.
  // Port B is admitted to an idle bank just before it contends, which would
  // move a round-robin pointer past it.
  task phase_other_bank(int other, int taker, string what);
    int bank = fresh_bank();
    int idle_bank = fresh_bank();
    turn_line waiting;
    turn_line elsewhere;
    turn_line late;

    hold_bank(bank, 200, what);
    wait_admitted(tracker.read(2, line_in(bank), 50), 200, what);
    wait_admitted(tracker.read(2, line_in(bank), 51), 200, what);
    wait_admitted(tracker.read(taker, line_in(bank), 52), 200, what);
    waiting = tracker.read(other, line_in(bank), 53);
    env_handle.wait_cycles(20);
    elsewhere = tracker.read(taker, line_in(idle_bank), 54);
    late = tracker.read(taker, line_in(bank), 55);
    settle_phase(what);

    $display("[%0d] %s: port %0d took the last place of bank %0d and then a place of bank %0d in cycle %0d; the freed place went to port %0d",
             env_cycle(), what, taker, bank, idle_bank, elsewhere.admitted,
             waiting.admitted < late.admitted ? other : taker);
    if (!elsewhere.is_admitted() || elsewhere.admitted >= waiting.admitted) begin
      error($sformatf("%s: port %0d's read of the idle bank was not admitted before the free; the case was not built",
                      what, taker));
    end else if (waiting.admitted < late.admitted) begin
      error($sformatf("%s: port %0d took the freed place although port %0d is first in turn",
                      what, other, taker));
    end
  endtask

  function bit picked(turn_line item);
    if (!item.is_admitted()) return 0;
    foreach (monitor.admits[i]) begin
      if (monitor.admits[i].cycle == item.admitted + 1 && monitor.admits[i].line == item.line &&
          monitor.admits[i].source == item.port)
        return monitor.admits[i].pick_cycle != 0;
    end
    return 0;
  endfunction

  // A place taken with two places left leaves the last-served port as it is
  task phase_lower_place(string what);
    int bank = fresh_bank();
    longint unsigned start;
    turn_line openers[2];
    turn_line lower;
    turn_line racers[2];

    hold_bank(bank, 100, what);
    for (int i = 0; i < 2; i++) begin
      openers[i] = tracker.read(2, line_in(bank), 60 + i);
      wait_admitted(openers[i], 200, what);
    end
    wait_admitted(tracker.read(0, line_in(bank), 62), 200, what);

    // Hold the bank again from the second opener's command, leaving one entry
    start = env_cycle();
    while (!picked(openers[0]) && env_cycle() - start < 400) @(posedge env_handle.sys.clk);
    env_handle.backend[subch].busy_next_command(bank, 200);
    while (!picked(openers[1]) && env_cycle() - start < 400) @(posedge env_handle.sys.clk);
    if (!picked(openers[1])) begin
      error($sformatf("%s: the openers were not picked", what));
      return;
    end
    env_handle.wait_cycles(4);

    lower = tracker.read(1, line_in(bank), 63);
    wait_admitted(lower, 200, what);
    env_handle.wait_cycles(4);
    racers[0] = tracker.read(0, line_in(bank), 64);
    racers[1] = tracker.read(1, line_in(bank), 65);
    settle_phase(what);
    $display("[%0d] %s: port 1 took a place with two left in cycle %0d, then the last place went to port %0d",
             env_cycle(), what, lower.admitted, racers[0].admitted < racers[1].admitted ? 0 : 1);
    if (racers[1].admitted < racers[0].admitted) begin
      error($sformatf("%s: port 1 took the last place after its place with two left; port 0, last served, is first in turn",
                      what));
    end
  endtask

  // Head latencies of an idle block, so the bench knows when a head is there
  task calibrate();
    turn_line item;
    item = tracker.read(0, line_in(fresh_bank()), 0);
    wait_admitted(item, 500, "calibration");
    tracker.read_latency = int'(item.admitted - item.burst.accept_cycle);
    settle_phase("calibration read");
    item = tracker.write(0, line_in(fresh_bank()), 0, 1);
    wait_admitted(item, 500, "calibration");
    tracker.write_latency = int'(item.admitted - item.burst.w_done_cycle);
    settle_phase("calibration write");
    $display("[%0d] %s: a read is admitted %0d cycles after its AR, a write %0d cycles after its last W beat",
             env_cycle(), name, tracker.read_latency, tracker.write_latency);
  endtask

  virtual task body(lmf_env env);
    env_handle = env;
    tracker = new(env, monitor, gen, csr.build_min);
    tracker.run();
    subch = $urandom_range(NumSubch - 1);
    for (int bank = 0; bank < NumBanks; bank++) banks.push_back(bank);
    banks.shuffle();
    $display("[%0d] %s: subch %0d, bank_queue_max %0d", env.cycle(), name, subch,
             tracker.bank_queue_max);
    calibrate();

    // Slow banks keep the last place contended
    env.backend[subch].busy_cycles = slow_busy;
    begin
      int bank = fresh_bank();
      phase_streams(2, bank, 24, 4, 1, "bank_turn (a) two ports");
      phase_streams(3, fresh_bank(), 20, 0, 0, "bank_turn (a) three ports");

      // A reset must give the first turn to port 0 again
      $display("[%0d] %s: bank %0d before reset: last served %0d, run %0d, port %0d first in turn",
               env.cycle(), name, bank, tracker.last_served[subch][bank], tracker.run_length[subch][bank],
               tracker.first_in_turn(subch, bank));
      if (tracker.first_in_turn(subch, bank) == 0) begin
        error($sformatf("%s: bank %0d left with port 0 first in turn; the reset case is weak", name,
                        bank));
      end
      env.reset_block(4);
      env.wait_open();
      tracker.restart();
      phase_streams(2, bank, 8, 0, 0, "bank_turn (a) after reset");
    end
    phase_bound(2, fresh_bank(), 0, "bank_turn (b) two ports, write first");
    phase_bound(2, fresh_bank(), 1, "bank_turn (b) two ports, write last");
    phase_bound(3, fresh_bank(), 0, "bank_turn (b) three ports, write first");
    phase_bound(3, fresh_bank(), 1, "bank_turn (b) three ports, write last");
    env.backend[subch].busy_cycles = 4;

    phase_merge(fresh_bank(), "bank_turn (c)");
    phase_same_cycle(fresh_bank(), 0, "bank_turn (d) bank at 2");
    phase_same_cycle(fresh_bank(), 1, "bank_turn (d) after port 1's turn");
    phase_free_sweep("bank_turn (e)");
    phase_other_bank(0, 1, "bank_turn (f) ports 0 and 1");
    phase_other_bank(1, 0, "bank_turn (f) ports 1 and 0");
    phase_other_bank(0, 2, "bank_turn (f) ports 0 and 2");
    phase_lower_place("bank_turn (g)");

    tracker.sampling = 0;
    $display("%s: %0d takings of the last place, %0d judged with two or more contenders", name,
             tracker.takings.size(), tracker.judged);
    $display("%s: %0d cap errors, %0d turn errors, %0d order errors", name, tracker.cap_errors,
             tracker.turn_errors, tracker.order_errors);
    if (tracker.judged == 0) error($sformatf("%s: no taking had two contenders", name));
  endtask
endclass
