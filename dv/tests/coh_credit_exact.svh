// Coherent write credits, one per request

class coh_credit_exact_test extends coh_test_base;
  localparam int HeldWrites = 10;
  localparam int PassingWrites = 48;
  localparam int HoldCycles = 300;
  localparam int Rounds = 3;
  localparam int MinEachOrder = 8;
  localparam int RankBanks = NumBanks / NumRanks;
  localparam int Never = 32'h7fff_ffff;

  bit streaming;

  // Write order seen on subchannel 0, by entry and by tag
  bit entry_coh_write[PoolEntries];
  bit entry_acked[PoolEntries];
  int tag_entry[1 << CohTagWidth];
  int picked_first;
  int acked_first;

  function new();
    name   = "coh_credit_exact";
    budget = 80000;
  endfunction

  // Count both orders of pick and WriteAck
  task observe(lmf_env env);
    foreach (tag_entry[tag]) tag_entry[tag] = -1;
    while (watching) begin
      @(negedge env.sys.clk);
      note_admit(env.events.admit_evt[0]);
      note_pick(env.events.pick_evt[0]);
      if (home.pins.rsp_valid === 1'b1 && home.pins.rsp.op == CohWriteAck) begin
        note_ack(int'(home.pins.rsp.tag));
      end
    end
  endtask

  function void note_admit(admit_evt_t admit);
    if (admit.valid !== 1'b1 || admit.source != SourceCoh || !admit.write || admit.merged) return;
    entry_coh_write[admit.entry] = 1;
    entry_acked[admit.entry] = 0;
    tag_entry[int'(admit.id)] = int'(admit.entry);
  endfunction

  function void note_pick(pick_evt_t pick);
    if (pick.valid !== 1'b1 || !entry_coh_write[pick.entry]) return;
    entry_coh_write[pick.entry] = 0;
    if (entry_acked[pick.entry]) acked_first++;
    else picked_first++;
  endfunction

  function void note_ack(int tag);
    int entry = tag_entry[tag];
    tag_entry[tag] = -1;
    if (entry >= 0 && entry_coh_write[entry]) entry_acked[entry] = 1;
  endfunction

  // Keep coherent reads of subchannel 1 queued so that ReadData fills the
  // response channel
  task stream_reads(lmf_env env);
    while (streaming) begin
      if (home.queued(1) < 6) home.read(line_in_subch(1));
      @(posedge env.sys.clk);
    end
  endtask

  function line_addr_t line_in_rank(int subch, int rank);
    return line_addr_t'(gen.line_in_bank(subch, rank * RankBanks + $urandom_range(RankBanks - 1)));
  endfunction

  task round(lmf_env env, int index);
    string what = $sformatf("%s round %0d", name, index);
    int before_picked = picked_first;
    int before_acked = acked_first;

    // Hold rank 0 of subchannel 0 in refresh and fill it with acknowledged writes
    env.backend[0].refresh_offset[0] = int'(env.cycle()) + 2;
    for (int i = 0; i < HeldWrites; i++) home.write_full(line_in_rank(0, 0), random_data());
    wait_answered(env, 0, 400, {what, " held writes"});
    $display("[%0d] %s: %0d writes acknowledged behind the refresh of rank 0, %0d credits held",
             env.cycle(), what, HeldWrites, home.credits[0]);

    // Writes to rank 1 are dispatched while their WriteAcks wait behind ReadData
    streaming = 1;
    fork
      stream_reads(env);
    join_none
    for (int i = 0; i < PassingWrites; i++) home.write_full(line_in_rank(0, 1), random_data());
    wait_answered(env, 0, HoldCycles, {what, " passing writes"});
    streaming = 0;
    $display("[%0d] %s: %0d picked before their WriteAck, %0d after", env.cycle(), what,
             picked_first - before_picked, acked_first - before_acked);
    if (env.backend[0].in_refresh(0, env.cycle()))
      cover_hit("coh_credit_exact_answered_in_refresh");
    finish(env, 4000, what);
  endtask

  virtual task coh_body(lmf_env env);
    wait_credits(env, 200, {name, " opening"});
    env.backend[0].refresh_period = 1 << 30;
    env.backend[0].refresh_length = HoldCycles;
    env.backend[0].refresh_offset[1] = Never;
    env.backend[1].latency_min = 2;
    env.backend[1].latency_max = 4;
    fork
      observe(env);
    join_none

    for (int index = 0; index < Rounds; index++) round(env, index);

    $display("[%0d] %s: %0d writes picked before their WriteAck, %0d acknowledged first",
             env.cycle(), name, picked_first, acked_first);
    if (picked_first < MinEachOrder || acked_first < MinEachOrder) begin
      error($sformatf(
            "%s: %0d writes picked first and %0d acknowledged first, each must reach %0d",
            name,
            picked_first,
            acked_first,
            MinEachOrder
            ));
    end
  endtask
endclass
