// Row-hammer tracker unit testbench

module lmf_rh_track_tb;
  import lmf_pkg::*;

  localparam int Entries = int'(LmfCfgDefault.tracker_entries);
  localparam int CountMax = 1023;
  localparam int TrackerDelay = 4;
  localparam int ErrorLimit = 20;
  localparam int NoStep = -100;

  logic                       clk;
  logic                       rst_n;
  rh_regs_t                   regs;
  logic                       open;
  logic                       be_act_valid;
  be_act_t                    be_act;
  logic                       be_ref_valid;
  be_ref_t                    be_ref;
  logic                       manage_valid;
  logic                       manage_ready;
  manage_req_t                manage;
  logic        [NumBanks-1:0] bank_hold;
  logic                       idle;
  logic                       request_taken;
  logic                       held_any;
  logic                       manage_error;

  lmf_rh_track dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs),
      .open         (open),
      .be_act_valid (be_act_valid),
      .be_act       (be_act),
      .be_ref_valid (be_ref_valid),
      .be_ref       (be_ref),
      .manage_valid (manage_valid),
      .manage_ready (manage_ready),
      .manage       (manage),
      .bank_hold    (bank_hold),
      .idle         (idle),
      .request_taken(request_taken),
      .held_any     (held_any),
      .manage_error (manage_error)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Reference model state, as of the current cycle
  typedef struct {
    bit valid;
    int row;
    int count;
  } ref_entry_t;

  typedef struct {
    bit written;
    bit top_valid;
    int top_row;
    int top_count;
    int lowest;
  } ref_summary_t;

  typedef struct {
    bit         valid;
    int         bank;
    ref_entry_t entry[Entries];
  } ref_write_t;

  int           model_raa           [     NumBanks];
  bit           model_hold          [     NumBanks];
  int           model_state         [  NumBankSets];
  bit           model_offer_valid;
  int           model_offer_set;
  bit           model_row_valid     [NumBankGroups];
  int           model_row           [NumBankGroups];
  int           model_last_taken;
  bit           model_taken_pulse;
  bit           model_error_pulse;

  // Reports of the previous cycle
  bit           last_act_valid;
  int           last_act_bank;
  int           last_act_row;
  bit           last_ref_valid;
  int           last_ref_kind;
  int           last_ref_rank;
  int           last_ref_bank;
  bit           last_enable;
  bit           last_open;

  // Tracker, in report order
  ref_entry_t   word                [     NumBanks] [ Entries];
  bit           word_written        [     NumBanks];
  bit           adjust_pending      [     NumBanks];
  bit           adjust_named        [     NumBanks];
  int           adjust_row          [     NumBanks];
  bit           take_named          [     NumBanks];
  int           take_row            [     NumBanks];
  longint       apply_cycle         [     NumBanks];
  ref_summary_t snapshot            [ TrackerDelay] [NumBanks];
  ref_write_t   expected_write      [ TrackerDelay];

  // Guarantee bookkeeping: activations and subtracted counts per row
  int           row_acts            [     NumBanks] [int];
  int           row_base            [     NumBanks] [int];
  int           bank_subtracted     [     NumBanks];
  bit           bank_saturated      [     NumBanks];

  // Back-end stand-in
  longint       report_due          [            $];
  int           report_set          [            $];
  int           act_rate;
  int           ref_rate;
  int           stray_rate;
  int           ready_rate;
  int           hot_rate;
  int           hot_bank;
  int           bank_span;
  int           row_pool;
  int           report_delay_max;
  int           same_cycle_rate;
  bit           cycling;
  int           cycle_row;
  int           cycle_bank;
  int           cycle_rows;
  int           cycle_base;

  // Directed stimulus of the next cycle
  bit           directed;
  bit           plan_act_valid;
  int           plan_act_bank;
  bit           plan_ref_valid;
  ref_kind_e    plan_ref_kind;
  int           plan_ref_set;
  bit           plan_ready;
  int           set_takes           [  NumBankSets];

  longint       cycle;
  longint       fall_cycle;
  int           errors;
  longint       checks;

  // Coverage of the scenarios
  int           takes_seen;
  int           errors_seen;
  int           hold_cycles;
  int           forward_update;
  int           forward_written;
  int           adjust_same_cycle;
  int           adjust_zeroed;
  int           adjust_merged;
  int           named_offers;
  int           raa_saturated;
  int           count_saturated;
  int           guarantee_checks;
  int           enable_with_traffic;
  int           resets_mid_stream;
  int           reports_at_reset;
  int           named_rows_cycling  [int];

  function automatic void fail(string message);
    errors++;
    $error("lmf_rh_track_tb: cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) begin
      $display("lmf_rh_track_tb: FAILED with %0d errors", errors);
      $finish;
    end
  endfunction

  // Bank coordinates
  function automatic int bank_index(int set, int group);
    return ((set / NumBanksPerGroup) * NumBankGroups + group) * NumBanksPerGroup +
        (set % NumBanksPerGroup);
  endfunction

  function automatic int set_of(int bank);
    return (bank / (NumBankGroups * NumBanksPerGroup)) * NumBanksPerGroup +
        (bank % NumBanksPerGroup);
  endfunction

  function automatic int rank_of(int bank);
    return bank / (NumBankGroups * NumBanksPerGroup);
  endfunction

  function automatic int group_of(int bank);
    return (bank / NumBanksPerGroup) % NumBankGroups;
  endfunction

  // Lowest count of a word, invalid entries counting 0
  function automatic int word_lowest(int bank);
    int lowest;
    lowest = CountMax;
    for (int entry = 0; entry < Entries; entry++) begin
      int count;
      count = word[bank][entry].valid ? word[bank][entry].count : 0;
      if (count < lowest) lowest = count;
    end
    return lowest;
  endfunction

  function automatic ref_summary_t summary_of(int bank);
    ref_summary_t summary;
    summary.written   = word_written[bank];
    summary.top_valid = 1'b0;
    summary.top_row   = 0;
    summary.top_count = 0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (word[bank][entry].valid &&
          (!summary.top_valid || word[bank][entry].count > summary.top_count)) begin
        summary.top_valid = 1'b1;
        summary.top_row   = word[bank][entry].row;
        summary.top_count = word[bank][entry].count;
      end
    end
    summary.lowest = word_lowest(bank);
    return summary;
  endfunction

  // Empty every word, as while counting is off
  function automatic void clear_tracker();
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int entry = 0; entry < Entries; entry++) word[bank][entry] = '{0, 0, 0};
      word_written[bank]   = 1'b0;
      adjust_pending[bank] = 1'b0;
      adjust_named[bank]   = 1'b0;
      take_named[bank]     = 1'b0;
      row_acts[bank].delete();
      row_base[bank].delete();
      bank_subtracted[bank] = 0;
      bank_saturated[bank]  = 1'b0;
    end
    for (int slot = 0; slot < TrackerDelay; slot++) expected_write[slot].valid = 1'b0;
  endfunction

  function automatic void model_reset();
    for (int bank = 0; bank < NumBanks; bank++) begin
      model_raa[bank]   = CountMax;
      model_hold[bank]  = 1'b0;
      apply_cycle[bank] = NoStep;
    end
    for (int set = 0; set < NumBankSets; set++) model_state[set] = 0;
    model_offer_valid = 1'b0;
    model_offer_set   = 0;
    model_last_taken  = NumBankSets - 1;
    model_taken_pulse = 1'b0;
    model_error_pulse = 1'b0;
    last_act_valid    = 1'b0;
    last_ref_valid    = 1'b0;
    last_enable       = 1'b0;
    last_open         = 1'b0;
    clear_tracker();
    for (int slot = 0; slot < TrackerDelay; slot++) begin
      for (int bank = 0; bank < NumBanks; bank++) snapshot[slot][bank] = summary_of(bank);
    end
  endfunction

  // Check the stated guarantee for every row the bank has seen
  function automatic void check_guarantee(int bank);
    int lowest;
    int row;
    if (bank_saturated[bank]) return;
    lowest = word_lowest(bank);
    if (row_acts[bank].num() == 0) return;
    row = 0;
    void'(row_acts[bank].first(row));
    do begin
      int estimate;
      int subtracted;
      estimate = lowest;
      for (int entry = 0; entry < Entries; entry++) begin
        if (word[bank][entry].valid && word[bank][entry].row == row) begin
          estimate = word[bank][entry].count;
        end
      end
      subtracted = bank_subtracted[bank] - (row_base[bank].exists(row) ? row_base[bank][row] : 0);
      guarantee_checks++;
      if (row_acts[bank][row] - subtracted > estimate) begin
        fail($sformatf(
             "bank %0d row %0h: %0d activations less %0d subtracted exceed estimate %0d",
             bank,
             row,
             row_acts[bank][row],
             subtracted,
             estimate
             ));
      end
    end while (row_acts[bank].next(
        row
    ));
  endfunction

  // Apply one activation to the model's word
  function automatic void apply_act(int bank, int row);
    int lowest;
    int hit;
    ref_write_t write;

    // Apply a pending adjustment first
    if (adjust_pending[bank]) begin
      lowest = word_lowest(bank);
      bank_subtracted[bank] += lowest;
      for (int entry = 0; entry < Entries; entry++) begin
        if (word[bank][entry].valid) word[bank][entry].count -= lowest;
        if (adjust_named[bank] && word[bank][entry].valid &&
            word[bank][entry].row == adjust_row[bank]) begin
          word[bank][entry].count = 0;
          row_acts[bank][adjust_row[bank]] = 0;
          row_base[bank][adjust_row[bank]] = bank_subtracted[bank];
          adjust_zeroed++;
        end
      end
      adjust_pending[bank] = 1'b0;
      apply_cycle[bank] = cycle;
    end

    // Count a hit, or replace the lowest entry
    hit = -1;
    for (int entry = 0; entry < Entries; entry++) begin
      if (word[bank][entry].valid && word[bank][entry].row == row) hit = entry;
    end
    if (hit >= 0) begin
      if (word[bank][hit].count == CountMax) begin
        count_saturated++;
        bank_saturated[bank] = 1'b1;
      end else begin
        word[bank][hit].count++;
      end
    end else begin
      int victim;
      lowest = word_lowest(bank);
      victim = 0;
      for (int entry = Entries - 1; entry >= 0; entry--) begin
        if ((word[bank][entry].valid ? word[bank][entry].count : 0) == lowest) victim = entry;
      end
      if (lowest == CountMax) begin
        count_saturated++;
        bank_saturated[bank] = 1'b1;
      end
      word[bank][victim] = '{1, row, (lowest == CountMax) ? CountMax : lowest + 1};
    end
    word_written[bank] = 1'b1;
    if (row_acts[bank].exists(row)) row_acts[bank][row]++;
    else row_acts[bank][row] = 1;
    check_guarantee(bank);

    // The word reaches the RAM two cycles on
    write.valid = 1'b1;
    write.bank  = bank;
    for (int entry = 0; entry < Entries; entry++) write.entry[entry] = word[bank][entry];
    expected_write[(cycle+2)%TrackerDelay] = write;
  endfunction

  // Advance the model by the inputs of this cycle
  function automatic void model_step();
    bit           take;
    bit           accepted;
    int           report_set_now;
    int           next_raa       [   NumBanks];
    int           next_state     [NumBankSets];
    ref_summary_t visible;

    take = model_offer_valid && manage_ready;
    report_set_now = last_ref_rank * NumBanksPerGroup + last_ref_bank;
    accepted = last_ref_valid && last_enable && last_ref_kind == int'(RefManage) &&
        model_state[report_set_now] == 2;

    // Counts, holds and states of the next cycle
    for (int bank = 0; bank < NumBanks; bank++) begin
      int value;
      int dec;
      dec = 0;
      if (last_ref_valid && last_enable) begin
        if (last_ref_kind == int'(RefAllBank) && rank_of(bank) == last_ref_rank) dec = regs.ref_dec;
        if (last_ref_kind == int'(RefSameBank) && set_of(bank) == report_set_now)
          dec = regs.ref_dec;
        if (accepted && set_of(bank) == report_set_now) dec = regs.raaimt;
      end
      value = model_raa[bank] + int'(last_act_valid && last_enable && last_act_bank == bank) - dec;
      if (value < 0) value = 0;
      if (value > CountMax) value = CountMax;
      next_raa[bank] = regs.enable ? value : CountMax;
      if (regs.enable && next_raa[bank] == CountMax && model_raa[bank] != CountMax) raa_saturated++;
    end
    for (int set = 0; set < NumBankSets; set++) begin
      bit need;
      need = 1'b0;
      for (int group = 0; group < NumBankGroups; group++) begin
        if (model_raa[bank_index(set, group)] >= regs.raaimt) need = 1'b1;
      end
      next_state[set] = model_state[set];
      if (model_state[set] == 0 && regs.enable && need) next_state[set] = 1;
      if (model_state[set] == 1 && take && model_offer_set == set) next_state[set] = 2;
      if (model_state[set] == 2 && accepted && report_set_now == set) next_state[set] = 0;
      if (!regs.enable) next_state[set] = 0;
    end

    // Offer of the next cycle
    if (!model_offer_valid || take) begin
      int pointer;
      bit found;
      int chosen;
      pointer = take ? model_offer_set : model_last_taken;
      found   = 1'b0;
      chosen  = 0;
      for (int step = 1; step <= NumBankSets; step++) begin
        int candidate;
        candidate = (pointer + step) % NumBankSets;
        if (!found && model_state[candidate] == 1 && !(take && candidate == model_offer_set)) begin
          found  = 1'b1;
          chosen = candidate;
        end
      end
      if (take) begin
        model_last_taken = model_offer_set;
        for (int group = 0; group < NumBankGroups; group++) begin
          int bank;
          bank = bank_index(model_offer_set, group);
          take_named[bank] = model_row_valid[group];
          take_row[bank] = model_row[group];
        end
      end
      model_offer_valid = found;
      model_offer_set   = chosen;
      for (int group = 0; group < NumBankGroups; group++) begin
        int bank;
        bit adjusting;
        bank = bank_index(chosen, group);
        visible = snapshot[(cycle-3)%TrackerDelay][bank];
        adjusting = adjust_pending[bank] || (apply_cycle[bank] + 3 > cycle);
        model_row_valid[group] = found && regs.name_enable && visible.written &&
            visible.top_valid && !adjusting && (visible.top_count - visible.lowest >= regs.row_min);
        model_row[group] = visible.top_row;
      end
    end
    if (!regs.enable) model_offer_valid = 1'b0;

    // Tracker, in report order: a management report before an activation of its cycle
    if (!regs.enable) begin
      clear_tracker();
    end else begin
      if (accepted) begin
        for (int group = 0; group < NumBankGroups; group++) begin
          int bank;
          bank = bank_index(report_set_now, group);
          if (adjust_pending[bank]) begin
            adjust_merged++;
          end else begin
            adjust_pending[bank] = 1'b1;
            adjust_named[bank]   = take_named[bank];
            adjust_row[bank]     = take_row[bank];
          end
        end
      end
      if (last_act_valid && last_enable) begin
        if (accepted && set_of(last_act_bank) == report_set_now) adjust_same_cycle++;
        apply_act(last_act_bank, last_act_row);
      end
    end
    for (int bank = 0; bank < NumBanks; bank++)
    snapshot[cycle%TrackerDelay][bank] = summary_of(bank);

    for (int bank = 0; bank < NumBanks; bank++) begin
      model_hold[bank] = regs.enable && model_raa[bank] >= regs.raammt;
      model_raa[bank]  = next_raa[bank];
    end
    for (int set = 0; set < NumBankSets; set++) model_state[set] = next_state[set];
    model_taken_pulse = take;
    model_error_pulse = last_ref_valid && last_enable && last_ref_kind == int'(RefManage) &&
        !accepted && last_open;

    // Keep this cycle's reports
    last_act_valid = be_act_valid;
    last_act_bank = {be_act.rank, be_act.bank_group, be_act.bank};
    last_act_row = be_act.row;
    last_ref_valid = be_ref_valid;
    last_ref_kind = int'(be_ref.kind);
    last_ref_rank = be_ref.rank;
    last_ref_bank = be_ref.bank;
    last_enable = regs.enable;
    last_open = open;
  endfunction

  // Compare the design with the model in the current cycle
  function automatic void check_outputs();
    ref_write_t expected;
    bit any_hold;

    any_hold = 1'b0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      checks++;
      if (bank_hold[bank] !== model_hold[bank]) begin
        fail($sformatf("bank %0d hold %b, expected %b", bank, bank_hold[bank], model_hold[bank]));
      end
      if (model_hold[bank]) any_hold = 1'b1;
      if (dut.u_count.raa[set_of(bank)][group_of(bank)] !== RaaWidth'(model_raa[bank])) begin
        fail($sformatf(
             "bank %0d count %0d, expected %0d",
             bank,
             dut.u_count.raa[set_of(
                 bank
             )][group_of(
                 bank
             )],
             model_raa[bank]
             ));
      end
    end
    if (any_hold) hold_cycles++;
    checks += 5;
    if (held_any !== any_hold) fail($sformatf("held_any %b, expected %b", held_any, any_hold));
    if (idle !== model_idle()) fail($sformatf("idle %b, expected %b", idle, model_idle()));
    if (request_taken !== model_taken_pulse) begin
      fail($sformatf("request_taken %b, expected %b", request_taken, model_taken_pulse));
    end
    if (manage_error !== model_error_pulse) begin
      fail($sformatf("manage_error %b, expected %b", manage_error, model_error_pulse));
    end
    if (manage_error === 1'b1) errors_seen++;
    if (manage_valid !== model_offer_valid) begin
      fail(
          $sformatf(
          "manage_valid %b, expected %b (set %0d)", manage_valid, model_offer_valid, model_offer_set
          ));
    end else if (model_offer_valid) begin
      bit named;
      named = 1'b0;
      if (int'({manage.rank, manage.bank}) != model_offer_set) begin
        fail($sformatf("offer of set %0d, expected %0d", {manage.rank, manage.bank}, model_offer_set
             ));
      end
      for (int group = 0; group < NumBankGroups; group++) begin
        if (manage.row_valid[group] !== model_row_valid[group]) begin
          fail($sformatf(
               "set %0d group %0d row_valid %b, expected %b",
               model_offer_set,
               group,
               manage.row_valid[group],
               model_row_valid[group]
               ));
        end else if (model_row_valid[group] && manage.row[group] !== row_t'(model_row[group])) begin
          fail($sformatf(
               "set %0d group %0d row %0h, expected %0h",
               model_offer_set,
               group,
               manage.row[group],
               model_row[group]
               ));
        end
        if (model_row_valid[group]) named = 1'b1;
      end
      if (named && manage_ready) named_offers++;
    end

    // Words written and the per-bank tracker state, away from a fall of the enable
    expected = expected_write[cycle%TrackerDelay];
    expected_write[cycle%TrackerDelay].valid = 1'b0;
    if (cycle >= fall_cycle + TrackerDelay) begin
      if (dut.u_tracker.write_valid !== expected.valid) begin
        fail($sformatf("word write %b, expected %b", dut.u_tracker.write_valid, expected.valid));
      end else if (expected.valid) begin
        if (int'(dut.u_tracker.write_bank) != expected.bank) begin
          fail(
              $sformatf(
              "word of bank %0d written, expected bank %0d", dut.u_tracker.write_bank, expected.bank
              ));
        end
        for (int entry = 0; entry < Entries; entry++) begin
          checks++;
          if (dut.u_tracker.write_word.entry[entry].valid !== expected.entry[entry].valid ||
              (expected.entry[entry].valid &&
               (dut.u_tracker.write_word.entry[entry].row !== row_t'(expected.entry[entry].row) ||
                dut.u_tracker.write_word.entry[entry].count !==
                TrackCountWidth'(expected.entry[entry].count)))) begin
            fail($sformatf(
                 "bank %0d entry %0d is %b %0h %0d, expected %b %0h %0d",
                 expected.bank,
                 entry,
                 dut.u_tracker.write_word.entry[entry].valid,
                 dut.u_tracker.write_word.entry[entry].row,
                 dut.u_tracker.write_word.entry[entry].count,
                 expected.entry[entry].valid,
                 expected.entry[entry].row,
                 expected.entry[entry].count
                 ));
          end
        end
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        ref_summary_t visible;
        visible = snapshot[(cycle-3)%TrackerDelay][bank];
        checks++;
        if (dut.u_tracker.written[bank] !== visible.written) begin
          fail(
              $sformatf(
              "bank %0d written %b, expected %b", bank, dut.u_tracker.written[bank], visible.written
              ));
        end else if (visible.written &&
                     (dut.u_tracker.highest_valid[bank] !== visible.top_valid ||
                      dut.u_tracker.lowest_count[bank] !== TrackCountWidth'(visible.lowest) ||
                      (visible.top_valid &&
                       (dut.u_tracker.highest_row[bank] !== row_t'(visible.top_row) ||
                        dut.u_tracker.highest_count[bank] !==
                        TrackCountWidth'(visible.top_count))))) begin
          fail($sformatf(
               "bank %0d highest %b %0h %0d lowest %0d, expected %b %0h %0d lowest %0d",
               bank,
               dut.u_tracker.highest_valid[bank],
               dut.u_tracker.highest_row[bank],
               dut.u_tracker.highest_count[bank],
               dut.u_tracker.lowest_count[bank],
               visible.top_valid,
               visible.top_row,
               visible.top_count,
               visible.lowest
               ));
        end
      end
    end

    // Note the forwarding cases
    if (dut.u_tracker.update_valid && dut.u_tracker.forward_write) forward_update++;
    if (dut.u_tracker.update_valid && !dut.u_tracker.forward_write &&
        dut.u_tracker.forward_written) begin
      forward_written++;
    end
  endfunction

  // Drive the reports and manage_ready of the current cycle
  function automatic void drive_inputs();
    int bank;
    int row;
    bit forced_act;
    bit take_now;

    be_act_valid = 1'b0;
    be_ref_valid = 1'b0;
    be_act = '0;
    be_ref = '0;
    forced_act = 1'b0;

    // Drive the planned reports alone in a directed case
    if (directed) begin
      manage_ready = plan_ready;
      if (manage_valid && manage_ready && rst_n) begin
        takes_seen++;
        set_takes[{manage.rank, manage.bank}]++;
      end
      if (plan_act_valid) begin
        be_act_valid      = 1'b1;
        be_act.rank       = RankWidth'(rank_of(plan_act_bank));
        be_act.bank_group = BankGroupWidth'(group_of(plan_act_bank));
        be_act.bank       = BankWidth'(plan_act_bank % NumBanksPerGroup);
        be_act.row        = row_t'(plan_act_bank);
      end
      if (plan_ref_valid) begin
        be_ref_valid = 1'b1;
        be_ref.kind  = plan_ref_kind;
        be_ref.rank  = RankWidth'(plan_ref_set / NumBanksPerGroup);
        be_ref.bank  = BankWidth'(plan_ref_set % NumBanksPerGroup);
      end
      plan_act_valid = 1'b0;
      plan_ref_valid = 1'b0;
      return;
    end

    manage_ready = ($urandom_range(99) < ready_rate);
    take_now = manage_valid && manage_ready && rst_n;
    if (take_now) begin
      takes_seen++;
      set_takes[{manage.rank, manage.bank}]++;
      report_due.push_back(cycle + $urandom_range(report_delay_max));
      report_set.push_back({manage.rank, manage.bank});
    end

    // Report the oldest management operation that is due
    if (report_due.size() != 0 && report_due[0] <= cycle) begin
      int set;
      set = report_set[0];
      void'(report_due.pop_front());
      void'(report_set.pop_front());
      be_ref_valid = 1'b1;
      be_ref.kind  = RefManage;
      be_ref.rank  = RankWidth'(set / NumBanksPerGroup);
      be_ref.bank  = BankWidth'(set % NumBanksPerGroup);
      if ($urandom_range(99) < same_cycle_rate) begin
        int group;
        group = $urandom_range(NumBankGroups - 1);
        bank = bank_index(set, group);
        forced_act = 1'b1;
        row = take_named[bank] && $urandom_range(1) ? take_row[bank] : $urandom_range(row_pool - 1);
      end
    end else if ($urandom_range(999) < ref_rate) begin
      be_ref_valid = 1'b1;
      be_ref.kind  = $urandom_range(1) ? RefAllBank : RefSameBank;
      be_ref.rank  = RankWidth'($urandom_range(NumRanks - 1));
      be_ref.bank  = BankWidth'($urandom_range(NumBanksPerGroup - 1));
    end else if ($urandom_range(999) < stray_rate) begin
      be_ref_valid = 1'b1;
      be_ref.kind  = RefManage;
      be_ref.rank  = RankWidth'($urandom_range(NumRanks - 1));
      be_ref.bank  = BankWidth'($urandom_range(NumBanksPerGroup - 1));
    end

    // Activations
    if (forced_act) begin
      be_act_valid = 1'b1;
    end else if (cycling) begin
      be_act_valid = 1'b1;
      bank = cycle_bank;
      row = cycle_base + cycle_row;
      cycle_row = (cycle_row + 1) % cycle_rows;
    end else if ($urandom_range(99) < act_rate) begin
      be_act_valid = 1'b1;
      if ($urandom_range(99) < hot_rate) bank = hot_bank;
      else bank = $urandom_range(bank_span - 1);
      row = $urandom_range(row_pool - 1);
      if ($urandom_range(99) < 30) row = bank % row_pool;
    end
    if (be_act_valid) begin
      be_act.rank       = RankWidth'(rank_of(bank));
      be_act.bank_group = BankGroupWidth'(group_of(bank));
      be_act.bank       = BankWidth'(bank % NumBanksPerGroup);
      be_act.row        = row_t'(row);
    end
  endfunction

  // Run one cycle: drive, check at the falling edge, step the model
  task automatic run_cycle();
    drive_inputs();
    @(negedge clk);
    if (rst_n) begin
      check_outputs();
      model_step();
    end
    @(posedge clk);
    cycle++;
    #1;
  endtask

  task automatic run(int cycles);
    for (int count = 0; count < cycles; count++) run_cycle();
  endtask

  // Idle: every set NONE, and with counting on no set needing management
  function automatic bit model_idle();
    for (int set = 0; set < NumBankSets; set++) if (model_state[set] != 0) return 1'b0;
    if (!regs.enable) return 1'b1;
    for (int bank = 0; bank < NumBanks; bank++) if (model_raa[bank] >= regs.raaimt) return 1'b0;
    return 1'b1;
  endfunction

  // Stop activations and serve every request until all sets are idle
  task automatic drain();
    int saved_act;
    int saved_stray;
    int saved_ready;
    bit saved_cycling;
    saved_act     = act_rate;
    saved_stray   = stray_rate;
    saved_ready   = ready_rate;
    saved_cycling = cycling;
    act_rate      = 0;
    stray_rate    = 0;
    ready_rate    = 100;
    cycling       = 1'b0;
    for (int count = 0; count < 20000 && !(model_idle() && report_due.size() == 0); count++) begin
      run_cycle();
    end
    if (!model_idle()) fail("sets still not idle after draining");
    act_rate   = saved_act;
    stray_rate = saved_stray;
    ready_rate = saved_ready;
    cycling    = saved_cycling;
  endtask

  // Write the protected fields, as firmware may only while idle
  task automatic write_regs(rh_regs_t value);
    if (!model_idle()) fail("fields written while not idle");
    if (regs.enable && !value.enable) fall_cycle = cycle;
    regs = value;
  endtask

  // Write the fields whatever the state, as the unit itself allows
  task automatic force_regs(rh_regs_t value);
    if (regs.enable && !value.enable) fall_cycle = cycle;
    regs = value;
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    be_act_valid = 1'b0;
    be_ref_valid = 1'b0;
    manage_ready = 1'b0;
    regs = rh_regs_default();
    open = 1'b0;
    model_reset();
    repeat (2) @(posedge clk);
    cycle += 2;
    #1;
    rst_n = 1'b1;
    fall_cycle = cycle;
  endtask

  function automatic rh_regs_t fields(int raaimt, int raammt, int ref_dec, int row_min,
                                      bit name_enable);
    rh_regs_t value;
    value.enable      = 1'b1;
    value.name_enable = name_enable;
    value.raaimt      = RaaWidth'(raaimt);
    value.raammt      = RaaWidth'(raammt);
    value.ref_dec     = RaaWidth'(ref_dec);
    value.row_min     = TrackCountWidth'(row_min);
    return value;
  endfunction

  task automatic set_traffic(int act, int ref_permille, int stray_permille, int ready, int hot,
                             int span, int pool, int delay_max, int same_cycle);
    act_rate         = act;
    ref_rate         = ref_permille;
    stray_rate       = stray_permille;
    ready_rate       = ready;
    hot_rate         = hot;
    hot_bank         = $urandom_range(NumBanks - 1);
    bank_span        = span;
    row_pool         = pool;
    report_delay_max = delay_max;
    same_cycle_rate  = same_cycle;
  endtask

  function automatic void require(int count, string what);
    $display("lmf_rh_track_tb: %0d %s", count, what);
    if (count == 0) fail($sformatf("no %s", what));
  endfunction


  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic int set_on_offer();
    return int'({manage.rank, manage.bank});
  endfunction

  function automatic bit states_none();
    for (int set = 0; set < NumBankSets; set++) begin
      if (dut.u_count.state[set] != 2'd0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Run one cycle with one planned report
  task automatic act_once(int bank);
    plan_act_valid = 1'b1;
    plan_act_bank  = bank;
    run_cycle();
  endtask

  task automatic report_once(ref_kind_e kind, int set);
    plan_ref_valid = 1'b1;
    plan_ref_kind  = kind;
    plan_ref_set   = set;
    run_cycle();
  endtask

  // Bring a bank of the set to RAAIMT and wait for the set to turn pending
  task automatic make_pending(int set);
    int bank;
    bank = bank_index(set, 0);
    for (int count = model_raa[bank]; count < int'(regs.raaimt); count++) act_once(bank);
    run(3);
    expect_true(dut.u_count.state[set] == 2'd1, $sformatf("set %0d not pending", set));
  endtask

  // Take the request on offer and return its set
  task automatic take_offer(output int set);
    for (int count = 0; count < 50 && manage_valid !== 1'b1; count++) run_cycle();
    expect_true(manage_valid === 1'b1, "no request offered to take");
    set = set_on_offer();
    plan_ready = 1'b1;
    run_cycle();
    plan_ready = 1'b0;
  endtask

  // Take and report every request until the sets are idle
  task automatic serve_directed();
    int set;
    for (int count = 0; count < 64 && !model_idle(); count++) begin
      take_offer(set);
      report_once(RefManage, set);
      run(1);
    end
    run(4);
    expect_true(model_idle() && idle === 1'b1, "sets not idle after serving the directed case");
  endtask

  // Check the counts and the operations that follow setting the enable
  task automatic case_enable_counts();
    rh_regs_t value;
    int       operations;
    $display("lmf_rh_track_tb: counts after setting the enable");
    drain();
    value = rh_regs_default();
    write_regs(value);
    set_traffic(0, 0, 0, 100, 0, NumBanks, 16, 3, 0);
    run(10);
    for (int set = 0; set < NumBankSets; set++) set_takes[set] = 0;
    value.enable = 1'b1;
    write_regs(value);
    #1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      expect_true(dut.u_count.raa[set_of(bank)][group_of(bank)] == RaaWidth'(CountMax), $sformatf(
                  "bank %0d count not at the maximum when the enable is set", bank));
    end
    expect_true(idle === 1'b0, "idle high in the first cycle with the enable set");
    run(1);
    expect_true(bank_hold === '1, "not every bank held in the cycle after the enable was set");
    drain();

    // Count the decrements of RAAIMT that bring the maximum below RAAIMT
    operations = 0;
    for (int count = CountMax; count >= int'(value.raaimt); count -= int'(value.raaimt)) begin
      operations++;
    end
    for (int set = 0; set < NumBankSets; set++) begin
      expect_true(set_takes[set] == operations, $sformatf(
                  "set %0d took %0d operations, expected %0d", set, set_takes[set], operations));
    end
    $display("lmf_rh_track_tb: %0d management operations per set at RAAIMT %0d", operations,
             value.raaimt);
  endtask

  // Keep idle low from a report that leaves a bank at RAAIMT until the set turns pending
  task automatic case_idle_report();
    int set;
    int bank;
    int taken;
    $display("lmf_rh_track_tb: idle from a management report to the set turning pending");
    write_regs(fields(8, 40, 4, 2, 1'b1));
    drain();
    directed = 1'b1;
    set = 2;
    bank = bank_index(set, 3);
    for (int count = model_raa[bank]; count < 2 * int'(regs.raaimt); count++) act_once(bank);
    take_offer(taken);
    expect_true(taken == set, $sformatf("set %0d taken, expected %0d", taken, set));
    run(2);
    expect_true(idle === 1'b0, "idle high with a request taken");

    // Report in cycle t, checked from cycle t + 1
    report_once(RefManage, set);
    expect_true(idle === 1'b0 && dut.u_count.state[set] == 2'd2,
                "idle high or set not taken a cycle after its report");
    run_cycle();
    expect_true(dut.u_count.state[set] == 2'd0, "set not NONE two cycles after its report");
    expect_true(dut.u_count.raa[set][3] == RaaWidth'(regs.raaimt),
                "count not lowered by RAAIMT two cycles after the report");
    expect_true(idle === 1'b0, "idle high while a NONE set needs management");
    run_cycle();
    expect_true(idle === 1'b0 && dut.u_count.state[set] == 2'd1,
                "idle high or set not pending three cycles after its report");
    run_cycle();
    expect_true(manage_valid === 1'b1 && set_on_offer() == set,
                "set not offered four cycles after its report");

    // Report again, leaving every count below RAAIMT: idle rises with NONE
    take_offer(taken);
    report_once(RefManage, set);
    expect_true(idle === 1'b0, "idle high a cycle after the last report");
    run_cycle();
    expect_true(idle === 1'b1, "idle low two cycles after the last report");
    directed = 1'b0;
  endtask

  // Offer every other pending set before any set twice
  task automatic case_round_robin();
    int newly[6] = '{4, 2, 5, 3, 6, 4};
    int waiting[$];
    int order[$];
    int taken;
    bit seen[NumBankSets];
    $display("lmf_rh_track_tb: round robin from the set taken");
    directed = 1'b1;

    // Leave the pointer at set 2 and set 0 on offer
    make_pending(2);
    take_offer(taken);
    expect_true(taken == 2, $sformatf("set %0d taken, expected 2", taken));
    report_once(RefManage, 2);
    run(2);
    make_pending(0);
    make_pending(3);
    make_pending(1);
    make_pending(7);
    expect_true(manage_valid === 1'b1 && set_on_offer() == 0, "set 0 not on offer");

    // Turn one set pending before each take, as soon as it is NONE
    taken = -1;
    for (int step = 0; step < 2 * NumBankSets && taken != 7; step++) begin
      if (step < 6) waiting.push_back(newly[step]);
      for (int index = 0; index < waiting.size();) begin
        if (model_state[waiting[index]] == 0) begin
          make_pending(waiting[index]);
          waiting.delete(index);
        end else begin
          index++;
        end
      end
      take_offer(taken);
      if (taken != 7) begin
        order.push_back(taken);
        report_once(RefManage, taken);
        run(1);
      end
    end
    $display("lmf_rh_track_tb: %0d takes of other sets before set 7: %p", order.size(), order);
    expect_true(taken == 7, "set 7 never taken");
    expect_true(order.size() <= NumBankSets - 1, $sformatf(
                "set 7 offered after %0d takes of other sets", order.size()));
    foreach (order[index]) begin
      expect_true(!seen[order[index]], $sformatf("set %0d offered twice before set 7", order[index]
                  ));
      seen[order[index]] = 1'b1;
    end
    report_once(RefManage, 7);
    serve_directed();
    directed = 1'b0;
  endtask

  // Clear the enable in cycle w + 1, with late activations reported in cycles
  // w - 2 and w (the cycle of the clearing write) that bring two sets to RAAIMT
  // Without requests the write is one that the protection lets through.
  task automatic case_enable_clear(bit with_requests, bit take_at_clear);
    rh_regs_t value;
    int       taken;
    int       early_bank;
    int       late_bank;
    $display("lmf_rh_track_tb: enable cleared, requests %0d, take at the clear %0d", with_requests,
             take_at_clear);
    directed = 1'b1;
    if (with_requests) begin
      make_pending(1);
      take_offer(taken);
      expect_true(taken == 1, $sformatf("set %0d taken, expected 1", taken));
      make_pending(5);
      make_pending(6);
      expect_true(manage_valid === 1'b1 && set_on_offer() == 5, "set 5 not on offer");
      expect_true(dut.u_count.state[1] == 2'd2, "set 1 not taken");
    end
    early_bank = bank_index(3, 1);
    late_bank  = bank_index(4, 1);
    for (int count = model_raa[early_bank]; count < int'(regs.raaimt) - 1; count++) begin
      act_once(early_bank);
    end
    for (int count = model_raa[late_bank]; count < int'(regs.raaimt) - 1; count++) begin
      act_once(late_bank);
    end
    run(3);

    // Activations of cycles w - 2 and w
    act_once(early_bank);
    if (!with_requests) expect_true(idle === 1'b1, "idle low in the write's first cycle");
    run_cycle();
    act_once(late_bank);
    value = regs;
    value.enable = 1'b0;
    force_regs(value);
    expect_true(dut.u_count.state[3] == 2'd1,
                "set 3 not pending in the first cycle with the enable clear");
    if (!with_requests)
      expect_true(manage_valid === 1'b0, "request offered after a protected clear");
    plan_ready = take_at_clear;
    if (with_requests) report_once(RefManage, 1);
    else run_cycle();
    plan_ready = 1'b0;
    expect_true(manage_valid === 1'b0, "request still offered a cycle after the enable was clear");
    expect_true(request_taken === (with_requests && take_at_clear),
                "request_taken wrong after a take at the clear");
    expect_true(states_none(), "request state kept a cycle after the enable was clear");
    expect_true(idle === 1'b1, "idle low with the enable clear and every set NONE");

    // Reports with the enable clear change nothing and raise no error
    for (int count = 0; count < 24; count++) begin
      case (count % 4)
        0: act_once((count % 8 == 0) ? early_bank : late_bank);
        1: report_once(RefManage, 5);
        2: report_once(RefManage, 1);
        default: report_once(RefManage, 6);
      endcase
      expect_true(manage_valid === 1'b0 && idle === 1'b1 && states_none(),
                  "request offered or state left NONE with the enable clear");
      expect_true(manage_error === 1'b0, "management error with the enable clear");
      expect_true(bank_hold === '0, "bank held with the enable clear");
    end

    // Set the enable again and serve the requests of every set
    write_regs(fields(256, 300, 16, 2, 1'b1));
    directed = 1'b0;
    set_traffic(0, 0, 0, 100, 0, NumBanks, 16, 3, 0);
    drain();
  endtask

  initial begin
    rh_regs_t value;
    int       raaimt;

    cycle = 10;
    errors = 0;
    checks = 0;
    cycling = 1'b0;
    directed = 1'b0;
    plan_act_valid = 1'b0;
    plan_ref_valid = 1'b0;
    plan_ready = 1'b0;
    manage_ready = 1'b0;
    be_act_valid = 1'b0;
    be_ref_valid = 1'b0;
    be_act = '0;
    be_ref = '0;
    set_traffic(0, 0, 0, 100, 0, NumBanks, 16, 4, 0);
    reset_block();

    // Reports before the subchannel opens are ignored without error
    $display("lmf_rh_track_tb: reports before open");
    set_traffic(60, 50, 200, 50, 0, NumBanks, 16, 4, 0);
    run(40);
    open = 1'b1;
    run(40);

    // Set the enable with traffic before it
    $display("lmf_rh_track_tb: enable with traffic before");
    stray_rate = 0;
    run(200);
    write_regs(fields(16, 40, 8, 2, 1'b1));
    run(1);
    enable_with_traffic++;
    if (bank_hold !== '1) fail("not every bank held in the cycle after the enable was set");
    run(3000);

    // Random phases
    for (int phase = 0; phase < 24; phase++) begin
      int act;
      int ready;
      act   = $urandom_range(100, 20);
      ready = (phase % 6 == 5) ? 0 : $urandom_range(100, 5);
      set_traffic(act, $urandom_range(80, 5), $urandom_range(10), ready, $urandom_range(90),
                  (phase % 3 == 0) ? 8 : NumBanks, (phase % 2 == 0) ? 6 : 20, phase % 8, 30);
      $display("lmf_rh_track_tb: phase %0d, act %0d%%, ready %0d%%, hot bank %0d at %0d%%", phase,
               act, ready, hot_bank, hot_rate);
      run(2500);

      // Change the fields while idle now and then
      if (phase % 4 == 3) begin
        drain();
        raaimt = $urandom_range(40, 4);
        value = fields(
            raaimt,
            raaimt + $urandom_range(
                60
            ),
            $urandom_range(
                raaimt
            ),
            $urandom_range(
                6
            ),
            $urandom_range(
                3) != 0
        );
        $display("lmf_rh_track_tb: RAAIMT %0d RAAMMT %0d REF_DEC %0d ROW_MIN %0d NAME_ENABLE %0d",
                 value.raaimt, value.raammt, value.ref_dec, value.row_min, value.name_enable);
        write_regs(value);
      end

      // Turn counting off and on again while idle
      if (phase == 9) begin
        drain();
        value = regs;
        value.enable = 1'b0;
        write_regs(value);
        run(300);
        value.enable = 1'b1;
        write_regs(value);
        enable_with_traffic++;
      end

      // Clear the enable in mid-stream, with requests pending and taken
      if (phase == 17) begin
        value = regs;
        value.enable = 1'b0;
        force_regs(value);
        run(200);
        value.enable = 1'b1;
        write_regs(value);
        enable_with_traffic++;
      end

      // Reset in the middle of the stream
      if (phase == 13 || phase == 20) begin
        set_traffic(100, 0, 0, 0, 0, 8, 6, 0, 0);
        run(400);
        report_delay_max = 60;
        ready_rate = 100;
        run(20);
        $display("lmf_rh_track_tb: reset with %0d reports outstanding", report_due.size());
        reports_at_reset += report_due.size();
        reset_block();
        resets_mid_stream++;
        run(30);
        open = 1'b1;
        run(100);
        write_regs(fields(12, 30, 6, 2, 1'b1));
      end
    end

    // Directed cases of the enable, idle and round-robin rules
    drain();
    case_enable_counts();
    case_idle_report();
    case_round_robin();
    case_enable_clear(1'b1, 1'b0);
    case_enable_clear(1'b1, 1'b1);
    case_enable_clear(1'b0, 1'b0);

    // One bank cycling through 16 rows with 8 entries
    $display("lmf_rh_track_tb: 16 rows cycling in one bank");
    drain();
    write_regs(fields(32, 200, 16, 4, 1'b1));
    set_traffic(0, 30, 0, 100, 0, NumBanks, 16, 6, 0);
    cycle_bank = 21;
    cycle_rows = 16;
    cycle_base = 0;
    cycle_row  = 0;
    cycling    = 1'b1;
    for (int count = 0; count < 40000; count++) begin
      run_cycle();
      if (manage_valid && manage_ready && int'({manage.rank, manage.bank}) == set_of(
              cycle_bank
          ) && manage.row_valid[group_of(
              cycle_bank
          )]) begin
        named_rows_cycling[int'(manage.row[group_of(cycle_bank)])] = 1;
      end
    end
    cycling = 1'b0;
    $display("lmf_rh_track_tb: cycling bank named %0d of its %0d rows", named_rows_cycling.num(),
             cycle_rows);

    // Saturate one row's count and the bank's activation count
    $display("lmf_rh_track_tb: saturation");
    drain();
    set_traffic(0, 0, 0, 0, 0, NumBanks, 16, 2, 0);
    cycle_bank = 5;
    cycle_rows = 1;
    cycle_row  = 0;
    for (int row = 0; row < Entries; row++) begin
      cycle_base = 100 + row;
      cycling    = 1'b1;
      run(1030);
    end
    cycling  = 1'b0;
    act_rate = 100;
    hot_rate = 100;
    hot_bank = 5;
    row_pool = 2 * Entries + 4;
    run(50);
    drain();

    $display("lmf_rh_track_tb: %0d cycles, %0d checks", cycle, checks);
    require(takes_seen, "requests taken");
    require(errors_seen, "error pulses");
    require(hold_cycles, "cycles with a bank held");
    require(forward_update, "updates forwarded from the write stage");
    require(forward_written, "updates forwarded from the written word");
    require(adjust_same_cycle, "activations in the cycle of their set's management report");
    require(adjust_zeroed, "named entries zeroed");
    require(adjust_merged, "reports with an adjustment still pending");
    require(named_offers, "requests taken with a named row");
    require(raa_saturated, "activation counts saturated");
    require(count_saturated, "row counts saturated");
    require(guarantee_checks, "rows checked against the guarantee");
    require(enable_with_traffic, "enables with traffic before");
    require(resets_mid_stream, "resets in mid-stream");
    require(reports_at_reset, "management reports outstanding at a reset");
    if (errors == 0) begin
      $display("lmf_rh_track_tb: PASSED");
    end else begin
      $display("lmf_rh_track_tb: FAILED with %0d errors", errors);
      $error("lmf_rh_track_tb: FAILED");
    end
    $finish;
  end

endmodule
