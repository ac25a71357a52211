// Coherent tag reuse behind a held write

class coh_tag_reuse_test extends coh_test_base;
  localparam int ReusedTag = 'hC5;
  localparam int FirstHold = 12;
  localparam int LastHold = 32;
  localparam int MaxPasses = 12;
  localparam int MinReusedWhileHeld = 8;
  localparam int StreamLead = 40;
  localparam int RankBanks = NumBanks / NumRanks;
  localparam int Never = 32'h7fff_ffff;
  localparam int NoWrite = -1;

  // Coherent writes numbered at admission, with their entry, pick and WriteAck
  int serial_count;
  int entry_serial[NumSubch][PoolEntries];
  int tag_serial[1 << CohTagWidth];
  int tag_subch[1 << CohTagWidth];
  bit tag_read[1 << CohTagWidth];
  bit picked[int];
  bit acked[int];

  // Credits due by the credit rule, per subchannel
  longint unsigned due[NumSubch];

  // Held write of the round: acknowledged, reused and picked in that order
  int held_serial;
  bit held_reused;
  longint unsigned held_acked_at;
  longint unsigned held_picked_at;
  longint unsigned reuse_picked_at;
  longint unsigned reuse_acked_at;
  int acked_before_pick;
  int reused_while_held;
  int crossings;
  bit streaming;

  function new();
    name   = "coh_tag_reuse";
    budget = 60000;
  endfunction

  // Follow every coherent request to the cycle its credit falls due. Sample
  // after the bench has copied the coherent pins at this falling edge.
  task observe(lmf_env env);
    foreach (tag_serial[tag]) tag_serial[tag] = NoWrite;
    foreach (entry_serial[subch, entry]) entry_serial[subch][entry] = NoWrite;
    while (watching) begin
      @(negedge env.sys.clk);
      #1;
      for (int subch = 0; subch < NumSubch; subch++) begin
        note_admit(subch, env.events.admit_evt[subch]);
        note_pick(subch, env.events.pick_evt[subch], env.cycle());
      end
      if (home.pins.rsp_valid === 1'b1) note_response(home.pins.rsp, env.cycle());
      note_crossing(env.cycle());
      check_grants();
    end
  endtask

  function void note_admit(int subch, admit_evt_t admit);
    int tag;
    if (admit.valid !== 1'b1 || admit.source != SourceCoh) return;
    tag = int'(admit.id);
    tag_subch[tag] = subch;
    tag_read[tag] = !admit.write;
    if (!admit.write) return;
    tag_serial[tag] = serial_count;
    picked[serial_count] = admit.merged;
    acked[serial_count] = 0;
    if (!admit.merged) entry_serial[subch][admit.entry] = serial_count;
    if (tag == ReusedTag && held_serial != NoWrite && !picked[held_serial]) held_reused = 1;
    serial_count++;
  endfunction

  function void note_pick(int subch, pick_evt_t pick, longint unsigned now);
    int serial;
    if (pick.valid !== 1'b1) return;
    serial = entry_serial[subch][pick.entry];
    if (serial == NoWrite) return;
    entry_serial[subch][pick.entry] = NoWrite;
    picked[serial] = 1;
    if (acked[serial]) due[subch]++;
    if (held_serial != NoWrite && serial == held_serial + 1) reuse_picked_at = now;
    if (serial == held_serial) begin
      held_picked_at = now;
      if (acked[serial]) acked_before_pick++;
      if (held_reused) reused_while_held++;
    end
  endfunction

  function void note_response(coh_rsp_t rsp, longint unsigned now);
    int tag = int'(rsp.tag);
    int serial = tag_serial[tag];
    int subch = tag_subch[tag];
    if (rsp.op == CohReadData) begin
      if (!tag_read[tag]) error($sformatf("%s: ReadData for tag %0h, not a read", name, tag));
      due[subch]++;
      return;
    end
    if (serial == NoWrite) begin
      error($sformatf("%s: WriteAck for tag %0h, no write admitted", name, tag));
      return;
    end
    tag_serial[tag] = NoWrite;
    acked[serial]   = 1;
    if (picked[serial]) due[subch]++;
    if (serial == held_serial) held_acked_at = now;
    if (held_serial != NoWrite && serial == held_serial + 1) reuse_acked_at = now;
  endfunction

  // Count held writes whose pick meets, in the credit unit, the WriteAck of the
  // write that reused their tag, that write being picked earlier. The unit
  // registers a pick one cycle after pick_evt and a WriteAck in the cycle it
  // reaches the pins.
  function void note_crossing(longint unsigned now);
    if (held_serial == NoWrite || reuse_acked_at != now || held_picked_at + 1 != now) return;
    if (reuse_picked_at < held_picked_at) begin
      crossings++;
      cover_hit("coh_tag_reuse_crossing");
    end
  endfunction

  // Grants never run ahead of the credits due and returned
  function void check_grants();
    for (int subch = 0; subch < NumSubch; subch++) begin
      longint unsigned allowed = longint'(home.credits_total) + due[subch] + home.returned[subch];
      if (home.granted[subch] > allowed) begin
        error($sformatf(
              "%s: subch %0d granted %0d credits, %0d due by the credit rule",
              name,
              subch,
              home.granted[subch],
              allowed
              ));
      end
    end
  endfunction

  function line_addr_t line_in_rank(int subch, int rank);
    return line_addr_t'(gen.line_in_bank(subch, rank * RankBanks + $urandom_range(RankBanks - 1)));
  endfunction

  // Keep coherent reads of subchannel 1 queued so that ReadData delays the
  // WriteAcks and the reused tag's write is picked before its WriteAck
  task stream_reads(lmf_env env);
    while (streaming) begin
      if (home.queued(1) < 12) home.read(line_in_subch(1));
      @(posedge env.sys.clk);
    end
  endtask

  // Wait for the write to the refreshing rank to be admitted
  task wait_held(lmf_env env, string what);
    longint unsigned start = env.cycle();
    while (held_serial == NoWrite && env.cycle() - start < 200) begin
      @(negedge env.sys.clk);
      if (tag_serial[ReusedTag] != NoWrite) held_serial = tag_serial[ReusedTag];
    end
    if (held_serial == NoWrite) error($sformatf("%s: held write not admitted", what));
  endtask

  task round(lmf_env env, int hold);
    string what = $sformatf("%s hold %0d", name, hold);
    line_addr_t held_line = line_in_rank(0, 0);
    line_addr_t passing_line = line_in_rank(0, 1);
    int reused_earlier = reused_while_held;

    // Fill the response channel with ReadData of subchannel 1
    streaming = 1;
    fork
      stream_reads(env);
    join_none
    env.wait_cycles(StreamLead);

    // Refresh rank 0 and send it a WritePartial
    env.backend[0].refresh_length = hold;
    env.backend[0].refresh_offset[0] = int'(env.cycle()) + 2;
    held_serial = NoWrite;
    held_reused = 0;
    held_picked_at = 0;
    reuse_picked_at = 0;
    reuse_acked_at = 0;
    home.write_partial(held_line, random_data(), random_mask());
    wait_held(env, what);

    // Reuse its tag at once for a WriteFull to rank 1, then for a read of the held line
    home.write_full(passing_line, random_data());
    home.read(held_line);
    wait_answered(env, 0, 400, what);
    streaming = 0;
    finish(env, 2000, what);
    $display(
        "[%0d] %s: held write acked at %0d and picked at %0d, reused tag picked at %0d and acked at %0d",
        env.cycle(), what, held_acked_at, held_picked_at, reuse_picked_at, reuse_acked_at);

    if (reused_while_held != reused_earlier) cover_hit("coh_tag_reused_while_held");
  endtask

  virtual task coh_body(lmf_env env);
    wait_credits(env, 200, {name, " opening"});
    env.backend[0].refresh_period = 1 << 30;
    env.backend[0].refresh_offset[0] = Never;
    env.backend[0].refresh_offset[1] = Never;
    env.backend[1].latency_min = 2;
    env.backend[1].latency_max = 4;
    home.fixed_tag[0] = ReusedTag;
    fork
      observe(env);
    join_none

    // Sweep the refresh length so that the held write's pick meets the
    // WriteAck of the write that reused its tag. The meeting depends on the
    // ReadData ahead of the WriteAck, so sweep again until it has been seen.
    for (int pass = 0; pass < MaxPasses; pass++) begin
      for (int hold = FirstHold; hold <= LastHold; hold++) round(env, hold);
      if (crossings > 0 && reused_while_held >= MinReusedWhileHeld) break;
    end
    home.fixed_tag[0] = -1;

    for (int subch = 0; subch < NumSubch; subch++) begin
      longint unsigned expected = longint'(home.credits_total) + due[subch] + home.returned[subch];
      $display("[%0d] %s: subch %0d granted %0d credits, %0d at opening and %0d due", env.cycle(),
               name, subch, home.granted[subch], home.credits_total, due[subch]);
      if (home.granted[subch] != expected) begin
        error($sformatf(
              "%s: subch %0d granted %0d credits, expected %0d",
              name,
              subch,
              home.granted[subch],
              expected
              ));
      end
    end
    $display(
        "[%0d] %s: %0d held writes acknowledged before their pick, %0d of them reused, %0d picked with the reuse's WriteAck",
        env.cycle(), name, acked_before_pick, reused_while_held, crossings);
    if (reused_while_held < MinReusedWhileHeld || crossings == 0) begin
      error($sformatf(
            "%s: tag reused while its write was held in %0d rounds (at least %0d), held pick with the reuse's WriteAck in %0d (at least one)",
            name,
            reused_while_held,
            MinReusedWhileHeld,
            crossings
            ));
    end
  endtask
endclass
