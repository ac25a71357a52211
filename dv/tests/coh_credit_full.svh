// Coherent write credits with the pool full

class coh_credit_full_test extends coh_test_base;
  localparam int CohReserve = 16;
  localparam int RtReserve = 1;
  localparam int BeReads = PoolEntries - CohReserve - RtReserve;
  localparam int AxiReads = BeReads + RtReserve;
  localparam int HeldWrites = CohReserve - 2;
  localparam int RankBanks = NumBanks / NumRanks;
  localparam int Rounds = 4;
  localparam int BurstLead = 4;
  localparam int RankLead = 60;
  localparam int LongHold = 4000;
  localparam int Never = 32'h7fff_ffff;
  localparam int NoWrite = -1;

  bit streaming;
  int stream_bank;

  // Pool entries of subchannel 0 from the admit and pick events
  bit live[PoolEntries];
  int live_count;

  // Coherent writes of subchannel 0 numbered at admission
  int serial_count;
  int entry_serial[PoolEntries];
  int tag_serial[1 << CohTagWidth];
  bit tag_read[1 << CohTagWidth];
  bit picked[int];
  bit acked[int];
  longint unsigned due;

  // First and last write of the round, known by their lines
  line_addr_t first_line;
  line_addr_t last_line;
  int first_entry;
  int last_entry;
  int last_serial;
  bit last_filled_pool;
  longint unsigned last_admitted_at;
  longint unsigned last_picked_at;
  longint unsigned last_acked_at;

  // Rounds that reached each step
  int first_in_entry_zero;
  int pool_filled_by_last;
  int last_picked_first;
  int reached;

  function new();
    name   = "coh_credit_full";
    budget = 60000;
  endfunction

  // Follow subchannel 0 after the bench has sampled the coherent pins
  task observe(lmf_env env);
    foreach (tag_serial[tag]) tag_serial[tag] = NoWrite;
    foreach (entry_serial[entry]) entry_serial[entry] = NoWrite;
    while (watching) begin
      @(negedge env.sys.clk);
      #1;
      note_admit(env.events.admit_evt[0], env.cycle());
      note_pick(env.events.pick_evt[0], env.cycle());
      if (home.pins.rsp_valid === 1'b1) note_response(home.pins.rsp, env.cycle());
      check_grants();
    end
  endtask

  // An entry taken here is in use now, and one picked here is freed at the next edge
  function void note_admit(admit_evt_t admit, longint unsigned now);
    int tag;
    if (admit.valid !== 1'b1) return;
    if (!admit.merged) begin
      live[admit.entry] = 1;
      live_count++;
    end
    if (admit.source != SourceCoh) return;
    tag = int'(admit.id);
    tag_read[tag] = !admit.write;
    if (!admit.write) return;
    tag_serial[tag] = serial_count;
    picked[serial_count] = admit.merged;
    acked[serial_count] = 0;
    if (!admit.merged) entry_serial[admit.entry] = serial_count;
    if (admit.line == first_line) first_entry = int'(admit.entry);
    if (admit.line == last_line) begin
      last_entry = int'(admit.entry);
      last_serial = serial_count;
      last_admitted_at = now;
      last_filled_pool = live_count == PoolEntries;
    end
    serial_count++;
  endfunction

  function void note_pick(pick_evt_t pick, longint unsigned now);
    int serial;
    if (pick.valid !== 1'b1) return;
    if (live[pick.entry]) live_count--;
    live[pick.entry] = 0;
    serial = entry_serial[pick.entry];
    if (serial == NoWrite) return;
    entry_serial[pick.entry] = NoWrite;
    picked[serial] = 1;
    if (acked[serial]) due++;
    if (serial == last_serial) last_picked_at = now;
  endfunction

  function void note_response(coh_rsp_t rsp, longint unsigned now);
    int tag = int'(rsp.tag);
    int serial = tag_serial[tag];
    if (rsp.op == CohReadData) begin
      if (tag_read[tag]) due++;
      tag_read[tag] = 0;
      return;
    end
    if (serial == NoWrite) return;
    tag_serial[tag] = NoWrite;
    if (acked[serial]) error($sformatf("%s: second WriteAck for tag %0h", name, tag));
    acked[serial] = 1;
    if (picked[serial]) due++;
    if (serial == last_serial) last_acked_at = now;
  endfunction

  // Check that no grant of subchannel 0 runs ahead of the credits due and returned
  function void check_grants();
    longint unsigned allowed = longint'(home.credits_total) + due + home.returned[0];
    if (home.granted[0] > allowed) begin
      error($sformatf(
            "%s: subch 0 granted %0d credits, %0d due by the credit rule",
            name,
            home.granted[0],
            allowed
            ));
    end
  endfunction

  // Keep coherent reads of subchannel 1 queued so that ReadData delays the WriteAcks
  task stream_reads(lmf_env env);
    while (streaming) begin
      if (home.queued(1) < 12) begin
        home.read(line_addr_t'(gen.line_in_bank(1, stream_bank)));
        stream_bank = (stream_bank + 1) % NumBanks;
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Reserve every AXI entry for reads, so that 48 reads and 16 coherent requests fill the pool
  task program_reserves(lmf_env env);
    bit reached_idle;
    quiesce_and_idle(env, csr, 2000, {name, " quiesce"}, reached_idle);
    if (!reached_idle) return;
    csr.write(env, 12'h140, {8'd0, 8'(BeReads), 8'(RtReserve), 8'(CohReserve)});
    csr.check_config(env, "after programming the reserves");
    csr.write(env, CsrCtrl, 32'h0);
    wait_credits(env, 200, {name, " after quiesce"});
  endtask

  // Wait for subchannel 0 to hold a number of entries
  task wait_live(lmf_env env, int count, int limit, string what);
    longint unsigned start = env.cycle();
    while (live_count < count && env.cycle() - start < limit) @(posedge env.sys.clk);
    $display("[%0d] %s: %0d entries live in subch 0", env.cycle(), what, live_count);
    if (live_count < count)
      error($sformatf("%s: %0d of %0d entries live", what, live_count, count));
  endtask

  task round(lmf_env env, int index);
    string what = $sformatf("%s round %0d", name, index);
    int first_bank = RankBanks + $urandom_range(RankBanks - 1);
    int last_bank = RankBanks + (first_bank + $urandom_range(1, RankBanks - 1)) % RankBanks;
    int hold;

    first_line = line_addr_t'(gen.line_in_bank(0, first_bank));
    last_line = line_addr_t'(gen.line_in_bank(0, last_bank));
    first_entry = -1;
    last_entry = -1;
    last_serial = NoWrite;
    last_filled_pool = 0;
    last_picked_at = 0;
    last_acked_at = 0;

    // Refresh rank 1 of subchannel 0 and, a little later, rank 0. Subchannel 1
    // collects its coherent reads in refresh meanwhile.
    env.backend[0].refresh_length = LongHold;
    env.backend[1].refresh_length = LongHold;
    env.backend[0].refresh_offset[1] = int'(env.cycle()) + 2;
    env.backend[0].refresh_offset[0] = int'(env.cycle()) + 2 + RankLead;
    env.backend[1].refresh_offset[0] = int'(env.cycle()) + 2;
    env.backend[1].refresh_offset[1] = int'(env.cycle()) + 2;
    streaming = 1;
    fork
      stream_reads(env);
    join_none
    env.wait_cycles(4);

    // Send the first write, which takes entry 0 of the empty pool and waits in rank 1
    home.write_full(first_line, random_data());
    env.wait_cycles(RankLead + 4);
    if (first_entry == 0) first_in_entry_zero++;

    // Spend the other credits on rank 0, then queue the last write behind the
    // first one's credit. The held read keeps its tag until rank 0 leaves
    // refresh, so the last write cannot take the tag of the request before it.
    for (int i = 0; i < HeldWrites; i++) begin
      home.write_full(line_addr_t'(gen.line_in_bank(0, $urandom_range(RankBanks - 1))),
                      random_data());
    end
    home.read(line_addr_t'(gen.line_in_bank(0, $urandom_range(RankBanks - 1))));
    home.write_full(last_line, random_data());
    wait_live(env, 2 + HeldWrites, 200, {what, " held requests"});

    // Fill the AXI part of the pool with reads to rank 0, three per bank and the first real time
    for (int i = 0; i < AxiReads; i++) begin
      int port = i % NumAxiPorts;
      axi_burst b = gen.single_line(gen.line_in_bank(0, i % RankBanks));
      b.id = AxiIdWidth'(i / NumAxiPorts);
      b.qos = (i == 0) ? 4'hf : 4'h0;
      b.delay = 0;
      env.master[port].read(b);
    end
    wait_live(env, PoolEntries, 600, {what, " reads"});

    // End the refresh of rank 1 now. Subchannel 1 leaves refresh a few cycles
    // earlier, so that its burst of ReadData holds back the last write's
    // WriteAck until the 8-cycle bound. Rank 0 stays in refresh RankLead cycles
    // longer, so nothing but the two writes of rank 1 can be picked.
    hold = int'(env.cycle()) - env.backend[0].refresh_offset[1] + 2;
    env.backend[0].refresh_length = hold;
    env.backend[1].refresh_length = hold - BurstLead;
    wait_answered(env, 0, 1000, what);
    streaming = 0;
    foreach (env.backend[subch]) begin
      env.backend[subch].refresh_offset[0] = Never;
      env.backend[subch].refresh_offset[1] = Never;
    end
    finish(env, 4000, what);

    $display(
        "[%0d] %s: first write in entry %0d, last write in entry %0d with the pool %s, admitted at %0d, picked at %0d, acked at %0d",
        env.cycle(), what, first_entry, last_entry, last_filled_pool ? "full" : "not full",
        last_admitted_at, last_picked_at, last_acked_at);
    if (last_entry == 0 && last_filled_pool) pool_filled_by_last++;
    if (last_picked_at != 0 && last_picked_at < last_acked_at) last_picked_first++;
    if (first_entry == 0 && last_entry == 0 && last_filled_pool && last_picked_at != 0 &&
        last_picked_at < last_acked_at)
      reached++;
  endtask

  virtual task coh_body(lmf_env env);
    fork
      observe(env);
    join_none
    program_reserves(env);
    env.backend[0].refresh_period = 1 << 30;
    env.backend[1].refresh_period = 1 << 30;
    env.backend[1].latency_min = 2;
    env.backend[1].latency_max = 2;

    for (int index = 0; index < Rounds; index++) round(env, index);

    $display(
        "[%0d] %s: of %0d rounds, first write in entry 0 in %0d, pool filled by the last write in %0d, last write picked before its WriteAck in %0d, all three in %0d",
        env.cycle(), name, Rounds, first_in_entry_zero, pool_filled_by_last, last_picked_first,
        reached);
    $display("[%0d] %s: subch 0 granted %0d credits, %0d at opening, %0d due and %0d returned",
             env.cycle(), name, home.granted[0], home.credits_total, due, home.returned[0]);
    if (home.granted[0] != longint'(home.credits_total) + due + home.returned[0]) begin
      error($sformatf(
            "%s: subch 0 granted %0d credits, expected %0d at opening, %0d due and %0d returned",
            name,
            home.granted[0],
            home.credits_total,
            due,
            home.returned[0]
            ));
    end
    if (reached != Rounds) begin
      error($sformatf(
            "%s: the last write filled the pool in entry 0 and was picked before its WriteAck in %0d of %0d rounds",
            name,
            reached,
            Rounds
            ));
    end
  endtask
endclass
