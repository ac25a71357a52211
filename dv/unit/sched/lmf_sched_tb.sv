// Scheduler unit testbench

module lmf_sched_tb #(
    parameter bit MinBuild = 1'b0
);
  import lmf_pkg::*;
  import lmf_sched_ref_pkg::*;

  localparam lmf_cfg_t Cfg = MinBuild ? LmfCfgMin : LmfCfgDefault;
  localparam int unsigned Subch = 1;
  localparam int Entries = PoolEntries;
  localparam int ErrorLimit = 10;

  logic                          clk;
  logic                          rst_n;
  sched_regs_t                   sched_regs;
  alloc_t                        alloc;
  logic        [PoolEntries-1:0] blocked;
  logic        [PoolEntries-1:0] pinned;
  logic        [PoolEntries-1:0] merge_pending;
  logic        [PoolEntries-1:0] data_complete;
  logic        [PoolEntries-1:0] entry_bank_ready;
  logic        [PoolEntries-1:0] entry_row_hit;
  logic        [PoolEntries-1:0] entry_last;
  logic        [PoolEntries-1:0] qos_urgent;
  logic        [PoolEntries-1:0] marked;
  logic        [   EntryWidth:0] raw_blocked_reads;
  logic        [PoolEntries-1:0] entry_due;
  logic        [PoolEntries-1:0] entry_admitted_due;
  logic        [NumBankSets-1:0] lookup_set;
  logic                          be_open;
  logic                          be_cmd_credit;
  logic                          fwd_credit_return;
  pick_t                         pick_now;
  pick_t                         pick;
  logic        [PoolEntries-1:0] select_candidate;
  logic        [PoolEntries-1:0] starve_urgent;
  logic                          wbuf_rd_valid;
  entry_t                        wbuf_rd_entry;
  line_data_t                    wbuf_rd_data;
  line_mask_t                    wbuf_rd_mask;
  logic                          be_cmd_valid;
  be_cmd_t                       be_cmd;
  logic                          fwd_valid;
  rob_line_t                     fwd_line;
  line_data_t                    fwd_data;
  pick_evt_t                     pick_evt;
  mode_e                         mode;
  logic                          empty;
  logic        [NumBankSets-1:0] set_idle;

  lmf_sched #(
      .Cfg  (Cfg),
      .Subch(Subch)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .sched_regs        (sched_regs),
      .alloc             (alloc),
      .blocked           (blocked),
      .pinned            (pinned),
      .merge_pending     (merge_pending),
      .data_complete     (data_complete),
      .entry_bank_ready  (entry_bank_ready),
      .entry_row_hit     (entry_row_hit),
      .entry_last        (entry_last),
      .qos_urgent        (qos_urgent),
      .marked            (marked),
      .raw_blocked_reads (raw_blocked_reads),
      .entry_due         (entry_due),
      .entry_admitted_due(entry_admitted_due),
      .bank_hold         ('0),
      .lookup_set        (lookup_set),
      .be_open           (be_open),
      .be_cmd_credit     (be_cmd_credit),
      .fwd_credit_return (fwd_credit_return),
      .pick              (pick),
      .select_candidate  (select_candidate),
      .starve_urgent     (starve_urgent),
      .wbuf_rd_valid     (wbuf_rd_valid),
      .wbuf_rd_entry     (wbuf_rd_entry),
      .wbuf_rd_data      (wbuf_rd_data),
      .wbuf_rd_mask      (wbuf_rd_mask),
      .be_cmd_valid      (be_cmd_valid),
      .be_cmd            (be_cmd),
      .fwd_valid         (fwd_valid),
      .fwd_line          (fwd_line),
      .fwd_data          (fwd_data),
      .pick_evt          (pick_evt),
      .mode              (mode),
      .empty             (empty),
      .set_idle          (set_idle)
  );

  // The select result has no port, so the bench compares it inside the design
  assign pick_now = dut.pick_now;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Reference and scoreboard state
  lmf_sched_ref                   model;
  longint                         cycle;
  int                             errors;
  int                             checks;
  ref_pick_t                      previous_pick;
  logic                           previous_last_to_bank;

  // Admission stand-in: entries the testbench may allocate next
  bit                             in_use                  [    Entries];
  bit                             entry_is_write          [    Entries];
  int                             entry_bank              [    Entries];
  longint                         entry_alloc_cycle       [    Entries];
  int                             entry_tag               [    Entries];
  bit                             entry_forwarded         [    Entries];
  int                             entry_target            [    Entries];
  logic         [PoolEntries-1:0] random_pins;

  // Admission's lookup, one cycle ahead of the allocation it leads to
  alloc_t                         planned;
  bit                             alloc_in_flight;
  logic         [NumBankSets-1:0] extra_lookup;

  // Bank-tracking stand-in: registered due level of each set and the admitted-while-due bits
  bit                             due_level               [NumBankSets];
  bit                             due_now                 [NumBankSets];
  bit                             admitted_bit            [    Entries];
  int                             due_rise_rate;
  int                             due_fall_rate;

  // Back-end and forward-buffer stand-ins
  longint                         credit_due              [          $];
  longint                         fwd_due                 [          $];
  int                             be_latency_max;

  // Traffic knobs, in percent
  int                             alloc_rate;
  int                             write_share;
  int                             forward_share;
  int                             coherent_share;
  int                             flip_rate;
  int                             bank_span;
  bit                             traffic_on;
  bit                             drain;

  // Entry the directed phase wants allocated next cycle
  bit                             directed_alloc;
  int                             directed_bank;
  bit                             directed_write;
  bit                             directed_hit;
  bit                             directed_ready;
  bit                             directed_blocked;
  bit                             directed_qos;
  bit                             directed_forwarded;
  int                             directed_target;
  class_e                         directed_class;
  int                             directed_entry;

  // Outputs seen at the last check, for the directed phases
  ref_pick_t                      seen_pick;
  longint                         seen_cycle;
  mode_e                          seen_mode;
  logic                           seen_be_cmd_valid;
  logic                           seen_fwd_valid;
  logic         [PoolEntries-1:0] seen_starve_urgent;
  logic         [NumBankSets-1:0] set_idle_log            [longint];
  longint                         entry_pick_cycle        [    Entries];
  tier_e                          entry_pick_tier         [    Entries];
  mode_e                          entry_pick_mode         [    Entries];
  int                             total_picks;
  bit                             stray_pulses;

  // Coverage of the random phases
  int                             tier_picks              [          4];
  int                             forward_picks;
  int                             marked_picks;
  int                             write_picks_total;
  int                             mode_switches;
  int                             credit_stalls;
  int                             fallback_total;

  // Coverage of the due holds in the random phases
  bit                             was_held                [    Entries];
  int                             held_entry_cycles;
  int                             held_miss_cycles;
  int                             held_late_hit_cycles;
  int                             held_blocked_hit_cycles;
  int                             held_kind_hit_cycles;
  int                             exempt_hit_picks;
  int                             held_urgent_picks;
  int                             due_coherent_picks;
  int                             due_marked_picks;
  int                             due_forwarded_picks;
  int                             due_qos_picks;
  int                             unaware_due_picks;
  int                             idle_with_held_cycles;
  int                             set_idle_rises;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) begin
      $display("sched_tb: stopping after %0d errors", errors);
      $display("sched_tb: 0 passed, 1 failed");
      $finish;
    end
  endfunction

  function automatic dram_addr_t address_in_bank(int bank);
    dram_addr_t address;
    address.rank       = RankWidth'(bank / (NumBankGroups * NumBanksPerGroup));
    address.bank_group = BankGroupWidth'((bank / NumBanksPerGroup) % NumBankGroups);
    address.bank       = BankWidth'(bank % NumBanksPerGroup);
    address.row        = RowWidth'($urandom);
    address.column     = ColumnWidth'($urandom);
    return address;
  endfunction

  // An entry picked in cycle P is free to admission from P+2 and allocated in P+3 at the earliest.
  // The allocation is presented the given number of cycles after this one.
  function automatic int free_entry(int delay);
    int candidates[$];
    for (int e = 0; e < Entries; e++) begin
      if (!in_use[e] && cycle + delay >= entry_pick_cycle[e] + 3) candidates.push_back(e);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int any_write_entry();
    int candidates[$];
    for (int e = 0; e < Entries; e++) if (in_use[e] && entry_is_write[e]) candidates.push_back(e);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Gather this cycle's inputs for the reference
  function automatic void sample_inputs(output ref_inputs_t in);
    in.alloc_valid     = alloc.valid;
    in.alloc_merged    = alloc.merged;
    in.alloc_entry     = int'(alloc.entry);
    in.alloc_write     = alloc.req.write;
    in.alloc_forwarded = alloc.forwarded;
    in.alloc_target    = int'(alloc.target);
    in.alloc_cls       = alloc.req.cls;
    in.alloc_dram      = alloc.req.dram;
    in.alloc_rob_line  = int'(alloc.rob_line);
    for (int e = 0; e < Entries; e++) begin
      in.blocked[e]       = blocked[e];
      in.pinned[e]        = pinned[e];
      in.merge_pending[e] = merge_pending[e];
      in.data_complete[e] = data_complete[e];
      in.bank_ready[e]    = entry_bank_ready[e];
      in.row_hit[e]       = entry_row_hit[e];
      in.qos_urgent[e]    = qos_urgent[e];
      in.marked[e]        = marked[e];
      in.due[e]           = entry_due[e];
      in.admitted_due[e]  = entry_admitted_due[e];
    end
    for (int set = 0; set < NumBankSets; set++) in.lookup_set[set] = lookup_set[set];
    in.raw_blocked_reads = int'(raw_blocked_reads);
    in.be_open           = be_open;
    in.be_cmd_credit     = be_cmd_credit;
    in.fwd_credit_return = fwd_credit_return;
  endfunction

  // Compare the select result and the registered outputs with the reference
  task automatic check_cycle();
    ref_inputs_t in;
    ref_pick_t   expected;
    ref_pick_t   actual;
    bit          alloc_pending;

    sample_inputs(in);
    model.qualify(in);
    expected            = model.select(cycle, in);

    actual.valid        = pick_now.valid;
    actual.entry        = int'(pick_now.entry);
    actual.write        = pick_now.write;
    actual.forwarded    = pick_now.forwarded;
    actual.source_entry = int'(pick_now.source_entry);
    actual.bank         = int'(pick_now.bank);
    actual.tier         = pick_now.tier;
    actual.mode         = pick_now.mode;
    checks++;

    if (expected.valid != actual.valid) begin
      fail($sformatf(
           "pick valid %0d, reference %0d (entry %0d tier %s)",
           actual.valid,
           expected.valid,
           expected.valid ? expected.entry : actual.entry,
           expected.valid ? expected.tier.name() : actual.tier.name()
           ));
    end else if (expected.valid && (expected.entry != actual.entry ||
                 expected.tier != actual.tier || expected.write != actual.write ||
                 expected.forwarded != actual.forwarded || expected.bank != actual.bank ||
                 expected.mode != actual.mode ||
                 (expected.forwarded && expected.source_entry != actual.source_entry))) begin
      fail($sformatf(
           "picked entry %0d tier %s, reference entry %0d tier %s",
           actual.entry,
           actual.tier.name(),
           expected.entry,
           expected.tier.name()
           ));
    end

    // Write-buffer read address, driven by the select stage
    if (wbuf_rd_valid != (actual.valid && (actual.write || actual.forwarded))) begin
      fail($sformatf("write-buffer read valid %0d with pick %0d", wbuf_rd_valid, actual.valid));
    end else if (wbuf_rd_valid &&
                 int'(wbuf_rd_entry) != (actual.forwarded ? actual.source_entry : actual.entry)) begin
      fail($sformatf(
           "write-buffer read of line %0d for pick of entry %0d", wbuf_rd_entry, actual.entry));
    end

    // Candidates: every pick is one, and every candidate qualified two cycles ago
    if (actual.valid && !select_candidate[actual.entry]) begin
      fail($sformatf("entry %0d picked without being a select candidate", actual.entry));
    end
    for (int e = 0; e < Entries; e++) begin
      if (select_candidate[e] && !model.elig_history[0][e]) begin
        fail($sformatf("entry %0d is a select candidate without qualifying", e));
      end
    end

    // Mode and starvation outputs
    if (mode != model.mode)
      fail($sformatf("mode %s, reference %s", mode.name(), model.mode.name()));
    for (int e = 0; e < Entries; e++) begin
      bit want = model.valid[e] && !model.forwarded[e] &&
          model.starve[e] >= int'(sched_regs.starve_threshold);
      if (starve_urgent[e] != want) begin
        fail($sformatf("starve_urgent[%0d] %0d, reference %0d", e, starve_urgent[e], want));
      end
    end

    // Dispatch register and forward path from last cycle's pick
    if (be_cmd_valid != (previous_pick.valid && !previous_pick.forwarded)) begin
      fail($sformatf("be_cmd_valid %0d after pick %0d", be_cmd_valid, previous_pick.valid));
    end else if (be_cmd_valid) begin
      int e = previous_pick.entry;
      int want_tag = previous_pick.write ? 0 : (int'(Subch) << RobLineWidth) | entry_tag[e];
      if (be_cmd.write != previous_pick.write || be_cmd.dram != model.dram[e] ||
          int'(be_cmd.tag) != want_tag || be_cmd.last_to_bank != previous_last_to_bank ||
          be_cmd.urgent != (previous_pick.tier == TierUrgent) || be_cmd.data != wbuf_rd_data ||
          be_cmd.mask != wbuf_rd_mask) begin
        fail($sformatf("back-end command for entry %0d carries the wrong fields", e));
      end
    end
    if (fwd_valid != (previous_pick.valid && previous_pick.forwarded)) begin
      fail($sformatf("fwd_valid %0d after pick %0d", fwd_valid, previous_pick.valid));
    end else if (fwd_valid && (int'(fwd_line) != entry_tag[previous_pick.entry] ||
                               fwd_data != wbuf_rd_data)) begin
      fail("forward line or data wrong");
    end
    if (pick_evt.valid != previous_pick.valid || (previous_pick.valid &&
        (int'(pick_evt.entry) != previous_pick.entry || pick_evt.tier != previous_pick.tier ||
         pick_evt.forwarded != previous_pick.forwarded || pick_evt.mode != previous_pick.mode))) begin
      fail("pick event does not mirror the last pick");
    end

    // Empty: no entry, none arriving, every forward credit home
    alloc_pending = alloc.valid && !alloc.merged;
    if (empty != (!model.any_valid() && !alloc_pending &&
                  model.fwd_credits == int'(Cfg.fwd_buffer_lines))) begin
      fail($sformatf("empty %0d disagrees", empty));
    end

    // Set idle flags from last cycle's lookups and counting entries
    for (int set = 0; set < NumBankSets; set++) begin
      if (set_idle[set] !== model.set_idle[set]) begin
        fail($sformatf("set_idle[%0d] %b, reference %0d", set, set_idle[set], model.set_idle[set]));
      end
    end
    set_idle_log[cycle] = set_idle;
    if (traffic_on) count_due_cases(in, actual);

    // Advance with the design's pick so that the stand-ins stay in step
    seen_pick          = actual;
    seen_cycle         = cycle;
    seen_mode          = mode;
    seen_be_cmd_valid  = be_cmd_valid;
    seen_fwd_valid     = fwd_valid;
    seen_starve_urgent = starve_urgent;
    model.advance(cycle, in, seen_pick);
    previous_pick = seen_pick;
    previous_last_to_bank = actual.valid && entry_last[actual.entry];
    if (traffic_on && seen_pick.valid) begin
      tier_picks[seen_pick.tier]++;
      if (seen_pick.forwarded) forward_picks++;
      if (seen_pick.tier == TierCoh && model.cls[seen_pick.entry] != ClassCoh) marked_picks++;
      if (seen_pick.write) write_picks_total++;
    end
    if (traffic_on && model.mode != seen_mode) mode_switches++;
    if (traffic_on && model.be_credits == 0) credit_stalls++;
    if (seen_pick.valid) begin
      in_use[seen_pick.entry] = 0;
      entry_pick_cycle[seen_pick.entry] = cycle;
      entry_pick_tier[seen_pick.entry] = seen_pick.tier;
      entry_pick_mode[seen_pick.entry] = seen_pick.mode;
      total_picks++;
    end
    if (alloc_pending) begin
      entry_tag[alloc.entry] = int'(alloc.rob_line);
    end
  endtask

  // Sticky per-entry state that changes now and then
  task automatic churn_entry_state();
    for (int e = 0; e < Entries; e++) begin
      if (chance(flip_rate)) blocked[e] <= chance(25);
      if (chance(flip_rate)) random_pins[e] = chance(8);
      if (chance(flip_rate)) merge_pending[e] <= chance(8);
      if (chance(flip_rate)) data_complete[e] <= chance(75);
      if (chance(flip_rate)) entry_bank_ready[e] <= chance(65);
      if (chance(flip_rate)) entry_row_hit[e] <= chance(40);
      if (chance(flip_rate)) qos_urgent[e] <= chance(3);
      // Mark only entries in the pool, as the hazard unit does
      if (!in_use[e] || entry_alloc_cycle[e] > cycle) marked[e] <= 1'b0;
      else if (chance(flip_rate)) marked[e] <= chance(15);
    end
    if (chance(flip_rate)) raw_blocked_reads <= (EntryWidth + 1)'($urandom_range(12));
  endtask

  // Tally the due cases that the random traffic reaches
  function automatic void count_due_cases(const ref ref_inputs_t in, ref_pick_t picked);
    bit set_has_held[NumBankSets];
    int e;
    foreach (set_has_held[set]) set_has_held[set] = 0;
    for (e = 0; e < Entries; e++) begin
      if (in.alloc_valid && !in.alloc_merged && in.alloc_entry == e) was_held[e] = 0;
      if (!model.held_now[e]) continue;
      was_held[e] = 1;
      held_entry_cycles++;
      if (!in.row_hit[e]) held_miss_cycles++;
      else if (in.admitted_due[e]) held_late_hit_cycles++;
      else if (in.blocked[e]) held_blocked_hit_cycles++;
      else held_kind_hit_cycles++;
      if (model.valid[e]) set_has_held[lmf_sched_ref::set_index(model.dram[e])] = 1;
    end
    for (int set = 0; set < NumBankSets; set++) begin
      if (model.set_idle[set] && set_has_held[set]) idle_with_held_cycles++;
      if (set_idle_log.exists(cycle - 1) && set_idle[set] && !set_idle_log[cycle-1][set])
        set_idle_rises++;
    end

    // Picks of entries whose set is due
    if (!picked.valid || !in.due[picked.entry]) return;
    e = picked.entry;
    if (!model.regs.refresh_aware) unaware_due_picks++;
    else if (picked.forwarded) due_forwarded_picks++;
    else if (picked.tier == TierUrgent) begin
      if (was_held[e]) held_urgent_picks++;
      if (in.qos_urgent[e]) due_qos_picks++;
    end else if (picked.tier == TierCoh) begin
      if (model.cls[e] == ClassCoh) due_coherent_picks++;
      else due_marked_picks++;
    end else if (picked.tier == TierHit) begin
      exempt_hit_picks++;
    end
  endfunction

  function automatic void clear_due_counts();
    held_entry_cycles       = 0;
    held_miss_cycles        = 0;
    held_late_hit_cycles    = 0;
    held_blocked_hit_cycles = 0;
    held_kind_hit_cycles    = 0;
    exempt_hit_picks        = 0;
    held_urgent_picks       = 0;
    due_coherent_picks      = 0;
    due_marked_picks        = 0;
    due_forwarded_picks     = 0;
    due_qos_picks           = 0;
    unaware_due_picks       = 0;
    idle_with_held_cycles   = 0;
    set_idle_rises          = 0;
  endfunction

  // Print what the phase reached, and fail where the stimulus missed a case
  function automatic void report_due_counts(bit aware);
    $display(
        "sched_tb: held entry cycles %0d: row misses %0d, row hits admitted while due %0d, blocked row hits %0d, row hits of the other mode %0d",
        held_entry_cycles, held_miss_cycles, held_late_hit_cycles, held_blocked_hit_cycles,
        held_kind_hit_cycles);
    $display(
        "sched_tb: picks while due: row hits from before %0d, urgent after a hold %0d, qos %0d, coherent %0d, marked %0d, forwarded %0d, without awareness %0d",
        exempt_hit_picks, held_urgent_picks, due_qos_picks, due_coherent_picks, due_marked_picks,
        due_forwarded_picks, unaware_due_picks);
    $display("sched_tb: %0d set idle rises, %0d set cycles idle with held entries", set_idle_rises,
             idle_with_held_cycles);
    if (set_idle_rises == 0) fail("no set turned idle");
    if (!aware) begin
      if (unaware_due_picks == 0) fail("no entry of a due set picked without awareness");
    end else if (held_miss_cycles == 0 || held_late_hit_cycles == 0 ||
                 held_blocked_hit_cycles == 0 || held_kind_hit_cycles == 0 ||
                 exempt_hit_picks == 0 || held_urgent_picks == 0 || due_coherent_picks == 0 ||
                 due_marked_picks == 0 || due_forwarded_picks == 0 ||
                 idle_with_held_cycles == 0) begin
      fail("the random traffic missed a due case");
    end
  endfunction

  // Make every entry pickable so that the pool empties
  task automatic open_everything();
    blocked <= '0;
    random_pins = '0;
    merge_pending     <= '0;
    data_complete     <= '1;
    entry_bank_ready  <= '1;
    qos_urgent        <= '0;
    marked            <= '0;
    raw_blocked_reads <= '0;
  endtask

  // Make one allocation, presented in the given number of cycles
  function automatic alloc_t allocate(int e, bit write, bit forwarded, int target, class_e cls,
                                      int bank, int delay);
    alloc_t next;
    next                 = '0;
    next.valid           = 1'b1;
    next.entry           = entry_t'(e);
    next.req.write       = write;
    next.req.cls         = cls;
    next.req.dram        = address_in_bank(bank);
    next.req.line        = line_addr_t'({$urandom, $urandom});
    next.rob_line        = rob_line_t'($urandom);
    next.forwarded       = forwarded;
    next.target          = entry_t'(target);
    in_use[e]            = 1;
    entry_is_write[e]    = write;
    entry_forwarded[e]   = forwarded;
    entry_target[e]      = target;
    entry_bank[e]        = bank;
    entry_alloc_cycle[e] = cycle + delay;
    return next;
  endfunction

  // Load the admitted-while-due bit of a new entry with its set's level, and clear the bits of
  // sets that are not due
  function automatic void update_admitted_due();
    for (int e = 0; e < Entries; e++) begin
      if (alloc.valid && !alloc.merged && int'(alloc.entry) == e) begin
        admitted_bit[e] = due_now[lmf_sched_ref::set_index(alloc.req.dram)];
      end else if (!due_now[entry_set(e)]) begin
        admitted_bit[e] = 0;
      end
    end
  endfunction

  // Drive the registered due levels for the next cycle, decoded with the allocation
  task automatic drive_due(alloc_t next_alloc);
    logic [PoolEntries-1:0] due;
    logic [PoolEntries-1:0] admitted;
    due_now = due_level;
    for (int e = 0; e < Entries; e++) begin
      if (next_alloc.valid && !next_alloc.merged && int'(next_alloc.entry) == e) begin
        due[e]      = due_now[lmf_sched_ref::set_index(next_alloc.req.dram)];
        admitted[e] = due[e];
      end else begin
        due[e]      = due_now[entry_set(e)];
        admitted[e] = admitted_bit[e];
      end
    end
    entry_due <= due;
    entry_admitted_due <= admitted;
  endtask

  function automatic int entry_set(int e);
    return (entry_bank[e] / (NumBankGroups * NumBanksPerGroup)) * NumBanksPerGroup +
        entry_bank[e] % NumBanksPerGroup;
  endfunction

  // Find the bank of a set in a bank group
  function automatic int bank_in_set(int set, int group);
    return (set / NumBanksPerGroup) * NumBankGroups * NumBanksPerGroup +
        group * NumBanksPerGroup + set % NumBanksPerGroup;
  endfunction

  // Drive next cycle's inputs
  task automatic drive_next();
    alloc_t                   next_alloc;
    logic   [NumBankSets-1:0] next_lookup;

    // Register the admitted-while-due bits at this edge
    update_admitted_due();

    // Admit the request looked up this cycle
    next_alloc = planned;
    planned = '0;

    if (directed_alloc) begin
      int e = free_entry(1);
      directed_alloc = 0;
      if (next_alloc.valid) begin
        fail("directed allocation in the cycle of a looked-up request");
      end else if (e < 0) begin
        fail("no free entry for the directed allocation");
      end else begin
        next_alloc = allocate(e, directed_write, directed_forwarded, directed_target,
                              directed_class, directed_bank, 1);
        blocked[e]          <= directed_blocked;
        merge_pending[e]    <= 1'b0;
        data_complete[e]    <= 1'b1;
        entry_bank_ready[e] <= directed_ready;
        entry_row_hit[e]    <= directed_hit;
        qos_urgent[e]       <= directed_qos;
        directed_entry = e;
      end
    end

    // Look up the next request, which takes an entry, merges, or is forwarded
    next_lookup  = extra_lookup;
    extra_lookup = '0;
    if (traffic_on && !drain && chance(alloc_rate)) begin
      int e = free_entry(2);
      if (e >= 0) begin
        bit     write = chance(write_share);
        bit     forwarded = 0;
        int     target = 0;
        class_e cls = write ? ClassWr : (chance(50) ? ClassRt : ClassBe);
        if (chance(coherent_share)) cls = ClassCoh;
        if (!write && chance(forward_share)) begin
          target = any_write_entry();
          if (target >= 0) forwarded = 1;
          else target = 0;
        end
        planned = allocate(e, write, forwarded, target, cls, $urandom_range(bank_span - 1), 2);
      end
    end else if (traffic_on && !drain && chance(3)) begin
      planned.valid    = 1'b1;
      planned.merged   = 1'b1;
      planned.entry    = entry_t'($urandom);
      planned.req.dram = address_in_bank($urandom_range(NumBanks - 1));
    end
    if (planned.valid) next_lookup[lmf_sched_ref::set_index(planned.req.dram)] = 1'b1;
    alloc <= next_alloc;
    lookup_set <= next_lookup;
    alloc_in_flight = next_alloc.valid && !next_alloc.merged;

    // Flip the due levels now and then, and decode them for each entry
    if (traffic_on && !drain) begin
      for (int set = 0; set < NumBankSets; set++) begin
        int rate = due_level[set] ? due_fall_rate : due_rise_rate;
        if ($urandom_range(999) < rate) due_level[set] = !due_level[set];
      end
    end
    drive_due(next_alloc);

    // Back end: one credit pulse a cycle, back after a random latency
    if (seen_be_cmd_valid) credit_due.push_back(cycle + 1 + $urandom_range(be_latency_max));
    credit_due.sort();
    be_cmd_credit <= stray_pulses;
    if (!stray_pulses && credit_due.size() > 0 && credit_due[0] <= cycle + 1) begin
      void'(credit_due.pop_front());
      be_cmd_credit <= 1'b1;
    end

    // Forward buffer drains a line every few cycles
    if (seen_fwd_valid) fwd_due.push_back(cycle + 1 + $urandom_range(5));
    fwd_due.sort();
    fwd_credit_return <= 1'b0;
    if (fwd_due.size() > 0 && fwd_due[0] <= cycle + 1) begin
      void'(fwd_due.pop_front());
      fwd_credit_return <= 1'b1;
    end

    // Drop the marks of picked entries
    for (int e = 0; e < Entries; e++) if (!in_use[e]) marked[e] <= 1'b0;

    // Pin the write of every forwarded read in the pool, as the hazard unit does
    begin
      logic [PoolEntries-1:0] pins;
      pins = random_pins;
      for (int e = 0; e < Entries; e++) begin
        if (in_use[e] && entry_forwarded[e]) pins[entry_target[e]] = 1'b1;
      end
      pinned <= pins;
    end

    wbuf_rd_data <= {16{$urandom}};
    wbuf_rd_mask <= {$urandom, $urandom};
    for (int e = 0; e < Entries; e++) entry_last[e] <= chance(30);
  endtask

  // One clock: check at the falling edge, drive at the rising edge
  task automatic step();
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    drive_next();
    cycle++;
  endtask

  // Change the fields at the clock edge, never between the edge and the check
  task automatic set_regs(sched_regs_t regs);
    sched_regs <= regs;
    model.regs = regs;
  endtask

  // Reset for two cycles. The bank-tracking stand-in takes every level as low in reset.
  task automatic apply_reset();
    rst_n = 1'b0;
    alloc <= '0;
    marked <= '0;
    be_open <= 1'b0;
    be_cmd_credit <= 1'b0;
    fwd_credit_return <= 1'b0;
    lookup_set <= '0;
    entry_due <= '0;
    entry_admitted_due <= '0;
    planned = '0;
    extra_lookup = '0;
    alloc_in_flight = 0;
    for (int set = 0; set < NumBankSets; set++) due_now[set] = 0;
    for (int e = 0; e < Entries; e++) admitted_bit[e] = 0;
    repeat (2) begin
      @(negedge clk);
      if (set_idle !== '0) fail($sformatf("set_idle %b in reset", set_idle));
      @(posedge clk);
    end
    #1 rst_n = 1'b1;
    model.reset();
    for (int e = 0; e < Entries; e++) begin
      in_use[e] = 0;
      entry_pick_cycle[e] = -10;
    end
    credit_due.delete();
    fwd_due.delete();
    previous_pick.valid = 0;
  endtask

  // Empty the pool with everything pickable
  task automatic drain_pool(int limit);
    int waited = 0;
    drain = 1;
    open_everything();
    for (int set = 0; set < NumBankSets; set++) due_level[set] = 0;
    while ((model.any_valid() || model.fwd_credits != int'(Cfg.fwd_buffer_lines) ||
            credit_due.size() > 0 || planned.valid || alloc_in_flight) && waited < limit) begin
      step();
      open_everything();
      waited++;
    end
    if (waited >= limit) fail("pool did not drain");
    drain = 0;
  endtask

  // Random traffic against the reference
  task automatic random_phase(int cycles, bit aware);
    sched_regs_t regs;
    regs.refresh_aware    = aware;
    regs.write_high       = 7'($urandom_range(6, 40));
    regs.write_low        = 7'($urandom_range(0, 6));
    regs.min_batch        = 7'($urandom_range(1, 12));
    regs.mode_timeout     = 10'($urandom_range(8, 200));
    regs.bank_gap         = 4'($urandom_range(0, 6));
    regs.starve_threshold = 8'($urandom_range(2, 24));
    regs.wait_limit       = 12'($urandom_range(20, 400));
    set_regs(regs);
    $display(
        "sched_tb: random phase, %0d cycles, high %0d low %0d batch %0d timeout %0d gap %0d starve %0d wait %0d aware %0d",
        cycles, regs.write_high, regs.write_low, regs.min_batch, regs.mode_timeout, regs.bank_gap,
        regs.starve_threshold, regs.wait_limit, aware);
    traffic_on     = 1;
    alloc_rate     = 60;
    write_share    = 40;
    forward_share  = 15;
    coherent_share = 10;
    flip_rate      = 10;
    bank_span      = $urandom_range(4, 64);
    be_latency_max = 24;
    due_rise_rate  = 5;
    due_fall_rate  = 12;
    clear_due_counts();
    repeat (cycles) begin
      step();
      churn_entry_state();
    end
    traffic_on = 0;
    report_due_counts(aware);
    fallback_total += model.fallbacks;
    $display("sched_tb: random picks by tier urgent %0d coherent %0d hit %0d rest %0d",
             tier_picks[TierUrgent], tier_picks[TierCoh], tier_picks[TierHit],
             tier_picks[TierRest]);
    $display(
        "sched_tb: %0d forwarded, %0d writes, %0d mode switches, %0d cycles without a back-end credit, %0d picks from a lower tier",
        forward_picks, write_picks_total, mode_switches, credit_stalls, fallback_total);
    $display("sched_tb: %0d AXI entries picked from the coherent tier by their mark", marked_picks);
    if (marked_picks == 0) fail("no marked AXI entry picked from the coherent tier");
    drain_pool(2000);
  endtask

  // Sustained picks with 64 entries of distinct banks ready
  task automatic throughput_phase();
    sched_regs_t regs;
    int          picks_before;
    int          measured = 2000;
    int          freed_banks     [$];
    real         rate;
    regs = sched_regs_default();
    set_regs(regs);
    be_latency_max = 10;
    $display("sched_tb: throughput phase, 64 entries of distinct banks");

    // Fill the pool with reads on closed banks, one bank each, then open them all
    open_everything();
    entry_row_hit <= '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      directed_alloc = 1;
      directed_bank = bank;
      directed_write = 0;
      directed_hit = chance(50);
      directed_ready = 0;
      directed_blocked = 0;
      directed_qos = 0;
      step();
    end
    entry_bank_ready <= '1;

    // Refill each freed entry with its own bank, as soon as admission could
    for (int i = 0; i < 200 + measured; i++) begin
      if (i == 200) picks_before = total_picks;
      if (previous_pick.valid) freed_banks.push_back(previous_pick.bank);
      if (freed_banks.size() > 0 && free_entry(1) >= 0) begin
        directed_alloc = 1;
        directed_bank = freed_banks.pop_front();
        directed_write = 0;
        directed_hit = chance(50);
        directed_ready = 1;
        directed_blocked = 0;
        directed_qos = 0;
      end
      step();
    end
    rate = real'(total_picks - picks_before) / real'(measured);
    $display("sched_tb: throughput %0.4f picks per cycle over %0d cycles", rate, measured);
    if (rate < 0.97) fail($sformatf("throughput %0.4f below 0.97", rate));
    drain_pool(500);
  endtask

  // Allocate one entry now and wait for it to be written
  task automatic add_entry(int bank, bit write, bit hit, bit ready, bit is_blocked, bit qos);
    directed_alloc   = 1;
    directed_bank    = bank;
    directed_write   = write;
    directed_hit     = hit;
    directed_ready   = ready;
    directed_blocked = is_blocked;
    directed_qos     = qos;
    step();
  endtask

  // Allocate a read of the given class
  task automatic add_class_read(class_e cls, int bank, bit hit, bit ready);
    directed_class = cls;
    add_entry(bank, 0, hit, ready, 0, 0);
    directed_class = ClassBe;
  endtask

  function automatic int count_pending_writes();
    int count = 0;
    for (int e = 0; e < Entries; e++) if (in_use[e] && entry_is_write[e]) count++;
    return count;
  endfunction

  // Watermarks, minimum batch and both timeouts
  task automatic mode_phase();
    sched_regs_t regs;
    int          write_entries[$];
    int          read_entries [$];
    int          write_picks;
    int          waited;
    int          visible;
    bit          switched;
    longint      left_at;
    regs                  = sched_regs_default();
    regs.write_high       = 7'd8;
    regs.write_low        = 7'd8;
    regs.min_batch        = 7'd4;
    regs.mode_timeout     = 10'd40;
    regs.bank_gap         = 4'd0;
    regs.starve_threshold = 8'd255;
    regs.wait_limit       = 12'd4095;
    set_regs(regs);
    be_latency_max = 6;
    $display("sched_tb: mode phase, high 8 low 8 batch 4 timeout 40");

    // Reads wait on closed banks, so a read stays pending throughout
    open_everything();
    for (int i = 0; i < 4; i++) begin
      add_entry(40 + i, 0, 0, 0, 0, 0);
      read_entries.push_back(directed_entry);
    end

    // Add complete writes to closed banks; write mode must begin at exactly 8
    switched = 0;
    for (int i = 0; i < 12; i++) begin
      if (i < 10) begin
        add_entry(i, 1, 0, 0, 0, 0);
        write_entries.push_back(directed_entry);
      end else begin
        step();
      end
      if (seen_mode == ModeWrite && !switched) begin
        switched = 1;
        visible  = 0;
        foreach (write_entries[j]) begin
          // A write counts from the cycle after its allocation, when its line's old state is gone
          if (entry_alloc_cycle[write_entries[j]] < seen_cycle - 1) visible++;
        end
        if (visible != 8) fail($sformatf("write mode began with %0d writes pending", visible));
        else $display("sched_tb: write mode began with 8 writes pending");
      end
    end
    if (!switched) fail("write mode did not begin at the high watermark");

    // Open the write banks: the low watermark is met after two picks, the batch after four
    foreach (write_entries[i]) entry_bank_ready[write_entries[i]] <= 1'b1;
    write_picks = 0;
    waited = 0;
    while (seen_mode == ModeWrite && waited < 50) begin
      step();
      if (seen_pick.valid && seen_pick.write && seen_pick.mode == ModeWrite) write_picks++;
      waited++;
    end
    // The batch counts the registered pick, so up to two writes follow the fourth
    if (write_picks < 4 || write_picks > 6) begin
      fail($sformatf("write mode ended after %0d write picks, minimum batch is 4", write_picks));
    end else begin
      $display("sched_tb: write mode ended after %0d write picks", write_picks);
    end
    left_at = seen_cycle;

    // The remaining writes wait in read mode until the timeout
    regs.min_batch = 7'd20;
    set_regs(regs);
    waited = 0;
    while (seen_mode == ModeRead && waited < 100) begin
      step();
      if (seen_pick.valid && seen_pick.write && seen_cycle > left_at + 2) begin
        fail("write picked in read mode while a read was pending");
      end
      waited++;
    end
    if (seen_cycle - left_at < 40 || seen_cycle - left_at > 44) begin
      fail($sformatf(
           "write mode restarted %0d cycles after the waiting began, timeout is 40",
           seen_cycle - left_at
           ));
    end else begin
      $display("sched_tb: write timeout switched after %0d cycles", seen_cycle - left_at);
    end

    // With no write left and a read pending, write mode ends below the minimum batch
    waited = 0;
    while (count_pending_writes() > 0 && waited < 50) begin
      step();
      waited++;
    end
    repeat (3) step();
    if (seen_mode != ModeRead) fail("write mode held with no write and a read pending");
    else $display("sched_tb: write mode ended with no write left, below the minimum batch");

    // A stream of writes in write mode: the waiting reads end it after the timeout
    regs.min_batch = 7'd4;
    regs.write_low = 7'd0;
    set_regs(regs);
    for (int i = 0; i < 9; i++) add_entry(i, 1, 0, 1, 0, 0);
    waited = 0;
    while (seen_mode != ModeWrite && waited < 20) begin
      step();
      waited++;
    end
    left_at = seen_cycle;
    foreach (read_entries[i]) entry_bank_ready[read_entries[i]] <= 1'b1;
    waited = 0;
    while (seen_mode == ModeWrite && waited < 100) begin
      if (count_pending_writes() < 4) add_entry($urandom_range(0, 31), 1, 0, 1, 0, 0);
      else step();
      waited++;
    end
    if (seen_cycle - left_at < 40 || seen_cycle - left_at > 44) begin
      fail($sformatf(
           "read timeout ended write mode after %0d cycles, timeout is 40", seen_cycle - left_at));
    end else begin
      $display("sched_tb: read timeout switched after %0d cycles", seen_cycle - left_at);
    end
    drain_pool(500);
  endtask

  // Starvation threshold, the row-hit block and its exception
  task automatic starvation_phase();
    sched_regs_t regs;
    int          starved;
    int          urgent_entries  [$];
    int          bypasses;
    int          hits_after;
    int          waited;
    longint      threshold_cycle;
    longint      opened_at;
    bit          starved_picked;
    regs                  = sched_regs_default();
    regs.bank_gap         = 4'd1;
    regs.starve_threshold = 8'd4;
    regs.wait_limit       = 12'd4095;
    regs.write_high       = 7'd127;
    set_regs(regs);
    be_latency_max = 6;
    $display("sched_tb: starvation phase, threshold 4, bank 5");

    open_everything();

    // Older urgent entries on closed banks, to hold the urgent tier later
    for (int i = 0; i < 8; i++) begin
      add_entry(20 + i, 0, 0, 0, 0, 1);
      urgent_entries.push_back(directed_entry);
    end

    // A row miss in bank 5 that cannot go because it is hazard-blocked
    add_entry(5, 0, 0, 1, 1, 0);
    starved = directed_entry;

    // Younger row hits to bank 5 pass it and keep going after it turns urgent
    bypasses = 0;
    hits_after = 0;
    threshold_cycle = -1;
    waited = 0;
    while (bypasses < 16 && waited < 400) begin
      if (count_bank_entries(5, starved) < 3) add_entry(5, 0, 1, 1, 0, 0);
      else step();
      if (seen_pick.valid && seen_pick.bank == 5) begin
        if (seen_pick.entry == starved) fail("blocked entry was picked");
        bypasses++;
        if (bypasses == 4) threshold_cycle = seen_cycle;
        if (threshold_cycle >= 0 && seen_cycle > threshold_cycle + 4) hits_after++;
      end
      waited++;
    end
    if (!seen_starve_urgent[starved]) fail("entry did not turn urgent at the threshold");
    if (hits_after < 4) begin
      fail($sformatf("only %0d row hits went while the urgent entry could not go", hits_after));
    end else begin
      $display("sched_tb: %0d row hits passed an urgent entry that could not go", hits_after);
    end

    // Unblock it while older urgent entries hold the tier: row hits of bank 5 must stop
    blocked[starved] <= 1'b0;
    foreach (urgent_entries[i]) entry_bank_ready[urgent_entries[i]] <= 1'b1;
    opened_at = cycle;
    starved_picked = 0;
    waited = 0;
    while (!starved_picked && waited < 100) begin
      if (count_bank_entries(5, starved) < 3) add_entry(5, 0, 1, 1, 0, 0);
      else step();
      if (seen_pick.valid) begin
        if (seen_pick.entry == starved) begin
          starved_picked = 1;
          if (seen_pick.tier != TierUrgent) fail("starved entry not picked as urgent");
        end else if (seen_pick.bank == 5 && seen_cycle >= opened_at + 2) begin
          fail("row hit of bank 5 picked while an urgent entry of bank 5 could go");
        end
      end
      waited++;
    end
    if (!starved_picked) begin
      fail("starved entry was never picked");
    end else begin
      $display(
          "sched_tb: starved entry picked as urgent %0d cycles after it could go, no row hit of its bank between",
          seen_cycle - opened_at);
    end
    foreach (urgent_entries[i]) begin
      if (in_use[urgent_entries[i]]) fail("starved entry went ahead of an older urgent entry");
    end
    drain_pool(500);
  endtask

  function automatic int count_bank_entries(int bank, int except);
    int count = 0;
    for (int e = 0; e < Entries; e++)
    if (in_use[e] && e != except && entry_bank[e] == bank) count++;
    return count;
  endfunction

  // The row-hit hold of a starving entry ends with its pick. A coherent row hit held back by
  // it must go in the first select cycle after the bank gap, ahead of a younger row miss.
  task automatic hold_end_phase();
    sched_regs_t regs;
    class_e      younger_classes[2] = '{ClassCoh, ClassBe};
    int          starved;
    int          held;
    int          younger;
    int          waited;
    tier_e       held_tier;
    longint      starved_cycle;
    regs                  = sched_regs_default();
    regs.bank_gap         = 4'd1;
    regs.starve_threshold = 8'd2;
    regs.wait_limit       = 12'd4095;
    regs.write_high       = 7'd127;
    set_regs(regs);
    be_latency_max = 6;

    foreach (younger_classes[i]) begin
      $display(
          "sched_tb: hold end phase, gap 1, bank 6, coherent row hit before a younger %s row miss",
          younger_classes[i].name());
      open_everything();

      // Turn a hazard-blocked row miss urgent with two younger row hits
      add_entry(6, 0, 0, 1, 1, 0);
      starved = directed_entry;
      add_entry(6, 0, 1, 1, 0, 0);
      add_entry(6, 0, 1, 1, 0, 0);
      waited = 0;
      while (!seen_starve_urgent[starved] && waited < 40) begin
        step();
        waited++;
      end
      if (!seen_starve_urgent[starved]) fail("blocked row miss did not turn urgent");

      // Queue the coherent row hit and the younger row miss on the closed bank
      add_class_read(ClassCoh, 6, 1, 0);
      held = directed_entry;
      add_class_read(younger_classes[i], 6, 0, 0);
      younger = directed_entry;
      repeat (2) step();

      // Open all three at once
      blocked[starved]          <= 1'b0;
      entry_bank_ready[held]    <= 1'b1;
      entry_bank_ready[younger] <= 1'b1;
      waited = 0;
      while ((in_use[starved] || in_use[held] || in_use[younger]) && waited < 40) begin
        step();
        if (seen_pick.valid && seen_pick.entry == held) held_tier = seen_pick.tier;
        waited++;
      end

      // Check the order, the tier and the cycle of the held row hit
      starved_cycle = entry_pick_cycle[starved];
      if (in_use[starved] || in_use[held] || in_use[younger]) begin
        fail("hold end phase: an entry was never picked");
      end else if (entry_pick_cycle[held] != starved_cycle + 2 ||
                   entry_pick_cycle[younger] <= entry_pick_cycle[held] ||
                   held_tier != TierCoh) begin
        fail($sformatf(
             "urgent pick in cycle %0d, coherent row hit picked from %s %0d cycles later, younger row miss %0d cycles later",
             starved_cycle,
             held_tier.name(),
             entry_pick_cycle[held] - starved_cycle,
             entry_pick_cycle[younger] - starved_cycle
             ));
      end else begin
        $display(
            "sched_tb: urgent pick in cycle %0d, coherent row hit picked 2 cycles later, younger row miss %0d",
            starved_cycle, entry_pick_cycle[younger] - starved_cycle);
      end
      drain_pool(100);
    end
  endtask

  // A row miss among row hits of other banks turns urgent at the wait limit
  task automatic wait_phase();
    sched_regs_t regs;
    int          missed;
    int          waited;
    longint      delay;
    regs                  = sched_regs_default();
    regs.bank_gap         = 4'd1;
    regs.starve_threshold = 8'd255;
    regs.wait_limit       = 12'd40;
    set_regs(regs);
    be_latency_max = 6;
    $display("sched_tb: wait phase, limit 40, row miss in bank 9 against hits in banks 0 to 7");

    open_everything();
    // Build up the row hits on closed banks, then open them as the row miss arrives
    for (int i = 0; i < 16; i++) add_entry(i % 8, 0, 1, 0, 0, 0);
    entry_bank_ready <= '1;
    add_entry(9, 0, 0, 1, 0, 0);
    missed = directed_entry;
    waited = 0;
    while (in_use[missed] && waited < 200) begin
      if (count_busy_entries(missed) < 16) add_entry($urandom_range(0, 7), 0, 1, 1, 0, 0);
      else step();
      waited++;
    end
    delay = entry_pick_cycle[missed] - entry_alloc_cycle[missed];
    if (in_use[missed]) begin
      fail("row miss never picked");
    end else if (delay < 40 || delay > 48) begin
      fail($sformatf("row miss picked %0d cycles after allocation, limit 40", delay));
    end else begin
      $display("sched_tb: row miss picked %0d cycles after allocation (limit 40), tier %s", delay,
               previous_pick.tier.name());
      if (previous_pick.tier != TierUrgent) fail("row miss not picked as urgent");
    end
    drain_pool(500);
  endtask

  // Two reads to one bank, opened together or one cycle apart, go bank_gap + 1 cycles apart
  task automatic gap_phase();
    sched_regs_t regs;
    int          gaps     [4] = '{0, 1, 2, 4};
    int          first;
    int          second;
    int          waited;
    longint      distance;
    regs = sched_regs_default();
    be_latency_max = 4;
    foreach (gaps[i]) begin
      for (int stagger = 0; stagger < 2; stagger++) begin
        regs.bank_gap = 4'(gaps[i]);
        set_regs(regs);
        open_everything();
        add_entry(3, 0, 0, 0, 0, 0);
        first = directed_entry;
        add_entry(3, 0, 0, 0, 0, 0);
        second = directed_entry;
        repeat (3) step();
        entry_bank_ready[first] <= 1'b1;
        if (stagger == 1) step();
        entry_bank_ready[second] <= 1'b1;
        waited = 0;
        while ((in_use[first] || in_use[second]) && waited < 40) begin
          step();
          waited++;
        end
        distance = entry_pick_cycle[second] - entry_pick_cycle[first];
        if (in_use[first] || in_use[second]) begin
          fail($sformatf("bank gap %0d: a read was never picked", gaps[i]));
        end else if (distance != longint'(gaps[i] + 1)) begin
          fail($sformatf(
               "bank gap %0d: second read picked %0d cycles after the first", gaps[i], distance));
        end else begin
          $display("sched_tb: bank gap %0d, opened %0d cycles apart: picks %0d cycles apart",
                   gaps[i], stagger, distance);
        end
      end
    end
    drain_pool(100);
  endtask

  // Allocate a read forwarded from a write in the pool
  task automatic add_forwarded_read(int target, int bank);
    directed_forwarded = 1;
    directed_target    = target;
    add_entry(bank, 0, 0, 1, 0, 0);
    directed_forwarded = 0;
    directed_target    = 0;
  endtask

  // Step until every listed entry has been picked
  task automatic wait_picked(int entries[$], int limit);
    int waited = 0;
    bit left = 1;
    while (left && waited < limit) begin
      step();
      waited++;
      left = 0;
      foreach (entries[i]) if (in_use[entries[i]]) left = 1;
    end
  endtask

  // Require a set's idle flag over a range of cycles
  function automatic void expect_set_idle(int set, longint first, longint last, bit want,
                                          string what);
    for (longint t = first; t <= last; t++) begin
      if (!set_idle_log.exists(t)) begin
        fail($sformatf("%s: no set idle flag seen in cycle %0d", what, t));
        return;
      end
      if (set_idle_log[t][set] != want) begin
        fail($sformatf(
             "%s: set_idle[%0d] %b in cycle %0d, expected %0d",
             what,
             set,
             set_idle_log[t][set],
             t,
             want
             ));
        return;
      end
    end
  endfunction

  function automatic sched_regs_t due_regs(bit aware, int wait_limit);
    sched_regs_t regs;
    regs                  = sched_regs_default();
    regs.bank_gap         = 4'd1;
    regs.starve_threshold = 8'd255;
    regs.wait_limit       = 12'(wait_limit);
    regs.write_high       = 7'd127;
    regs.refresh_aware    = aware;
    return regs;
  endfunction

  // A due set keeps back its row misses, its row hits admitted while due, its blocked row hits
  // and its row hits of the other mode, and lets the rest go
  task automatic due_hold_phase();
    int     set = 5;
    int     other_set = 2;
    int     hit_before;
    int     blocked_hit;
    int     write_hit;
    int     miss;
    int     other;
    int     hit_during;
    int     coherent;
    int     urgent;
    int     marked_read;
    int     other_write;
    int     go            [$];
    int     stay          [$];
    string  go_names      [$];
    string  stay_names    [$];
    longint last_go;
    longint opened;
    longint fall;
    set_regs(due_regs(1, 4095));
    be_latency_max = 6;
    $display("sched_tb: due hold phase, set %0d due, awareness on", set);
    open_everything();

    // Admit entries of the set before it falls due, on closed banks
    add_entry(bank_in_set(set, 0), 0, 1, 0, 0, 0);
    hit_before = directed_entry;
    add_entry(bank_in_set(set, 1), 0, 1, 1, 1, 0);
    blocked_hit = directed_entry;
    add_entry(bank_in_set(set, 2), 1, 1, 0, 0, 0);
    write_hit = directed_entry;
    add_entry(bank_in_set(set, 3), 0, 0, 0, 0, 0);
    miss = directed_entry;
    add_entry(bank_in_set(other_set, 0), 0, 0, 0, 0, 0);
    other = directed_entry;

    // Raise the due level, then admit entries that must not wait
    due_level[set] = 1;
    step();
    add_entry(bank_in_set(set, 4), 0, 1, 0, 0, 0);
    hit_during = directed_entry;
    add_class_read(ClassCoh, bank_in_set(set, 5), 0, 0);
    coherent = directed_entry;
    add_entry(bank_in_set(set, 6), 0, 0, 0, 0, 1);
    urgent = directed_entry;
    add_entry(bank_in_set(set, 7), 0, 0, 0, 0, 0);
    marked_read = directed_entry;
    marked[marked_read] <= 1'b1;
    go = '{hit_before, coherent, urgent, marked_read};
    go_names = '{
        "row hit admitted before the due level",
        "coherent read",
        "QoS-urgent read",
        "marked read"
    };
    if (Cfg.fwd_en) begin
      add_forwarded_read(write_hit, bank_in_set(set, 0));
      go.push_back(directed_entry);
      go_names.push_back("forwarded read");
    end
    stay = '{blocked_hit, write_hit, miss, hit_during};
    stay_names = '{
        "blocked row hit",
        "write row hit in read mode",
        "row miss",
        "row hit admitted while due"
    };
    repeat (3) step();

    // Open every bank
    entry_bank_ready <= '1;
    opened = cycle;
    wait_picked('{hit_before, other, coherent, urgent, marked_read}, 40);
    repeat (10) step();
    last_go = opened;
    foreach (go[i]) begin
      if (in_use[go[i]]) begin
        fail($sformatf("%s of the due set not picked", go_names[i]));
      end else begin
        if (entry_pick_cycle[go[i]] > last_go) last_go = entry_pick_cycle[go[i]];
        $display("sched_tb: %s picked from tier %s %0d cycles after allocation", go_names[i],
                 entry_pick_tier[go[i]].name(), entry_pick_cycle[go[i]] - entry_alloc_cycle[go[i]]);
      end
    end
    if (in_use[other]) fail("row miss of a set that is not due not picked");
    if (!in_use[hit_before] && entry_pick_tier[hit_before] != TierHit)
      fail("row hit admitted before the due level not picked from the row-hit tier");
    foreach (stay[i]) begin
      if (!in_use[stay[i]]) fail($sformatf("%s picked while its set is due", stay_names[i]));
    end

    // The set reads busy through the last command of its other entries, then idle
    expect_set_idle(set, last_go + 1, last_go + 1, 0, "set with a command in flight");
    expect_set_idle(set, last_go + 2, seen_cycle, 1, "set holding only held entries");
    $display("sched_tb: set %0d idle from %0d cycles after its last pick, holding %0d entries",
             set, 2, stay.size());

    // Unblock the row hit from before the due level: it goes, and busies the set meanwhile
    blocked[blocked_hit] <= 1'b0;
    opened = cycle;
    wait_picked('{blocked_hit}, 20);
    if (in_use[blocked_hit]) begin
      fail("unblocked row hit admitted before the due level not picked");
    end else begin
      repeat (3) step();
      expect_set_idle(set, opened + 1, entry_pick_cycle[blocked_hit] + 1, 0,
                      "set with an unblocked row hit");
      expect_set_idle(set, entry_pick_cycle[blocked_hit] + 2, seen_cycle, 1,
                      "set after the unblocked row hit");
      $display("sched_tb: unblocked row hit picked %0d cycles after the unblock",
               entry_pick_cycle[blocked_hit] - opened);
    end

    // A write elsewhere starts write mode, which lets the write row hit from before go
    add_entry(bank_in_set(other_set, 1), 1, 0, 1, 0, 0);
    other_write = directed_entry;
    wait_picked('{other_write, write_hit}, 40);
    if (in_use[write_hit] || in_use[other_write]) begin
      fail("write row hit admitted before the due level not picked in write mode");
    end else if (entry_pick_mode[write_hit] != ModeWrite || entry_pick_tier[write_hit] != TierHit) begin
      fail($sformatf(
           "write row hit picked in %s from tier %s",
           entry_pick_mode[write_hit].name(),
           entry_pick_tier[write_hit].name()
           ));
    end else begin
      $display("sched_tb: write row hit from before the due level picked in write mode");
    end
    if (!in_use[miss] || !in_use[hit_during]) fail("held read picked in write mode");

    // Lower the level: the held reads go
    due_level[set] = 0;
    fall = cycle + 1;
    wait_picked('{miss, hit_during}, 20);
    foreach (stay[i]) begin
      if (in_use[stay[i]]) begin
        fail($sformatf("%s not picked after the due level fell", stay_names[i]));
      end else if (stay[i] == miss || stay[i] == hit_during) begin
        if (entry_pick_cycle[stay[i]] < fall + 2 || entry_pick_cycle[stay[i]] > fall + 8) begin
          fail($sformatf(
               "%s picked %0d cycles after the due level fell",
               stay_names[i],
               entry_pick_cycle[stay[i]] - fall
               ));
        end else begin
          $display("sched_tb: %s picked %0d cycles after the due level fell", stay_names[i],
                   entry_pick_cycle[stay[i]] - fall);
        end
      end
    end
    drain_pool(200);
  endtask

  // A held entry counts its wait whatever the mode, while it could go but for the hold, and
  // turns urgent at the limit
  task automatic due_wait_phase();
    int     set = 3;
    int     other_set = 6;
    int     read;
    int     write;
    int     late_read;
    int     pending_read;
    longint admitted;
    longint opened;
    longint delay;
    set_regs(due_regs(1, 40));
    be_latency_max = 6;
    $display("sched_tb: due wait phase, set %0d due, wait limit 40", set);
    open_everything();
    due_level[set] = 1;
    repeat (2) step();

    // A lone held read: the set is busy for three cycles from its allocation, then idle
    extra_lookup[set] = 1'b1;
    step();
    add_entry(bank_in_set(set, 0), 0, 0, 1, 0, 0);
    read = directed_entry;
    admitted = entry_alloc_cycle[read];
    repeat (6) step();
    expect_set_idle(set, admitted, admitted + 2, 0, "set of a new held read");
    expect_set_idle(set, admitted + 3, seen_cycle, 1, "set of a held read");

    // A read of another set keeps read mode and bars the held write
    add_entry(bank_in_set(other_set, 0), 0, 0, 0, 0, 0);
    pending_read = directed_entry;
    add_entry(bank_in_set(set, 1), 1, 0, 1, 0, 0);
    write = directed_entry;
    add_entry(bank_in_set(set, 2), 0, 0, 0, 0, 0);
    late_read = directed_entry;
    repeat (30) step();
    entry_bank_ready[late_read] <= 1'b1;
    opened = cycle;
    wait_picked('{read, write, late_read}, 150);

    delay = entry_pick_cycle[read] - entry_alloc_cycle[read];
    if (in_use[read] || delay < 40 || delay > 48 || entry_pick_tier[read] != TierUrgent) begin
      fail($sformatf("held read picked %0d cycles after allocation, limit 40", delay));
    end else begin
      $display("sched_tb: held read picked as urgent %0d cycles after allocation", delay);
    end
    delay = entry_pick_cycle[write] - entry_alloc_cycle[write];
    if (in_use[write] || delay < 40 || delay > 48 || entry_pick_tier[write] != TierUrgent ||
        entry_pick_mode[write] != ModeRead) begin
      fail($sformatf(
           "held write picked %0d cycles after allocation in %s mode",
           delay,
           entry_pick_mode[write].name()
           ));
    end else begin
      $display("sched_tb: held write picked as urgent in read mode %0d cycles after allocation",
               delay);
    end
    delay = entry_pick_cycle[late_read] - opened;
    if (in_use[late_read] || delay < 40 || delay > 48 || entry_pick_tier[late_read] != TierUrgent) begin
      fail($sformatf("held read on a closed bank picked %0d cycles after its bank opened", delay));
    end else begin
      $display("sched_tb: held read on a closed bank picked as urgent %0d cycles after it opened",
               delay);
    end
    if (!in_use[pending_read]) fail("read of the closed bank picked");
    drain_pool(200);
  endtask

  // With awareness off a due level changes nothing
  task automatic due_unaware_phase();
    int     set = 5;
    int     read;
    int     hit;
    longint delay;
    set_regs(due_regs(0, 4095));
    be_latency_max = 6;
    $display("sched_tb: due phase with awareness off, set %0d due", set);
    open_everything();
    due_level[set] = 1;
    repeat (2) step();
    add_entry(bank_in_set(set, 0), 0, 0, 1, 0, 0);
    read = directed_entry;
    add_entry(bank_in_set(set, 1), 1, 1, 1, 0, 0);
    hit = directed_entry;
    wait_picked('{read, hit}, 20);
    delay = entry_pick_cycle[read] - entry_alloc_cycle[read];
    if (in_use[read] || delay > 4) begin
      fail($sformatf(
           "row miss of a due set picked %0d cycles after allocation without awareness", delay));
    end else begin
      $display("sched_tb: row miss of a due set picked %0d cycles after allocation", delay);
    end
    if (in_use[hit]) fail("write of a due set not picked without awareness");
    repeat (3) step();
    expect_set_idle(set, entry_alloc_cycle[read] + 1, entry_pick_cycle[hit] + 1, 0,
                    "set with entries, awareness off");
    expect_set_idle(set, entry_pick_cycle[hit] + 2, seen_cycle, 1, "empty set, awareness off");
    drain_pool(100);
  endtask


  function automatic int count_busy_entries(int except);
    int count = 0;
    for (int e = 0; e < Entries; e++) if (in_use[e] && e != except) count++;
    return count;
  endfunction

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("sched_tb: start");
    model = new(Cfg, sched_regs_default());
    sched_regs = sched_regs_default();
    errors = 0;
    checks = 0;
    cycle = 0;
    traffic_on = 0;
    drain = 0;
    directed_alloc = 0;
    directed_class = ClassBe;
    directed_forwarded = 0;
    directed_target = 0;
    due_rise_rate = 0;
    due_fall_rate = 0;
    for (int set = 0; set < NumBankSets; set++) due_level[set] = 0;
    total_picks = 0;
    alloc = '0;
    wbuf_rd_data = '0;
    wbuf_rd_mask = '0;
    entry_last = '0;
    raw_blocked_reads = '0;
    open_everything();
    entry_row_hit <= '0;
    stray_pulses = 0;
    apply_reset();
    step();

    // Credit pulses before the back end opens must be ignored
    stray_pulses = 1;
    repeat (5) step();
    stray_pulses = 0;
    be_open <= 1'b1;

    random_phase(6000, 0);
    random_phase(6000, 1);
    throughput_phase();
    mode_phase();
    starvation_phase();
    wait_phase();
    gap_phase();
    hold_end_phase();
    due_hold_phase();
    due_wait_phase();
    due_unaware_phase();

    // Reset in mid-traffic, then run on
    $display("sched_tb: reset under traffic");
    traffic_on = 1;
    repeat (300) begin
      step();
      churn_entry_state();
    end
    traffic_on = 0;
    apply_reset();
    step();
    be_open <= 1'b1;
    random_phase(3000, 1);

    $display("sched_tb: %0d cycles, %0d picks, %0d checks", cycle, total_picks, checks);
    if (errors == 0) begin
      $display("sched_tb: 1 passed, 0 failed");
    end else begin
      $display("sched_tb: 0 passed, 1 failed (%0d errors)", errors);
      $error("sched_tb failed");
    end
    $finish;
  end

endmodule
