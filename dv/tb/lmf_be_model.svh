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

class be_model;
  localparam int RefreshSlack = 4;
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
  logic [NumRanks-1:0] refresh_reported;
  longint unsigned refresh_rise[NumRanks];
  logic idle_reported = 1'bx;

  longint unsigned commands;
  longint unsigned read_commands;
  longint unsigned write_commands;
  longint unsigned returns_sent;
  longint unsigned refresh_delays;
  longint unsigned last_command_cycle;
  longint unsigned credits_empty_cycles;
  longint unsigned sampled_cycle;

  function new(int subch, virtual lmf_be_if vif, int credits_total);
    this.subch = subch;
    this.vif = vif;
    this.credits_total = credits_total;
    for (int rank = 0; rank < NumRanks; rank++) refresh_offset[rank] = 97 + 211 * rank + 17 * subch;
    refresh_reported = '0;
  endfunction

  function bit holds_nothing();
    return returns.size() == 0 && credits.size() == 0;
  endfunction

  function int pending_returns();
    return returns.size();
  endfunction

  function bit in_refresh(int rank, longint unsigned cycle);
    if (refresh_period == 0 || cycle < refresh_offset[rank]) return 0;
    return ((cycle - refresh_offset[rank]) % refresh_period) < refresh_length;
  endfunction

  function longint unsigned after_refresh(int rank, longint unsigned cycle);
    if (!in_refresh(rank, cycle)) return cycle;
    return cycle - ((cycle - refresh_offset[rank]) % refresh_period) + refresh_length;
  endfunction

  // The bank has finished its last command and its rank is out of refresh
  function bit bank_free(int bank, longint unsigned cycle);
    return bank_ready[bank] <= cycle &&
        !in_refresh(bank / (NumBankGroups * NumBanksPerGroup), cycle);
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
    if (vif.cmd_valid === 1'b1) take_command(vif.cmd, cycle);
    sampled_cycle = cycle;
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
        if (vif.refresh_busy[rank]) refresh_rise[rank] = cycle;
      end
    end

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

  function void take_command(be_cmd_t cmd, longint unsigned cycle);
    int rc;
    int bank;
    int rank;
    bit miss;
    longint unsigned start;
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

    // Banks of a refreshing rank are busy; allow for the pick pipeline
    if (refresh_reported[rank] === 1'b1 && refresh_rise[rank] + RefreshSlack <= cycle) begin
      error($sformatf(
            "subch %0d: command to rank %0d, in refresh since cycle %0d",
            subch,
            rank,
            refresh_rise[rank]
            ));
    end
    key   = dram_key(subch, cmd.dram);

    // Bank timing, delayed by refresh of the rank
    start = cycle;
    if (bank_ready[bank] > start) start = bank_ready[bank];
    if (in_refresh(rank, start)) begin
      start = after_refresh(rank, start);
      refresh_delays++;
      cover_hit($sformatf("be_refresh_delay_rank%0d", rank));
    end
    miss = !(row_open[bank] && open_row[bank] == cmd.dram.row);
    bank_ready[bank] = start + longint'(busy_cycles) + (miss ? longint'(row_miss_extra) : 0);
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
    if (credits.size() > 0 && credits[0].due <= next) begin
      credit_now = 1;
      driving_stale_credit = credits[0].epoch != epoch;
      void'(credits.pop_front());
      vif.cmd_credit <= 1'b1;
    end else begin
      driving_stale_credit = 0;
      vif.cmd_credit <= 1'b0;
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

    for (int rank = 0; rank < NumRanks; rank++) refresh[rank] = in_refresh(rank, next);
    vif.refresh_busy <= refresh;

    vif.idle <= (pick < 0) && !credit_now && holds_nothing();
  endfunction
endclass
