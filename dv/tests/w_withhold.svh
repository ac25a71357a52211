// W data held back while its line stays busy

class w_withhold_test extends pick_race_base;
  localparam int CohSource = int'(SourceCoh);
  localparam int CohWaitLimit = 256;
  localparam int CohPerBank = 4;
  int hold_cycles = 5000;
  int after_cycles = 1500;
  int min_probes = 10;
  longint unsigned line;
  longint unsigned others[$];
  int subch;
  longint unsigned start;
  bit feeding;
  bit watching;

  // Data and mask of every write to the line, per source in issue order
  line_data_t write_data[NumSources][$];
  line_mask_t write_mask[NumSources][$];

  // Probe reads of the line, from AR handshake to last R beat
  longint unsigned probe_accepted[NumAxiPorts][$];
  longint unsigned worst_probe;
  longint unsigned probe_starts[$];
  longint unsigned probe_ends[$];
  longint unsigned probes_answered;

  function new();
    name   = "w_withhold";
    budget = 40000;
  endfunction

  function void note_write(int source, line_data_t data, line_mask_t mask);
    write_data[source].push_back(data);
    write_mask[source].push_back(mask);
  endfunction

  // Keep every port and the home node busy on the line and around it
  task feed(lmf_env env);
    while (feeding) begin
      foreach (env.master[port]) begin
        axi_master master = env.master[port];
        int draw = $urandom_range(99);
        if (master.ar_queued + master.aw_queued + master.outstanding() >= 6) continue;
        if (draw < 30) begin
          send_probe(env, port, line);
        end else if (port != 0 && draw < 50) begin
          axi_burst b = gen.line_write(line, $urandom_range(1));
          b.delay = 0;
          note_write(port, b.wdata[0], b.wstrb[0]);
          master.write(b);
        end else if (port != 0 && draw < 75) begin
          master.write(gen.line_write(others[$urandom_range(others.size()-1)], $urandom_range(1)));
        end else if (draw < 88) begin
          master.read(gen.single_line(others[$urandom_range(others.size()-1)]));
        end else begin
          master.read(gen.random_read());
        end
      end
      if (csr.coh_built && env.home.queued(subch) + env.home.outstanding[subch] < CohPerBank) begin
        feed_home(env);
      end
      env.wait_cycles($urandom_range(4, 1));
    end
  endtask

  // Home-node reads and writes, a third of them on the line. At most four are
  // outstanding in the subchannel, so no bank has more coherent requests than
  // the coherent wait bound allows.
  function void feed_home(lmf_env env);
    int draw = $urandom_range(99);
    line_addr_t target = line_addr_t'(others[$urandom_range(others.size()-1)]);
    line_data_t data = gen.random_data();
    line_mask_t mask = {$urandom, $urandom};
    if (draw >= 66) target = line_addr_t'(line);
    if (draw % 3 == 0) begin
      env.home.read(target);
    end else if (draw % 3 == 1) begin
      env.home.write_full(target, data);
      if (target == line) note_write(CohSource, data, '1);
    end else begin
      env.home.write_partial(target, data, mask);
      if (target == line) note_write(CohSource, data, mask);
    end
  endfunction

  // Time every probe read of the line
  task watch_probes(lmf_env env);
    while (watching) begin
      @(negedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) continue;
      foreach (env.master[port]) begin
        virtual lmf_axi_if vif = env.master[port].vif;
        int id = wr_monitor::ProbeIdFirst + port;
        if (vif.arvalid && vif.arready && int'(vif.ar.id) == id) begin
          probe_accepted[port].push_back(env.cycle());
        end
        if (vif.rvalid && vif.rready && vif.r.last && int'(vif.r.id) == id &&
            probe_accepted[port].size() > 0) begin
          longint unsigned accepted = probe_accepted[port].pop_front();
          longint unsigned waited = env.cycle() - accepted;
          probes_answered++;
          probe_starts.push_back(accepted);
          probe_ends.push_back(env.cycle());
          if (waited > worst_probe) worst_probe = waited;
        end
      end
    end
  endtask

  // Line after the writes admitted ahead of admission index last
  function line_data_t line_before(int last);
    line_data_t result = env_line(line);
    int taken[NumSources];
    foreach (monitor.admits[i]) begin
      wr_admit_t admit = monitor.admits[i];
      if (i >= last) break;
      if (admit.cycle < start || admit.line != line || !admit.write) continue;
      if (taken[admit.source] >= write_data[admit.source].size()) begin
        error($sformatf(
              "%s: write to line %0h admitted from source %0d, which sent none",
              name,
              line,
              admit.source
              ));
        continue;
      end
      result = overlay(
          result,
          write_data[admit.source][taken[admit.source]],
          write_mask[admit.source][taken[admit.source]]
      );
      taken[admit.source]++;
    end
    return result;
  endfunction

  // Check each probe read against the writes admitted ahead of it
  function void check_probes();
    int checked = 0;
    for (int port = 0; port < NumAxiPorts; port++) begin
      int id = wr_monitor::ProbeIdFirst + port;
      int reads[$];
      foreach (monitor.admits[i]) begin
        wr_admit_t admit = monitor.admits[i];
        if (admit.cycle >= start && admit.line == line && !admit.write && admit.source == port)
          reads.push_back(i);
      end
      foreach (reads[k]) begin
        line_data_t seen;
        bit [1:0] resp;
        string where;
        if (!monitor.probe_data[port].exists(id) || monitor.probe_data[port][id].size() == 0) begin
          error($sformatf(
                "%s: port %0d has %0d read admissions of line %0h and %0d answers",
                name,
                port,
                reads.size(),
                line,
                k
                ));
          break;
        end
        monitor.take_probe(port, id, seen, resp);
        if (resp != RespOkay)
          error($sformatf("%s: port %0d probe read RRESP %0d", name, port, resp));
        where = $sformatf("%s: port %0d read admitted at %0d", name, port,
                          monitor.admits[reads[k]].cycle);
        compare_line(where, line, seen, line_before(reads[k]));
        checked++;
      end
    end
    $display("%s: %0d reads of line %0h checked against the admission order", name, checked, line);
  endfunction

  // Check each coherent dispatch against the bound; a merged write leaves with
  // its target
  function void check_coherent();
    longint unsigned worst = 0;
    int count = 0;
    foreach (monitor.admits[i]) begin
      wr_admit_t admit = monitor.admits[i];
      int target;
      longint unsigned dispatch;
      if (admit.cycle < start || admit.source != CohSource) continue;
      target = admit.merged ? holder(i, admit.target) : -1;
      dispatch = admit.merged ? (target >= 0 ? monitor.admits[target].pick_cycle : 0) :
          admit.pick_cycle;
      count++;
      if (dispatch == 0) begin
        error($sformatf("%s: coherent request admitted at %0d never dispatched", name, admit.cycle
              ));
        continue;
      end
      if (dispatch - admit.cycle > worst) worst = dispatch - admit.cycle;
      if (dispatch > admit.cycle + CohWaitLimit) begin
        error($sformatf(
              "%s: coherent %s of line %0h admitted at %0d dispatched at %0d, above %0d cycles",
              name,
              admit.write ? "write" : "read",
              admit.line,
              admit.cycle,
              dispatch,
              CohWaitLimit
              ));
      end
    end
    $display("%s: %0d coherent requests, worst wait from admission to dispatch %0d cycles", name,
             count, worst);
  endfunction

  virtual task body(lmf_env env);
    int bank = $urandom_range(NumBanks - 1);
    bit hold_all = $urandom_range(1);
    axi_burst held;
    line_data_t held_data = '0;
    line_mask_t held_mask;
    int held_index;
    int held_admits;
    longint unsigned last_beat;
    longint unsigned admitted;
    int met = 0;
    int met_coherent = 0;
    int probes_in_hold = 0;
    line_data_t seen;
    bit [1:0] resp;

    // Pick L, six lines of its subchannel (two in its bank) and one elsewhere
    subch = $urandom_range(NumSubch - 1);
    line  = gen.line_in_bank(subch, bank);
    for (int i = 0; i < 6; i++) begin
      others.push_back(gen.line_in_bank(subch, i < 2 ? bank : $urandom_range(NumBanks - 1)));
    end
    others.push_back(gen.line_in_subch(1 - subch));

    // Build the held write, two 32-byte beats on L from port 0
    held = gen.single_line(line);
    held.len = 1;
    held.size = LineOffsetWidth - 1;
    held.delay = 0;
    gen.fill(held, $urandom_range(1));
    for (int i = 0; i <= held.len; i++)
      held_data = overlay(held_data, held.wdata[i], held.wstrb[i]);
    held_mask = held.wstrb[0] | held.wstrb[1];
    note_write(0, held_data, held_mask);

    $display("[%0d] %s: line %0h in subch %0d bank %0d, W of port 0 held %0d cycles %s",
             env.cycle(), name, line, subch, bank, hold_cycles,
             hold_all ? "from its first beat" : "before its last beat");
    start = env.cycle();
    feeding = 1;
    watching = 1;
    fork
      feed(env);
      watch_probes(env);
    join_none
    env.wait_cycles(200);
    send_write_nb(env, 0, held, hold_all ? hold_cycles : 0, hold_all ? 0 : hold_cycles);

    // Run traffic until the held write is answered
    while (env.master[0].writes_done == 0 &&
           env.cycle() - start < longint'(hold_cycles + 5000)) begin
      @(posedge env.sys.clk);
      if ((env.cycle() - start) % 1000 == 0) begin
        $display("[%0d] %s: %0d reads of L answered, worst %0d cycles, %0d coherent requests sent",
                 env.cycle(), name, probes_answered, worst_probe, env.home.requests);
      end
    end
    if (env.master[0].writes_done == 0) begin
      error($sformatf("%s: held write not answered in %0d cycles", name, hold_cycles + 5000));
    end
    last_beat = monitor.last_w_cycle[0];
    $display("[%0d] %s: held write answered, AW at %0d, last W beat at %0d", env.cycle(), name,
             held.accept_cycle, last_beat);
    env.wait_cycles(after_cycles);
    feeding = 0;
    if (csr.coh_built) wait_home(env, 10000);
    drain(env, 10000, name);
    watching = 0;

    // Check that the held write was admitted once, after its last beat
    held_index = -1;
    held_admits = 0;
    foreach (monitor.admits[i]) begin
      if (monitor.admits[i].cycle >= start && monitor.admits[i].source == 0 &&
          monitor.admits[i].write) begin
        held_index = i;
        held_admits++;
      end
    end
    if (held_admits != 1) begin
      error($sformatf("%s: port 0 has %0d write admissions, expected 1", name, held_admits));
    end
    if (held_index >= 0) begin
      admitted = monitor.admits[held_index].cycle;
      $display("%s: held write admitted at %0d (admit event), %0d cycles after its AW", name,
               admitted, admitted - held.accept_cycle);
      if (admitted < last_beat + 2) begin
        error($sformatf(
              "%s: held write admitted at %0d (admit event), before its last W beat at %0d",
              name,
              admitted,
              last_beat
              ));
      end

      // Count the requests to L admitted while W was held
      foreach (monitor.admits[i]) begin
        wr_admit_t admit = monitor.admits[i];
        if (admit.line != line || admit.source == 0) continue;
        if (admit.cycle <= held.accept_cycle || admit.cycle >= last_beat) continue;
        met++;
        if (admit.source == CohSource) met_coherent++;
      end
      $display("%s: %0d requests to L admitted while its W data was held, %0d of them coherent",
               name, met, met_coherent);
      if (met == 0) error($sformatf("%s: no request to L admitted while W was held", name));
      if (csr.coh_built && met_coherent == 0) begin
        error($sformatf("%s: no coherent request to L admitted while W was held", name));
      end
    end

    // Check that the reads of L accepted in the first half of the hold were
    // answered before the held data came. Later ones may still be on their way.
    foreach (probe_starts[i]) begin
      if (probe_starts[i] + hold_cycles / 2 >= last_beat) continue;
      probes_in_hold++;
      if (probe_ends[i] >= last_beat) begin
        error($sformatf(
              "%s: read of L accepted at %0d answered at %0d, after the held W data at %0d",
              name,
              probe_starts[i],
              probe_ends[i],
              last_beat
              ));
      end
    end
    $display(
        "%s: %0d reads of L answered, worst %0d cycles, %0d of them accepted early in the hold",
        name, probes_answered, worst_probe, probes_in_hold);
    if (probes_in_hold < min_probes) begin
      error($sformatf(
            "%s: only %0d reads of L accepted in the first half of the hold, expected %0d",
            name,
            probes_in_hold,
            min_probes
            ));
    end
    check_probes();
    if (csr.coh_built) check_coherent();

    // Read L back after everything
    probe_line(env, monitor, 1 + $urandom_range(1), line, seen, resp);
    if (monitor.probe_admit < 0) error($sformatf("%s: read-back of L has no admit event", name));
    else compare_line({name, " read-back"}, line, seen, line_before(monitor.probe_admit));
    if (resp != RespOkay) error($sformatf("%s: read-back RRESP %0d", name, resp));
  endtask

  task wait_home(lmf_env env, int limit);
    longint unsigned begin_wait = env.cycle();
    while (!env.home.quiet() && env.cycle() - begin_wait < limit) @(posedge env.sys.clk);
    if (!env.home.quiet()) error($sformatf("%s: coherent requests still outstanding", name));
  endtask
endclass
