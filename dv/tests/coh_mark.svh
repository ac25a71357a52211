// Coherent requests behind waiting AXI entries of their line

class coh_mark_test extends coh_latency_test;
  localparam int KindRead = 0;
  localparam int KindWrite = 1;
  localparam int KindStream = 2;
  localparam int NumKinds = 3;
  int episode_gap = 500;
  int min_episodes = 3;
  int admit_limit = 4000;
  int pick_limit = 2000;
  int read_port = NumAxiPorts - 1;
  int read_port_depth = 8;
  int stream_length = 4;
  bit read_port_paused;
  bit injecting;

  // Per kind: episodes run, those that met C while it waited, the worst wait
  // of C and the tiers of the picks of the AXI entries ahead of C
  int episodes[NumKinds];
  int effective[NumKinds];
  longint unsigned worst_marked[NumKinds];
  int axi_tiers[NumKinds][4];

  function new();
    super.new();
    name = "coh_mark";
    budget = 120000;
    traffic_cycles = 30000;
  endfunction

  function string kind_name(int kind);
    case (kind)
      KindRead:  return "read";
      KindWrite: return "write";
      default:   return "stream";
    endcase
  endfunction

  // Row hits as in coh_latency, with the reading port of the episodes kept to
  // a few reads in flight. A read it adds then waits behind those few for
  // admission, not behind the 64 that the other ports keep in their queues.
  virtual task feed_axi(lmf_env env);
    while (feeding) begin
      foreach (env.master[port]) begin
        axi_master master = env.master[port];
        if (port == read_port && read_port_paused) continue;
        if (port == read_port ? master.ar_queued + master.reads_outstanding < read_port_depth :
            master.ar_queued < 8) begin
          axi_burst b = gen.single_line(
              gen.line_in_bank($urandom_range(NumSubch - 1), bank, hit_row)
          );
          b.id = AxiIdWidth'($urandom_range(15));
          b.qos = 4'd0;
          b.delay = 0;
          master.read(b);
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // First admission of a line since an index, or -1
  function int admission(int from, int source, longint unsigned line, bit write);
    for (int i = from; i < monitor.admits.size(); i++) begin
      wr_admit_t admit = monitor.admits[i];
      if (admit.source == source && admit.line == line && admit.write == write && !admit.merged)
        return i;
    end
    return -1;
  endfunction

  // An AXI read, or a partial AXI write, to a row miss of the saturated bank,
  // then a coherent ReadLine C to its line once it is admitted
  task episode(lmf_env env, int kind, int subch);
    string what;
    int port = kind == KindRead ? read_port : $urandom_range(NumAxiPorts - 1);
    int row;
    longint unsigned line;
    axi_burst b;
    coh_item_t item;
    int from = monitor.admits.size();
    int axi_index = -1;
    int coherent_index = -1;
    longint unsigned start = env.cycle();
    wr_admit_t axi;
    wr_admit_t coherent;
    longint unsigned waited;

    do row = $urandom_range((1 << RowWidth) - 1); while (row == hit_row);
    line = gen.line_in_bank(subch, bank, row);
    episodes[kind]++;
    what = $sformatf(
        "%s %s episode %0d (subch %0d, line %0h)",
        name,
        kind_name(
            kind
        ),
        episodes[kind],
        subch,
        line
    );

    // Hold a place for C among the four coherent requests of the bank
    same_bank_open[subch]++;

    if (kind == KindRead) begin
      b = gen.single_line(line);
    end else begin
      b = gen.line_write(line, 0);
      if (b.wstrb[0] == '1) b.wstrb[0][0] = 1'b0;
    end
    b.id = AxiIdWidth'(8'h80 + episodes[kind] % 16);
    b.qos = 4'd0;
    b.delay = 0;
    if (kind == KindRead) env.master[port].read(b);
    else env.master[port].write(b);
    while (axi_index < 0 && env.cycle() - start < admit_limit) begin
      @(posedge env.sys.clk);
      axi_index = admission(from, port, line, kind == KindWrite);
    end
    if (axi_index < 0) begin
      error($sformatf("%s: AXI %s not admitted in %0d cycles", what, kind_name(kind), admit_limit));
      same_bank_open[subch]--;
      return;
    end

    // Send C once at most three other coherent reads wait for the bank
    while (same_bank_open[subch] > same_bank_reads && env.cycle() - start < admit_limit) begin
      @(posedge env.sys.clk);
    end
    if (!feeding) begin
      same_bank_open[subch]--;
      return;
    end
    item.op = CohReadLine;
    item.line = line_addr_t'(line);
    item.data = '0;
    item.mask = '0;
    item.no_credit = 0;
    home.queue.push_front(item);
    start = env.cycle();
    while (coherent_index < 0 && env.cycle() - start < admit_limit) begin
      @(posedge env.sys.clk);
      coherent_index = admission(axi_index, int'(SourceCoh), line, 0);
    end
    if (coherent_index < 0) begin
      error($sformatf("%s: coherent ReadLine not admitted in %0d cycles", what, admit_limit));
      return;
    end
    while (monitor.admits[coherent_index].pick_cycle == 0 && env.cycle() - start < pick_limit) begin
      @(posedge env.sys.clk);
    end
    axi = monitor.admits[axi_index];
    coherent = monitor.admits[coherent_index];
    if (coherent.pick_cycle == 0) begin
      error($sformatf(
            "%s: C admitted at %0d not picked in %0d cycles", what, coherent.cycle, pick_limit));
      return;
    end

    // Count the episode only if the AXI entry still waited at C's admission
    waited = coherent.pick_cycle - coherent.cycle;
    if (axi.pick_cycle != 0 && axi.pick_cycle <= coherent.cycle) begin
      $display("[%0d] %s: AXI %s picked at %0d, before C's admission; C waited %0d cycles",
               env.cycle(), what, kind_name(kind), axi.pick_cycle, waited);
      return;
    end
    effective[kind]++;
    axi_tiers[kind][axi.tier]++;
    if (waited > worst_marked[kind]) worst_marked[kind] = waited;
    $display(
        "[%0d] %s: AXI %s admitted at %0d picked at %0d (tier %0d), C admitted at %0d picked at %0d, waited %0d cycles",
        env.cycle(), what, kind_name(kind), axi.cycle, axi.pick_cycle, axi.tier, coherent.cycle,
        coherent.pick_cycle, waited);

    // Check the tier of the AXI pick, allowing the pick pipeline's cycles after
    // the mark
    if (axi.pick_cycle >= coherent.cycle + 5 && !(axi.tier inside {int'(TierUrgent), int'(TierCoh)})) begin
      error($sformatf(
            "%s: AXI %s ahead of C picked at %0d from tier %0d, %0d cycles after C's admission",
            what,
            kind_name(
                kind
            ),
            axi.pick_cycle,
            axi.tier,
            axi.pick_cycle - coherent.cycle
            ));
    end
    if (waited > WaitLimit) begin
      error($sformatf(
            "%s: C waited %0d cycles behind the AXI %s, above %0d",
            what,
            waited,
            kind_name(
                kind
            ),
            WaitLimit
            ));
    end
  endtask

  function bit refreshing(lmf_env env, int subch, int rank);
    return env.backend[subch].in_refresh(rank, env.cycle());
  endfunction

  // A coherent WriteFull C to a bank of a rank that has just started a
  // refresh, so that C waits, then AXI reads of its line and partial AXI writes
  // to it. None of them may forward from C or merge into it.
  task stream_episode(lmf_env env, int subch);
    string what;
    int write_port = (read_port + 1 + $urandom_range(NumAxiPorts - 2)) % NumAxiPorts;
    int rank = $urandom_range(NumRanks - 1);
    int banks_per_rank = NumBanks / NumRanks;
    int target;
    longint unsigned line;
    coh_item_t item;
    int from;
    int coherent_index = -1;
    longint unsigned start = env.cycle();
    wr_admit_t coherent;
    longint unsigned waited;
    int met = 0;

    do target = rank * banks_per_rank + $urandom_range(banks_per_rank - 1); while (target == bank);
    line = gen.line_in_bank(subch, target);
    episodes[KindStream]++;
    what = $sformatf("%s stream episode %0d (subch %0d, line %0h)", name, episodes[KindStream],
                     subch, line);

    // Empty the reading port's queue, so that the stream's reads come next,
    // and wait for the rank's next refresh
    read_port_paused = 1;
    while (env.master[read_port].ar_queued + env.master[read_port].reads_outstanding > 0 &&
           env.cycle() - start < admit_limit) begin
      @(posedge env.sys.clk);
    end
    while (refreshing(
        env, subch, rank
    ) && env.cycle() - start < admit_limit) begin
      @(posedge env.sys.clk);
    end
    while (!refreshing(
        env, subch, rank
    ) && env.cycle() - start < admit_limit) begin
      @(posedge env.sys.clk);
    end
    if (!feeding) begin
      read_port_paused = 0;
      return;
    end
    from = monitor.admits.size();
    item.op = CohWriteFull;
    item.line = line_addr_t'(line);
    item.data = gen.random_data();
    item.mask = '1;
    item.no_credit = 0;
    home.queue.push_front(item);
    start = env.cycle();
    while (coherent_index < 0 && env.cycle() - start < admit_limit) begin
      @(posedge env.sys.clk);
      coherent_index = admission(from, int'(SourceCoh), line, 1);
    end
    if (coherent_index < 0) begin
      error($sformatf("%s: coherent WriteFull not admitted in %0d cycles", what, admit_limit));
      read_port_paused = 0;
      return;
    end

    // Send the reads at once, then the partial writes, so that the reads meet
    // C at the tail of its line
    for (int i = 0; i < stream_length; i++) begin
      axi_burst read = gen.single_line(line);
      read.id = AxiIdWidth'(8'h90 + i);
      read.qos = 4'd0;
      read.delay = 0;
      env.master[read_port].read(read);
    end
    env.wait_cycles(12);
    for (int i = 0; i < stream_length; i++) begin
      axi_burst write = gen.line_write(line, 0);
      write.id = AxiIdWidth'(8'h90 + i);
      write.delay = 0;
      env.master[write_port].write(write);
    end
    while (monitor.admits[coherent_index].pick_cycle == 0 && env.cycle() - start < pick_limit) begin
      @(posedge env.sys.clk);
    end
    read_port_paused = 0;
    coherent = monitor.admits[coherent_index];
    if (coherent.pick_cycle == 0) begin
      error($sformatf(
            "%s: C admitted at %0d not picked in %0d cycles", what, coherent.cycle, pick_limit));
      return;
    end

    // Check the stream requests admitted while C waited
    for (int i = coherent_index + 1; i < monitor.admits.size(); i++) begin
      wr_admit_t admit = monitor.admits[i];
      if (admit.line != line || admit.cycle >= coherent.pick_cycle) continue;
      met++;
      if (admit.forwarded && admit.target == coherent.entry) begin
        error($sformatf(
              "%s: read of port %0d admitted at %0d forwarded from C, which is marked",
              what,
              admit.source,
              admit.cycle
              ));
      end
      if (admit.merged && admit.target == coherent.entry) begin
        error($sformatf(
              "%s: write of port %0d admitted at %0d merged into C, which is marked",
              what,
              admit.source,
              admit.cycle
              ));
      end
    end
    waited = coherent.pick_cycle - coherent.cycle;
    $display(
        "[%0d] %s: C admitted at %0d picked at %0d, waited %0d cycles, %0d stream requests admitted meanwhile",
        env.cycle(), what, coherent.cycle, coherent.pick_cycle, waited, met);
    if (met > 0) effective[KindStream]++;
    if (waited > worst_marked[KindStream]) worst_marked[KindStream] = waited;
    if (waited > WaitLimit) begin
      error($sformatf(
            "%s: C waited %0d cycles beside the stream, above %0d", what, waited, WaitLimit));
    end
  endtask

  // Start episodes until 3,000 cycles before the traffic ends. The home node's
  // queue is emptied then, and a C still queued would be lost.
  task inject(lmf_env env);
    int count = 0;
    longint unsigned last_start;
    injecting = 1;
    while (!feeding) @(posedge env.sys.clk);
    last_start = env.cycle() + traffic_cycles - 3000;
    env.wait_cycles(episode_gap);
    while (feeding && env.cycle() < last_start) begin
      if (count % NumKinds == KindStream) stream_episode(env, (count / NumKinds) % NumSubch);
      else episode(env, count % NumKinds, (count / NumKinds) % NumSubch);
      count++;
      env.wait_cycles($urandom_range(episode_gap, episode_gap / 2));
    end
    injecting = 0;
  endtask

  virtual task coh_body(lmf_env env);
    fork
      inject(env);
    join_none
    super.coh_body(env);
    while (injecting) @(posedge env.sys.clk);

    // Report the episodes by kind
    for (int kind = 0; kind < NumKinds; kind++) begin
      string label = kind_name(kind);
      $display("%s: %s episodes: %0d, %0d of them effective, worst wait of C %0d cycles", name,
               label, episodes[kind], effective[kind], worst_marked[kind]);
      if (kind != KindStream) begin
        $display(
            "%s: the AXI %ss ahead of C picked from tiers urgent %0d, coherent %0d, row hit %0d, rest %0d",
            name, label, axi_tiers[kind][TierUrgent], axi_tiers[kind][TierCoh],
            axi_tiers[kind][TierHit], axi_tiers[kind][TierRest]);
      end
      if (effective[kind] < min_episodes) begin
        error($sformatf(
              "%s: only %0d effective %s episodes, expected %0d",
              name,
              effective[kind],
              label,
              min_episodes
              ));
      end
    end
  endtask
endclass
