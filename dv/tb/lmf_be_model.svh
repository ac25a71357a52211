// Back-end model

typedef struct {
  longint unsigned due;
  longint unsigned order;
  rob_tag_t tag;
  line_data_t data;
  bit error;
  int epoch;
} be_return_t;

typedef struct {
  longint unsigned due;
  int epoch;
} be_credit_t;

typedef struct {
  longint unsigned due;
  be_evt_t evt;
  int bank;
} be_event_t;

// Bank sets of same-bank refresh: set = rank x 4 + bank
function automatic int set_of_bank(int bank);
  return (bank / (NumBankGroups * NumBanksPerGroup)) * NumBanksPerGroup + bank % NumBanksPerGroup;
endfunction

function automatic int set_of_dram(dram_addr_t dram);
  return int'(dram.rank) * NumBanksPerGroup + int'(dram.bank);
endfunction

function automatic int bank_in_set(int set, int group);
  return (set / NumBanksPerGroup) * NumBankGroups * NumBanksPerGroup + group * NumBanksPerGroup +
      set % NumBanksPerGroup;
endfunction

typedef enum int {
  RefreshAllBank,
  RefreshSameBank
} refresh_mode_e;

typedef enum int {
  SetRefreshEarly,
  SetRefreshForced,
  SetRefreshPlaced,
  SetManage
} set_refresh_kind_e;

// Readiness of the back end for management requests
typedef enum int {
  ManageReadyAlways,
  ManageReadyRandom,
  ManageReadyDelayed,
  ManageReadyNever
} manage_ready_e;

typedef struct {
  manage_req_t req;
  longint unsigned taken;
  int epoch;
} be_manage_t;

typedef struct {
  be_ref_t report;
  longint unsigned start;
  int epoch;
} be_ref_report_t;

// One refresh level as the block sees it. Commands may reach the rank or set
// in the first four cycles of the level and again from the fourth cycle after
// it falls.
class refresh_level;
  localparam int Allowance = 4;
  bit high;
  longint unsigned rise;
  bit ended;
  longint unsigned ended_rise;
  longint unsigned ended_fall;

  function void update(bit level, longint unsigned cycle);
    if (level && !high) rise = cycle;
    if (!level && high) begin
      ended = 1;
      ended_rise = rise;
      ended_fall = cycle;
    end
    high = level;
  endfunction

  // Keep the last finished level as well, because a new level can rise
  // before the window of the last one has closed
  function bit blocks(longint unsigned cycle);
    if (high && cycle >= rise + Allowance) return 1;
    return ended && cycle >= ended_rise + Allowance && cycle < ended_fall + Allowance;
  endfunction

  function bit fourth_cycle(longint unsigned cycle);
    return high && cycle == rise + Allowance - 1;
  endfunction

  function string describe();
    if (high) return $sformatf("high since cycle %0d", rise);
    return $sformatf("high in cycles %0d to %0d", ended_rise, ended_fall - 1);
  endfunction
endclass

class be_model;
  localparam longint unsigned Never = '1;
  int subch;
  virtual lmf_be_if vif;
  int credits_total;

  // Timing knobs, in cycles
  int credit_delay_min = 1;
  int credit_delay_max = 3;
  int busy_cycles = 4;
  int row_miss_extra = 8;
  int latency_min = 8;
  int latency_max = 40;
  int event_delay = 2;
  int refresh_period = 0;
  int refresh_length = 0;
  int error_percent = 0;
  int close_percent = 0;
  int reset_policy = 0;  // 0 random, 1 finish, 2 drop

  // Same-bank refresh: t_REFI, t_RFCsb, postponement limit and the spacing of
  // early refreshes of one set
  refresh_mode_e refresh_mode = RefreshAllBank;
  int refresh_interval = 1404;
  int set_refresh_length = 47;
  int postpone_limit = 4;
  int early_spacing = 152;
  bit back_off = 1;

  // Activation reports: delay from the ACT to its report, 0 to 4, or -1 for a
  // random delay per ACT
  localparam int ActReportDelay = 4;
  int act_report_delay = 2;

  // Management requests: readiness, the cycles from a take to the earliest
  // start and the limit on that time, and the spacing of an operation
  // from the all-bank refreshes of its rank and from the refreshes and
  // operations of its set (the first and third of three starts)
  manage_ready_e manage_ready_mode = ManageReadyAlways;
  int manage_ready_percent = 50;
  int manage_ready_delay = 0;
  int manage_start_delay = 2;
  int manage_start_limit = 768;
  int manage_refresh_gap = 256;
  int set_op_spacing = 303;

  // Keep a command's credit until its ACT also with tracking off, for a
  // comparison of the two
  bit credit_after_act = 0;

  // Return the earliest due credit rather than the oldest command's. A command
  // that waits for an operation of its set keeps its credit until its ACT, and
  // in command order it would hold back the credits of every later command.
  bit credits_by_due = 0;

  // Tracking fields as the bench last saw them written, for the count mirror
  rh_regs_t rh;
  int hold_margin = 25;

  // Reads of one line, by DRAM key, return this many cycles after they start
  longint unsigned slow_key = '1;
  int slow_latency = 0;

  line_data_t memory[longint unsigned];
  longint unsigned bank_ready[NumBanks];
  row_t open_row[NumBanks];
  bit row_open[NumBanks];
  int refresh_offset[NumRanks];

  be_return_t returns[$];
  be_credit_t credits[$];
  be_event_t events[$];
  bit tag_pending[RobLines];

  // Account of the credits that the block holds
  bit block_open;
  int credits_held;
  int epoch;
  bit in_reset;
  bit driving_stale_return;
  bit driving_stale_credit;
  bit driving_manage_report;
  logic [NumRanks-1:0] refresh_reported;
  refresh_level rank_level[NumRanks];
  logic idle_reported = 1'bx;

  // Same-bank refresh schedule of each set
  int owed[NumBankSets];
  longint unsigned next_due[NumBankSets];
  longint unsigned placed_refresh[NumBankSets];
  bit set_refreshed[NumBankSets];
  longint unsigned set_refresh_start[NumBankSets];
  longint unsigned set_refresh_before[NumBankSets];
  set_refresh_kind_e set_refresh_kind[NumBankSets];
  longint unsigned set_refresh_starts[NumBankSets][$];
  bit early_off[NumBankSets];

  // Rise of each set's due level, or Never while it is low, and the end of
  // a back-off after the set was not refreshed within the hold limit
  longint unsigned due_since[NumBankSets];
  longint unsigned backoff_until[NumBankSets];
  longint unsigned backoffs;

  // A back end that breaks the interface's rules for the due level and keeps
  // it high whenever a refresh is owed, also in a refresh and its spacing
  bit due_while_owed;
  int lookup_refresh_delay[NumBankSets];
  int admit_refresh_delay[NumBankSets];

  // Busy time of the next command to a bank, where a test sets one
  int busy_once[NumBanks];

  // Set levels as driven, and the hold level of each set as reported, with
  // its last rise and fall. The hold level is the due level with the hold
  // limit of the interface specification applied: it is low once a due level
  // has run for more than SCH_BANK.HOLD_LIMIT cycles,
  // counted from the second cycle after rst_n rises, when the block's logic
  // leaves reset.
  localparam int HoldLimitReset = 128;
  int hold_limit = HoldLimitReset;
  int reset_run;
  int hold_run[NumBankSets];
  longint unsigned hold_limits;
  logic [NumBankSets-1:0] hold_reported;
  logic [NumBankSets-1:0] set_busy_reported;
  refresh_level set_level[NumBankSets];
  longint unsigned hold_rise[NumBankSets];
  longint unsigned hold_fall[NumBankSets];

  // be_set_idle of the last three cycles, newest first, and the cycle through
  // which an admission keeps each set's bit low
  logic [NumBankSets-1:0] set_idle_seen[3];
  longint unsigned idle_low_until[NumBankSets];
  longint unsigned idle_rise[NumBankSets];
  int admitted_sets[$];
  bit admitted_new[$];

  // ACTs by issue cycle and by report cycle
  be_act_t act_issued[longint unsigned];
  be_act_t act_reports[longint unsigned];
  longint unsigned act_issue_of[longint unsigned];

  // Refresh and management reports not yet driven, oldest first
  be_ref_report_t ref_reports[$];

  // Offer as last sampled, the cycle the current offer was first seen, and
  // the requests taken and not yet performed
  bit offer_seen;
  manage_req_t offer;
  longint unsigned offer_since = Never;
  bit manage_ready_driven;
  be_manage_t taken_requests[$];
  bit set_taken[NumBankSets];
  longint unsigned last_manage_start[NumBankSets];

  // Exact activation counts per bank and row, in all and since the row was
  // last named in a performed operation, with the totals per bank
  int row_acts[NumBanks][int];
  int row_acts_since_named[NumBanks][int];
  longint unsigned bank_acts[NumBanks];

  // Mirror of each bank's rolling count, from the reports as driven
  int raa[NumBanks];
  int raa_peak[NumBanks];
  int acts_over[NumBanks];
  bit raa_enabled;

  longint unsigned acts;
  longint unsigned act_reports_sent;
  longint unsigned manage_takes;
  longint unsigned manage_ops;
  longint unsigned named_rows;
  longint unsigned ref_reports_sent;
  longint unsigned worst_manage_start;
  longint unsigned worst_report_delay;

  // Commands that waited for an operation or a refresh of their set and the
  // cycles they waited, cycles in which a due credit stood behind one that
  // was not, the cycles from each take to its operation and the operations
  // that started later than the start delay, and cycles with a bank's count
  // at or above RAAMMT
  longint unsigned manage_delayed_commands;
  longint unsigned manage_delay_cycles;
  longint unsigned refresh_delayed_commands;
  longint unsigned refresh_delay_cycles;
  longint unsigned credit_blocked_cycles;
  longint unsigned manage_wait_cycles;
  longint unsigned manage_late_starts;
  longint unsigned held_cycles;

  longint unsigned commands;
  longint unsigned read_commands;
  longint unsigned write_commands;
  longint unsigned returns_sent;
  longint unsigned refresh_delays;
  longint unsigned rank_refreshes;
  longint unsigned set_refresh_delays;
  longint unsigned early_refreshes;
  longint unsigned forced_refreshes;
  longint unsigned placed_refreshes;
  longint unsigned missed_deadlines;
  longint unsigned fourth_cycle_commands;
  longint unsigned last_command_cycle;
  longint unsigned credits_empty_cycles;
  longint unsigned sampled_cycle;

  function new(int subch, virtual lmf_be_if vif, int credits_total);
    this.subch = subch;
    this.vif = vif;
    this.credits_total = credits_total;
    for (int rank = 0; rank < NumRanks; rank++) begin
      refresh_offset[rank] = 97 + 211 * rank + 17 * subch;
      rank_level[rank] = new();
    end
    refresh_reported = '0;
    hold_reported = '0;
    set_busy_reported = '0;
    for (int set = 0; set < NumBankSets; set++) begin
      set_level[set] = new();
      next_due[set] = Never;
      placed_refresh[set] = Never;
      set_refresh_before[set] = Never;
      hold_fall[set] = Never;
      hold_run[set] = 0;
      idle_low_until[set] = Never;
      idle_rise[set] = Never;
      due_since[set] = Never;
      backoff_until[set] = 0;
      lookup_refresh_delay[set] = -1;
      admit_refresh_delay[set] = -1;
    end
    foreach (busy_once[bank]) busy_once[bank] = -1;
    foreach (set_idle_seen[age]) set_idle_seen[age] = '0;
    foreach (last_manage_start[set]) last_manage_start[set] = Never;
    rh = rh_regs_default();
    foreach (raa[bank]) raa[bank] = int'(rh.raammt);
  endfunction

  function bit holds_nothing();
    return returns.size() == 0 && credits.size() == 0;
  endfunction

  function bit manage_outstanding();
    if (taken_requests.size() > 0) return 1;
    foreach (ref_reports[i]) if (ref_reports[i].report.kind == RefManage) return 1;
    return 0;
  endfunction

  function int pending_returns();
    return returns.size();
  endfunction

  function bit in_refresh(int rank, longint unsigned cycle);
    if (refresh_mode != RefreshAllBank) return 0;
    if (refresh_period == 0 || cycle < refresh_offset[rank]) return 0;
    return ((cycle - refresh_offset[rank]) % refresh_period) < refresh_length;
  endfunction

  function longint unsigned after_refresh(int rank, longint unsigned cycle);
    if (!in_refresh(rank, cycle)) return cycle;
    return cycle - ((cycle - refresh_offset[rank]) % refresh_period) + refresh_length;
  endfunction

  // The bank has finished its last command and neither its rank nor its set
  // is in refresh
  function bit bank_free(int bank, longint unsigned cycle);
    return bank_ready[bank] <= cycle &&
        !in_refresh(bank / (NumBankGroups * NumBanksPerGroup), cycle) &&
        !set_in_refresh(set_of_bank(bank), cycle);
  endfunction

  // Same-bank refresh or management operation of a set in a cycle, from the
  // last two
  function bit set_in_refresh(int set, longint unsigned cycle);
    if (!set_refreshed[set]) return 0;
    if (cycle >= set_refresh_start[set]) begin
      return cycle < set_refresh_start[set] + longint'(set_refresh_length);
    end
    return set_refresh_before[set] != Never && cycle >= set_refresh_before[set] &&
        cycle < set_refresh_before[set] + longint'(set_refresh_length);
  endfunction

  // Every bank of the set has finished its last command
  function bit set_banks_free(int set, longint unsigned cycle);
    for (int group = 0; group < NumBankGroups; group++) begin
      if (bank_ready[bank_in_set(set, group)] > cycle) return 0;
    end
    return 1;
  endfunction

  // Restart the same-bank schedule: each set owes nothing and falls due at
  // its own offset within t_REFI
  function void start_same_bank(longint unsigned now);
    refresh_mode = RefreshSameBank;
    for (int set = 0; set < NumBankSets; set++) begin
      owed[set] = 0;
      next_due[set] = now + longint'((2 * set + subch) * refresh_interval / (2 * NumBankSets));
      placed_refresh[set] = Never;
      due_since[set] = Never;
      backoff_until[set] = 0;
    end
  endfunction

  // Restart all-bank refresh of each rank with its usual offset
  function void start_all_bank(longint unsigned now, int period, int length);
    refresh_mode = RefreshAllBank;
    refresh_period = period;
    refresh_length = length;
    for (int rank = 0; rank < NumRanks; rank++) begin
      refresh_offset[rank] = int'(now) + 97 + 211 * rank + 17 * subch;
    end
  endfunction

  // Return the banks and the same-bank schedule to their state at the start
  // of a run, for a test that measures twice from the same state. Every row
  // is closed, the spacing history is dropped and each set falls due at its
  // own offset from now. The back end must hold nothing, and the last
  // refresh or operation of each set must lie outside the spacing rules, so
  // that dropping the history breaks none of them.
  function void restart_banks(longint unsigned now);
    if (!holds_nothing() || events.size() > 0 || manage_outstanding() || ref_reports.size() > 0 ||
        act_issued.size() > 0 || act_reports.size() > 0) begin
      error($sformatf("subch %0d: back end still busy at the restart of its banks", subch));
    end
    foreach (bank_ready[bank]) begin
      if (bank_ready[bank] > now) error($sformatf("subch %0d: bank %0d busy at the restart", subch, bank));
      row_open[bank] = 0;
    end
    for (int set = 0; set < NumBankSets; set++) begin
      if (set_refreshed[set] && set_refresh_start[set] + longint'(set_op_spacing) > now) begin
        error($sformatf("subch %0d: set %0d refreshed %0d cycles before the restart", subch, set,
                        now - set_refresh_start[set]));
      end
      set_refreshed[set] = 0;
      set_refresh_before[set] = Never;
      set_refresh_starts[set].delete();
      last_manage_start[set] = Never;
    end
    start_same_bank(now);
  endfunction

  // Leave the due times to the test
  function void stop_due_times();
    for (int set = 0; set < NumBankSets; set++) next_due[set] = Never;
  endfunction

  // The set falls due at the cycle and every t_REFI after it
  function void place_due(int set, longint unsigned cycle);
    next_due[set] = cycle;
  endfunction

  // The set owes a chosen number of refreshes from now on
  function void owe(int set, int count);
    owed[set] = count;
  endfunction

  // Keep the next command to the bank busy for a chosen time
  function void busy_next_command(int bank, int cycles);
    busy_once[bank] = cycles;
  endfunction

  // Start a refresh of the set a delay after the admit event of the next
  // request to it, seen as its be_set_idle falling in the lookup cycle. The
  // set must read idle when this is armed.
  function void refresh_after_lookup(int set, int delay);
    lookup_refresh_delay[set] = delay;
  endfunction

  // The same from the admit event itself, for a set that does not read idle.
  // The back end sees the event at the end of its cycle, so the delay is at
  // least one.
  function void refresh_after_admit(int set, int delay);
    admit_refresh_delay[set] = delay < 1 ? 1 : delay;
  endfunction

  // A refresh of the set starts at the cycle whatever the set holds
  function void place_refresh(int set, longint unsigned cycle);
    placed_refresh[set] = cycle;
  endfunction

  function bit set_due(int set);
    return owed[set] > 0;
  endfunction

  // Refreshes of the set whose level was high in some cycle of a span
  function int refreshes_overlapping(int set, longint unsigned first, longint unsigned last);
    int count = 0;
    for (int i = 0; i < set_refresh_starts[set].size(); i++) begin
      if (set_refresh_starts[set][i] <= last &&
          set_refresh_starts[set][i] + longint'(set_refresh_length) > first)
        count++;
    end
    return count;
  endfunction

  function line_data_t read_line(longint unsigned key);
    if (memory.exists(key)) return memory[key];
    return pattern_line(key);
  endfunction

  // One edge: report what the block samples and take its command
  function void sample_edge(longint unsigned cycle, bit block_reset);
    if (block_reset && !in_reset) enter_reset();
    in_reset = !vif.rst_n;

    report_inputs(cycle);
    check_set_idle(cycle);
    if (vif.cmd_valid === 1'b1) take_command(vif.cmd, cycle);
    sampled_cycle = cycle;
  endfunction

  // An admit event of the set, noted by the environment before this edge's
  // sample
  function void note_admit(int set, bit new_entry);
    admitted_sets.push_back(set);
    admitted_new.push_back(new_entry);
  endfunction

  // be_set_idle must be low in the cycle of an admit event and the cycle
  // before, and for a new entry that is not forwarded in the two cycles after
  function void check_set_idle(longint unsigned cycle);
    logic [NumBankSets-1:0] idle;
    for (int set = 0; set < NumBankSets; set++) idle[set] = vif.set_idle[set] === 1'b1;
    set_idle_seen[2] = set_idle_seen[1];
    set_idle_seen[1] = set_idle_seen[0];
    set_idle_seen[0] = idle;
    for (int set = 0; set < NumBankSets; set++) begin
      if (idle[set] && !set_idle_seen[1][set]) idle_rise[set] = cycle;

      // A lookup to an idle set drops its bit in the lookup cycle, the
      // earliest sign of a request that a back end can act on
      if (!idle[set] && set_idle_seen[1][set] && vif.rst_n && lookup_refresh_delay[set] >= 0) begin
        place_refresh(set, cycle + 1 + longint'(lookup_refresh_delay[set]));
        lookup_refresh_delay[set] = -1;
      end
    end
    if (!vif.rst_n) begin
      admitted_sets.delete();
      admitted_new.delete();
      return;
    end
    foreach (admitted_sets[i]) begin
      int set = admitted_sets[i];
      if (admit_refresh_delay[set] >= 0) begin
        place_refresh(set, cycle + longint'(admit_refresh_delay[set]));
        admit_refresh_delay[set] = -1;
      end
      if (set_idle_seen[0][set] || set_idle_seen[1][set]) begin
        error($sformatf(
              "subch %0d: be_set_idle of set %0d high %s an admit event of the set",
              subch,
              set,
              set_idle_seen[0][set] ? "in the cycle of" : "in the cycle before"
              ));
      end
      if (admitted_new[i] && (idle_low_until[set] == Never || idle_low_until[set] < cycle + 2)) begin
        idle_low_until[set] = cycle + 2;
      end
    end
    admitted_sets.delete();
    admitted_new.delete();
    for (int set = 0; set < NumBankSets; set++) begin
      if (idle[set] && idle_low_until[set] != Never && cycle <= idle_low_until[set]) begin
        error($sformatf(
              "subch %0d: be_set_idle of set %0d high within two cycles of a new entry's admit event",
              subch,
              set
              ));
      end
    end
  endfunction

  // Report be_idle again at the reset edge, because the model opens the
  // subchannel only on a report made from the reset on. The level reported at
  // the edge before can be stale, as a command taken there lowers be_idle only
  // from the next drive.
  function void enter_reset();
    bit drop;
    block_open = 0;
    idle_reported = 1'bx;
    epoch++;
    offer_seen = 0;
    offer_since = Never;
    foreach (set_taken[set]) set_taken[set] = 0;
    rh = rh_regs_default();
    raa_enabled = 0;
    foreach (raa[bank]) raa[bank] = int'(rh.raammt);
    for (int set = 0; set < NumBankSets; set++) idle_low_until[set] = Never;
    for (int tag = 0; tag < RobLines; tag++) tag_pending[tag] = 0;
    drop = (reset_policy == 2) || (reset_policy == 0 && $urandom_range(1) == 1);
    if (returns.size() > 0)
      cover_hit(drop ? "be_reset_with_reads_drop" : "be_reset_with_reads_finish");
    if (drop) begin
      returns.delete();
      credits.delete();
      events.delete();
    end
  endfunction

  // Report the outputs driven last cycle, which the block samples at this edge
  function void report_inputs(longint unsigned cycle);
    int rc;
    be_evt_t evt;
    be_ret_t ret;
    if (vif.idle !== idle_reported) begin
      lmf_model_be_idle(subch, vif.idle, cycle);
      idle_reported = vif.idle;
    end

    // The model tells returns from before a reset by the idle level
    if (vif.ret_valid) begin
      ret = vif.ret;
      rc  = lmf_model_be_ret(subch, ret.tag, ret.data, ret.error, cycle);
      check_model(rc, $sformatf("be_ret subch %0d", subch));
    end
    if (vif.rst_n && vif.evt_valid) begin
      evt = vif.evt;
      lmf_model_be_evt(subch, evt.rank, evt.bank_group, evt.bank, evt.row_open, evt.row, evt.busy,
                       cycle);
    end
    for (int rank = 0; rank < NumRanks; rank++) begin
      if (vif.refresh_busy[rank] !== refresh_reported[rank]) begin
        lmf_model_refresh(subch, rank, vif.refresh_busy[rank], cycle);
        refresh_reported[rank] = vif.refresh_busy[rank];
        rank_level[rank].update(vif.refresh_busy[rank] === 1'b1, cycle);
        if (vif.refresh_busy[rank] === 1'b1) rank_refreshes++;
      end
    end
    if (vif.rst_n !== 1'b1) reset_run = 0;
    else if (reset_run < 3) reset_run++;
    for (int set = 0; set < NumBankSets; set++) begin
      bit due = vif.set_refresh_due[set] === 1'b1;
      bit busy = vif.set_refresh_busy[set] === 1'b1;
      logic hold;
      if (reset_run < 3 || !due) begin
        hold_run[set] = 0;
      end else if (hold_run[set] <= hold_limit) begin
        hold_run[set]++;
        if (hold_run[set] > hold_limit) begin
          hold_limits++;
          cover_hit("sb_hold_limit");
          if (back_off && !due_while_owed) begin
            error($sformatf("subch %0d: due level of set %0d high for more than %0d cycles", subch,
                            set, hold_limit));
          end
        end
      end
      hold = (due && hold_run[set] > hold_limit) ? 1'b0 : vif.set_refresh_due[set];
      if (hold !== hold_reported[set] || vif.set_refresh_busy[set] !== set_busy_reported[set]) begin
        lmf_model_set_refresh(subch, set, hold, vif.set_refresh_busy[set], cycle);
        if (hold === 1'b1 && hold_reported[set] !== 1'b1) begin
          hold_rise[set] = cycle;
          hold_fall[set] = Never;
        end
        if (hold !== 1'b1 && hold_reported[set] === 1'b1) hold_fall[set] = cycle;
        hold_reported[set] = hold;
        set_busy_reported[set] = vif.set_refresh_busy[set];
        set_level[set].update(busy, cycle);
      end
    end

    report_tracking(cycle);

    // Credit account of the block
    if (block_open && vif.cmd_credit && !driving_stale_credit) begin
      credits_held++;
      if (credits_held > credits_total) begin
        error($sformatf("subch %0d: back end returned more credits than it took", subch));
      end
    end
    if (block_open && credits_held == 0) begin
      credits_empty_cycles++;
      if (credits_empty_cycles == 100) cover_hit("be_credits_empty_100_cycles");
    end else begin
      credits_empty_cycles = 0;
    end
    if (vif.rst_n && !block_open && vif.idle) begin
      block_open   = 1;
      credits_held = credits_total;
    end
  endfunction

  // Tracking fields as written; setting ENABLE loads every count with RAAMMT
  function void set_rh(rh_regs_t regs);
    if (regs.enable && !rh.enable) begin
      foreach (raa[bank]) raa[bank] = (1 << RaaWidth) - 1;
      foreach (raa_peak[bank]) raa_peak[bank] = raa[bank];
      foreach (acts_over[bank]) acts_over[bank] = 0;
    end
    raa_enabled = regs.enable;
    rh = regs;
  endfunction

  // Clear the exact counts, for a test that starts counting again
  function void clear_row_counts();
    foreach (row_acts[bank]) begin
      row_acts[bank].delete();
      row_acts_since_named[bank].delete();
      bank_acts[bank] = 0;
    end
  endfunction

  // Activation and refresh reports and the management request as the block
  // samples them, to the model and to the count mirror
  function void report_tracking(longint unsigned cycle);
    int rc;
    int bank;
    int set;
    be_act_t act;
    be_ref_t report;
    manage_req_t request;
    if (vif.act_valid === 1'b1) begin
      act = vif.act;
      rc = lmf_model_rh_act(subch, act.rank, act.bank_group, act.bank, act.row, cycle);
      check_model(rc, $sformatf("be_act subch %0d", subch));
      bank = int'({act.rank, act.bank_group, act.bank});
      if (raa_enabled) begin
        // Count the ACTs that find the bank at or above RAAMMT, until a report
        // brings it below
        if (raa[bank] >= int'(rh.raammt)) acts_over[bank]++;
        if (raa[bank] < (1 << RaaWidth) - 1) raa[bank]++;
        if (raa[bank] == int'(rh.raammt)) cover_hit("rh_bank_held");
        if (raa[bank] > raa_peak[bank]) raa_peak[bank] = raa[bank];
        if (acts_over[bank] > hold_margin) begin
          error($sformatf("subch %0d: bank %0d took %0d ACTs at or above RAAMMT %0d, margin %0d",
                          subch, bank, acts_over[bank], rh.raammt, hold_margin));
        end
      end
    end

    // Count the cycles with a bank at RAAMMT
    if (raa_enabled) begin
      foreach (raa[held]) begin
        if (raa[held] >= int'(rh.raammt)) begin
          held_cycles++;
          break;
        end
      end
    end
    if (vif.ref_valid === 1'b1) begin
      report = vif.ref_report;
      rc = lmf_model_rh_ref(subch, report.kind, report.rank, report.bank, cycle);
      check_model(rc, $sformatf("be_ref subch %0d", subch));
      if (raa_enabled) begin
        for (bank = 0; bank < NumBanks; bank++) begin
          set = set_of_bank(bank);
          if (report.kind == RefAllBank && bank / (NumBankGroups * NumBanksPerGroup) == report.rank)
            raa[bank] = raa[bank] > int'(rh.ref_dec) ? raa[bank] - int'(rh.ref_dec) : 0;
          if (report.kind == RefSameBank && set == int'(report.rank) * NumBanksPerGroup + report.bank)
            raa[bank] = raa[bank] > int'(rh.ref_dec) ? raa[bank] - int'(rh.ref_dec) : 0;
          if (report.kind == RefManage && set == int'(report.rank) * NumBanksPerGroup + report.bank)
            raa[bank] = raa[bank] > int'(rh.raaimt) ? raa[bank] - int'(rh.raaimt) : 0;
          if (raa[bank] < int'(rh.raammt)) acts_over[bank] = 0;
        end
      end
    end

    // Offer, stable until taken, and the take
    if (vif.rst_n !== 1'b1) begin
      if (vif.manage_valid === 1'b1) error($sformatf("subch %0d: manage_valid during reset", subch));
      offer_seen  = 0;
      offer_since = Never;
      return;
    end
    request = vif.manage;
    if (vif.manage_valid === 1'b1) begin
      rc = lmf_model_rh_manage(subch, request.rank, request.bank, request.row_valid, request.row,
                               vif.manage_ready === 1'b1, cycle);
      check_model(rc, $sformatf("manage subch %0d", subch));
    end else begin
      if (vif.manage_valid !== 1'b0) error($sformatf("subch %0d: manage_valid unknown", subch));
      if (offer_seen && rh.enable) begin
        error($sformatf("subch %0d: management offer withdrawn before it was taken", subch));
      end
      offer_seen  = 0;
      offer_since = Never;
      return;
    end
    if ($isunknown({request.rank, request.bank, request.row_valid})) begin
      error($sformatf("subch %0d: management offer with an unknown set or row_valid", subch));
    end
    for (int group = 0; group < NumBankGroups; group++) begin
      if (request.row_valid[group] && $isunknown(request.row[group])) begin
        error($sformatf("subch %0d: management offer with an unknown row in bank group %0d", subch,
                        group));
      end
    end
    request = named_rows_only(request);
    set = int'(request.rank) * NumBanksPerGroup + int'(request.bank);
    if (offer_seen && request != offer) begin
      error($sformatf("subch %0d: management offer changed from set %0d to set %0d before it was taken",
                      subch, int'(offer.rank) * NumBanksPerGroup + int'(offer.bank), set));
    end
    if (!offer_seen) begin
      offer_since = cycle;
      if (set_taken[set]) begin
        error($sformatf("subch %0d: set %0d offered while its last request is taken and not performed",
                        subch, set));
      end
    end
    if (vif.manage_ready === 1'b1) begin
      be_manage_t taken;
      taken.req = request;
      taken.taken = cycle;
      taken.epoch = epoch;
      taken_requests.push_back(taken);
      set_taken[set] = 1;
      manage_takes++;
      offer_seen  = 0;
      offer_since = Never;
      cover_hit(request.row_valid == '0 ? "rh_take_plain" : "rh_take_named");
    end else begin
      offer_seen = 1;
      offer = request;
    end
  endfunction

  // The offer with the rows of bank groups that name none cleared, as they
  // carry no meaning
  function manage_req_t named_rows_only(manage_req_t request);
    for (int group = 0; group < NumBankGroups; group++) begin
      if (request.row_valid[group] !== 1'b1) request.row[group] = '0;
    end
    return request;
  endfunction

  // A management report of a set that has no request taken, for the error
  function void stray_manage_report(int set, longint unsigned cycle);
    queue_ref_report(RefManage, set / NumBanksPerGroup, set % NumBanksPerGroup, cycle);
  endfunction

  function void take_command(be_cmd_t cmd, longint unsigned cycle);
    int rc;
    int bank;
    int rank;
    int set;
    bit miss;
    longint unsigned start;
    longint unsigned act_at;
    longint unsigned key;
    line_data_t line;
    be_return_t ret;
    be_credit_t credit;
    be_event_t event_entry;

    rc = lmf_model_be_cmd(
        subch,
        cmd.write,
        cmd.dram.rank,
        cmd.dram.bank_group,
        cmd.dram.bank,
        cmd.dram.row,
        cmd.dram.column,
        cmd.tag,
        cmd.last_to_bank,
        cmd.urgent,
        cmd.data,
        cmd.mask,
        cycle
    );
    check_model(rc, $sformatf("be_cmd subch %0d", subch));

    // Protocol of the command interface
    if (!vif.rst_n) error($sformatf("subch %0d: command during reset", subch));
    else if (!block_open) error($sformatf("subch %0d: command before be_idle was seen", subch));
    else if (credits_held == 0) error($sformatf("subch %0d: command without a credit", subch));
    else begin
      credits_held--;
      if (credits_held == 0) cover_hit("be_credits_exhausted");
    end
    if ($isunknown({cmd.write, cmd.dram, cmd.tag})) begin
      error($sformatf("subch %0d: command with unknown fields", subch));
      return;
    end

    commands++;
    last_command_cycle = cycle;
    bank = int'(bank_of(cmd.dram));
    rank = int'(cmd.dram.rank);
    set = set_of_bank(bank);

    // Refresh windows of the rank and the set
    if (rank_level[rank].blocks(cycle)) begin
      error($sformatf(
            "subch %0d: command to rank %0d, refresh level %s", subch, rank, rank_level[rank].describe()
            ));
    end
    if (set_level[set].blocks(cycle)) begin
      error($sformatf(
            "subch %0d: command to set %0d, same-bank refresh level %s",
            subch,
            set,
            set_level[set].describe()
            ));
    end
    if (set_level[set].fourth_cycle(cycle)) begin
      fourth_cycle_commands++;
      cover_hit("be_set_refresh_fourth_cycle");
    end

    // No command within two cycles of be_set_idle high
    for (int age = 0; age < 3; age++) begin
      if (set_idle_seen[age][set]) begin
        error($sformatf(
              "subch %0d: command to set %0d with be_set_idle high %s",
              subch,
              set,
              age == 0 ? "in the same cycle" : $sformatf("%0d cycles before", age)
              ));
      end
    end

    key = dram_key(subch, cmd.dram);

    // Bank timing, delayed by refresh of the rank or the set
    start = cycle;
    if (bank_ready[bank] > start) start = bank_ready[bank];
    if (in_refresh(rank, start)) begin
      start = after_refresh(rank, start);
      refresh_delays++;
      cover_hit($sformatf("be_refresh_delay_rank%0d", rank));
    end
    if (set_in_refresh(set, start)) begin
      longint unsigned asked = start;
      bit manage = start >= set_refresh_start[set] && set_refresh_kind[set] == SetManage;
      start = (start >= set_refresh_start[set] ? set_refresh_start[set] : set_refresh_before[set]) +
          longint'(set_refresh_length);
      if (manage) begin
        manage_delayed_commands++;
        manage_delay_cycles += start - asked;
      end else begin
        refresh_delayed_commands++;
        refresh_delay_cycles += start - asked;
      end
      set_refresh_delays++;
      cover_hit($sformatf("be_set_refresh_delay_rank%0d", rank));
    end
    if (set_level[set].high && start < set_level[set].rise + longint'(set_refresh_length)) begin
      error($sformatf(
            "subch %0d: command to set %0d in its refresh level starts at %0d, before the refresh ends",
            subch,
            set,
            start
            ));
    end
    miss = !(row_open[bank] && open_row[bank] == cmd.dram.row);
    act_at = 0;
    if (miss) begin
      act_at = issue_act(cmd.dram, start);
      start  = act_at - 1;
    end
    bank_ready[bank] = start + longint'(busy_once[bank] >= 0 ? busy_once[bank] : busy_cycles) +
        (miss ? longint'(row_miss_extra) : 0);
    busy_once[bank] = -1;
    open_row[bank] = cmd.dram.row;
    row_open[bank] = ($urandom_range(99) >= close_percent);

    // Perform in arrival order
    if (cmd.write) begin
      write_commands++;
      line = read_line(key);
      for (int k = 0; k < StrbWidth; k++) begin
        if (cmd.mask[k]) line[8*k+:8] = cmd.data[8*k+:8];
      end
      memory[key] = line;
    end else begin
      read_commands++;
      if (cmd.tag[RobTagWidth-1] != subch[0]) begin
        error($sformatf("subch %0d: read tag %0h names the other subchannel", subch, cmd.tag));
      end
      if (tag_pending[cmd.tag]) begin
        error($sformatf("subch %0d: read tag %0h reused before its return", subch, cmd.tag));
      end
      tag_pending[cmd.tag] = 1;
      ret.due = start + longint'($urandom_range(latency_max, latency_min));
      if (key == slow_key) ret.due = start + longint'(slow_latency);
      ret.order = read_commands;
      ret.tag = cmd.tag;
      ret.data = read_line(key);
      ret.error = ($urandom_range(99) < error_percent);
      ret.epoch = epoch;
      returns.push_back(ret);
    end

    credit.due   = cycle + longint'($urandom_range(credit_delay_max, credit_delay_min));

    // With tracking on, keep the credit until the command's ACT is issued, as
    // the activation margin counts on
    if ((rh.enable || credit_after_act) && act_at >= credit.due) credit.due = act_at + 1;
    credit.epoch = epoch;
    credits.push_back(credit);

    event_entry.due = cycle + longint'(event_delay);
    event_entry.bank = bank;
    event_entry.evt.rank = cmd.dram.rank;
    event_entry.evt.bank_group = cmd.dram.bank_group;
    event_entry.evt.bank = cmd.dram.bank;
    event_entry.evt.row_open = row_open[bank];
    event_entry.evt.row = cmd.dram.row;
    event_entry.evt.busy = '0;
    events.push_back(event_entry);
  endfunction

  // Outputs for the cycle after the edge just sampled
  function void drive();
    int pick;
    int credit;
    longint unsigned next = sampled_cycle + 1;
    longint unsigned busy;
    be_ret_t ret;
    be_evt_t evt;
    logic [NumRanks-1:0] refresh;
    bit credit_now;

    // Earliest due return
    pick = -1;
    foreach (returns[i]) begin
      if (returns[i].due <= next && (pick < 0 || returns[i].due < returns[pick].due)) pick = i;
    end
    if (pick >= 0) begin
      foreach (returns[i]) begin
        if (returns[i].order < returns[pick].order) begin
          cover_hit("be_return_out_of_order");
          break;
        end
      end
      ret.tag = returns[pick].tag;
      ret.data = returns[pick].data;
      ret.error = returns[pick].error;
      driving_stale_return = returns[pick].epoch != epoch;
      if (!driving_stale_return) tag_pending[returns[pick].tag] = 0;
      returns.delete(pick);
      returns_sent++;
      vif.ret <= ret;
      vif.ret_valid <= 1'b1;
    end else begin
      driving_stale_return = 0;
      vif.ret_valid <= 1'b0;
    end

    // Credit pulse
    credit_now = 0;
    credit = -1;
    if (credits_by_due) begin
      foreach (credits[i]) begin
        if (credits[i].due <= next && (credit < 0 || credits[i].due < credits[credit].due)) credit = i;
      end
    end else if (credits.size() > 0 && credits[0].due <= next) begin
      credit = 0;
    end
    if (credit >= 0) begin
      credit_now = 1;
      driving_stale_credit = credits[credit].epoch != epoch;
      credits.delete(credit);
      vif.cmd_credit <= 1'b1;
    end else begin
      driving_stale_credit = 0;
      vif.cmd_credit <= 1'b0;
      foreach (credits[i]) begin
        if (credits[i].due <= next) begin
          credit_blocked_cycles++;
          break;
        end
      end
    end

    // Bank event with the cycles still to wait
    if (events.size() > 0 && events[0].due <= next) begin
      evt = events[0].evt;
      busy = (bank_ready[events[0].bank] > next) ? bank_ready[events[0].bank] - next : 0;
      evt.busy = (busy > 255) ? 8'd255 : BusyWidth'(busy);
      void'(events.pop_front());
      vif.evt <= evt;
      vif.evt_valid <= 1'b1;
    end else begin
      vif.evt_valid <= 1'b0;
    end

    for (int rank = 0; rank < NumRanks; rank++) begin
      refresh[rank] = in_refresh(rank, next);
      if (refresh[rank] && (next == 0 || !in_refresh(rank, next - 1))) begin
        queue_ref_report(RefAllBank, rank, 0, next);
      end
    end
    vif.refresh_busy <= refresh;
    drive_set_refresh(next);
    drive_tracking(next);

    // A management operation taken before a reset of the block keeps be_idle
    // low until it has been performed and reported, so that its report falls
    // before the block opens
    vif.idle <= (pick < 0) && !credit_now && !driving_manage_report && holds_nothing() &&
        !manage_outstanding();
  endfunction

  // Issue the ACT of a row miss one cycle after its command starts, in a
  // cycle with no other ACT and with a free report cycle at most
  // ActReportDelay cycles later. Returns the ACT's cycle.
  function longint unsigned issue_act(dram_addr_t dram, longint unsigned start);
    be_act_t act;
    longint unsigned at = start + 1;
    int delay;
    act.rank = dram.rank;
    act.bank_group = dram.bank_group;
    act.bank = dram.bank;
    act.row = dram.row;
    if (at <= sampled_cycle) at = sampled_cycle + 1;
    forever begin
      if (!act_issued.exists(at)) begin
        delay = act_report_delay >= 0 ? act_report_delay : $urandom_range(ActReportDelay);
        for (int k = 0; k <= ActReportDelay; k++) begin
          longint unsigned report = at + longint'((delay + k) % (ActReportDelay + 1));
          if (!act_reports.exists(report)) begin
            act_issued[at] = act;
            act_reports[report] = act;
            act_issue_of[report] = at;
            return at;
          end
        end
      end
      at++;
    end
  endfunction

  function void queue_ref_report(ref_kind_e kind, int rank, int bank, longint unsigned start);
    be_ref_report_t entry;
    entry.report.kind = kind;
    entry.report.rank = RankWidth'(rank);
    entry.report.bank = BankWidth'(bank);
    entry.start = start;
    entry.epoch = epoch;
    ref_reports.push_back(entry);
  endfunction

  // The first and third of any three consecutive refreshes and operations of
  // the set start at least set_op_spacing cycles apart
  function bit set_spacing_ok(int set, longint unsigned cycle);
    int count = set_refresh_starts[set].size();
    return count < 2 || cycle >= set_refresh_starts[set][count-2] + longint'(set_op_spacing);
  endfunction

  // An operation starting in the cycle stays manage_refresh_gap cycles clear of
  // every all-bank refresh of its rank
  function bit clear_of_rank_refresh(int rank, longint unsigned cycle);
    longint first;
    longint start = longint'(cycle);
    longint finish = start + longint'(set_refresh_length);
    if (refresh_mode != RefreshAllBank || refresh_period == 0) return 1;
    first = start < refresh_offset[rank] ? 0 : (start - refresh_offset[rank]) / refresh_period;
    for (longint k = first - 1; k <= first + 1; k++) begin
      longint rise = longint'(refresh_offset[rank]) + k * longint'(refresh_period);
      if (k < 0) continue;
      if (rise < finish + longint'(manage_refresh_gap) &&
          rise + longint'(refresh_length + manage_refresh_gap) > start)
        return 0;
    end
    return 1;
  endfunction

  // Start the oldest taken request whose set allows it, at most one a cycle
  function void start_manage(longint unsigned next);
    foreach (taken_requests[i]) begin
      be_manage_t request = taken_requests[i];
      int set = int'(request.req.rank) * NumBanksPerGroup + int'(request.req.bank);
      if (next < request.taken + longint'(manage_start_delay)) continue;
      if (set_in_refresh(set, next) || !set_spacing_ok(set, next)) continue;
      if (!clear_of_rank_refresh(set / NumBanksPerGroup, next)) continue;
      if (next - request.taken > longint'(manage_start_limit)) begin
        error($sformatf("subch %0d: management of set %0d taken at %0d starts at %0d, above %0d cycles",
                        subch, set, request.taken, next, manage_start_limit));
      end
      if (next - request.taken > worst_manage_start) worst_manage_start = next - request.taken;
      manage_wait_cycles += next - request.taken;
      if (next > request.taken + longint'(manage_start_delay)) manage_late_starts++;
      start_set_refresh(set, next, SetManage);
      last_manage_start[set] = next;
      if (request.epoch == epoch) set_taken[set] = 0;
      for (int group = 0; group < NumBankGroups; group++) begin
        if (request.req.row_valid[group]) begin
          row_acts_since_named[bank_in_set(set, group)][int'(request.req.row[group])] = 0;
          named_rows++;
        end
      end
      taken_requests.delete(i);
      return;
    end
  endfunction

  // ACTs of the cycle, one ACT report, one refresh report and readiness
  function void drive_tracking(longint unsigned next);
    be_ref_report_t entry;
    bit ready;
    if (act_issued.exists(next)) begin
      be_act_t act = act_issued[next];
      int bank = int'({act.rank, act.bank_group, act.bank});
      int row = int'(act.row);
      acts++;
      bank_acts[bank]++;
      if (!row_acts[bank].exists(row)) row_acts[bank][row] = 0;
      if (!row_acts_since_named[bank].exists(row)) row_acts_since_named[bank][row] = 0;
      row_acts[bank][row]++;
      row_acts_since_named[bank][row]++;
      act_issued.delete(next);
    end
    if (act_reports.exists(next)) begin
      longint unsigned delay = next - act_issue_of[next];
      if (delay > ActReportDelay) begin
        error($sformatf("subch %0d: ACT of cycle %0d reported %0d cycles later", subch,
                        act_issue_of[next], delay));
      end
      vif.act <= act_reports[next];
      vif.act_valid <= 1'b1;
      act_reports_sent++;
      act_reports.delete(next);
      act_issue_of.delete(next);
    end else begin
      vif.act_valid <= 1'b0;
    end

    if (ref_reports.size() > 0) begin
      entry = ref_reports.pop_front();
      if (next - entry.start >= longint'(entry.report.kind == RefAllBank ? refresh_length :
                                             set_refresh_length)) begin
        error($sformatf("subch %0d: report of the refresh or operation started at %0d sent at %0d, after its end",
                        subch, entry.start, next));
      end
      if (next - entry.start > worst_report_delay) worst_report_delay = next - entry.start;
      vif.ref_report <= entry.report;
      vif.ref_valid <= 1'b1;
      ref_reports_sent++;
      driving_manage_report = entry.report.kind == RefManage;
    end else begin
      vif.ref_valid <= 1'b0;
      driving_manage_report = 0;
    end

    case (manage_ready_mode)
      ManageReadyAlways: ready = 1;
      ManageReadyRandom: ready = $urandom_range(99) < manage_ready_percent;
      ManageReadyDelayed: ready = offer_since != Never && next >= offer_since + longint'(manage_ready_delay);
      default: ready = 0;
    endcase
    vif.manage_ready <= ready;
  endfunction

  function void start_set_refresh(int set, longint unsigned cycle, set_refresh_kind_e kind);
    set_refresh_before[set] = set_refreshed[set] ? set_refresh_start[set] : Never;
    set_refresh_start[set] = cycle;
    set_refreshed[set] = 1;
    set_refresh_kind[set] = kind;
    set_refresh_starts[set].push_back(cycle);
    if (set_refresh_starts[set].size() > 32) void'(set_refresh_starts[set].pop_front());
    if (owed[set] > 0 && kind != SetManage) owed[set]--;
    queue_ref_report(kind == SetManage ? RefManage : RefSameBank, set / NumBanksPerGroup,
                     set % NumBanksPerGroup, cycle);
    case (kind)
      SetManage: manage_ops++;
      SetRefreshEarly: begin
        early_refreshes++;
        cover_hit("sb_refresh_early");
      end
      SetRefreshForced: begin
        forced_refreshes++;
        cover_hit("sb_refresh_forced");
      end
      default: placed_refreshes++;
    endcase
  endfunction

  // Due and busy levels of each set for the cycle after the edge just
  // sampled. A set refreshes early once it owes a refresh, read idle in the
  // cycle before, has no command in progress and last started a refresh at
  // least early_spacing cycles ago, and it is forced at a due time that finds
  // the count at the limit. The due level is high only while an early
  // refresh could start, and falls for a back-off when no refresh has
  // started in the hold limit after it rose.
  function void drive_set_refresh(longint unsigned next);
    logic [NumBankSets-1:0] due;
    logic [NumBankSets-1:0] busy;
    start_manage(next);
    if (refresh_mode != RefreshSameBank) begin
      for (int set = 0; set < NumBankSets; set++) busy[set] = set_in_refresh(set, next);
      vif.set_refresh_due  <= '0;
      vif.set_refresh_busy <= busy;
      return;
    end
    for (int set = 0; set < NumBankSets; set++) begin
      if (placed_refresh[set] <= next) begin
        placed_refresh[set] = Never;
        if (set_in_refresh(set, next)) begin
          error($sformatf("subch %0d: refresh of set %0d placed while the set refreshes", subch, set));
        end else begin
          start_set_refresh(set, next, SetRefreshPlaced);
        end
      end

      if (next_due[set] <= next) begin
        next_due[set] = next + longint'(refresh_interval);
        if (owed[set] < postpone_limit) begin
          owed[set]++;
        end else if (set_in_refresh(set, next)) begin
          missed_deadlines++;
          error($sformatf(
                "subch %0d: set %0d missed its refresh deadline at cycle %0d, %0d refreshes owed while it refreshes",
                subch,
                set,
                next,
                owed[set]
                ));
        end else begin
          start_set_refresh(set, next, SetRefreshForced);
          owed[set]++;
        end
      end

      if (owed[set] > 0 && !early_off[set] && !set_in_refresh(set, next) && set_idle_seen[0][set] &&
          set_banks_free(set, next) && (last_manage_start[set] == Never || set_spacing_ok(set, next)) &&
          (!set_refreshed[set] || next >= set_refresh_start[set] + longint'(early_spacing))) begin
        start_set_refresh(set, next, SetRefreshEarly);
      end
      busy[set] = set_in_refresh(set, next);
      if (due_while_owed) begin
        due[set] = owed[set] > 0;
        continue;
      end
      due[set] = owed[set] > 0 && !busy[set] && next >= backoff_until[set] &&
          (!set_refreshed[set] || next >= set_refresh_start[set] + longint'(early_spacing));
      if (!due[set]) begin
        due_since[set] = Never;
      end else if (due_since[set] == Never) begin
        due_since[set] = next;
      end else if (back_off && next >= due_since[set] + longint'(hold_limit)) begin
        due[set] = 0;
        due_since[set] = Never;
        backoff_until[set] = next + longint'(early_spacing);
        backoffs++;
      end
    end
    vif.set_refresh_due  <= due;
    vif.set_refresh_busy <= busy;
  endfunction
endclass
