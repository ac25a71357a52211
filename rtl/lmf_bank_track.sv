// Bank state shadow

module lmf_bank_track
  import lmf_pkg::*;
#(
    parameter type alloc_t  = lmf_pkg::alloc_t,
    parameter type be_evt_t = lmf_pkg::be_evt_t,
    parameter type pick_t   = lmf_pkg::pick_t
) (
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [5:0] bank_queue_max,
    input logic [3:0] bank_gap,
    input logic [7:0] hold_limit,

    // Back-end status
    input logic                      be_evt_valid,
    input be_evt_t                   be_evt,
    input logic    [   NumRanks-1:0] be_refresh_busy,
    input logic    [NumBankSets-1:0] be_set_refresh_due,
    input logic    [NumBankSets-1:0] be_set_refresh_busy,

    // Pool changes
    // Only the DRAM coordinates and source of a new entry are kept, and only the entry and
    // bank of a pick.
    /* verilator lint_off UNUSEDSIGNAL */
    input alloc_t alloc,
    input pick_t  pick,
    /* verilator lint_on UNUSEDSIGNAL */

    // State per entry and per bank
    output logic [PoolEntries-1:0] entry_row_hit,
    output logic [PoolEntries-1:0] entry_bank_ready,
    output logic [PoolEntries-1:0] entry_last,
    output logic [PoolEntries-1:0] entry_due,
    output logic [PoolEntries-1:0] entry_admitted_due,
    output logic [   NumBanks-1:0] bank_full,
    output logic [   NumBanks-1:0] bank_one_left
);

  localparam int unsigned CountWidth = 7;
  localparam int unsigned BankInRankWidth = BankGroupWidth + BankWidth;

  // Bank shadow
  logic      [   NumBanks-1:0]                 row_open;
  row_t                                        open_row           [   NumBanks];
  logic      [   NumBanks-1:0][ BusyWidth-1:0] ready_count;
  logic      [   NumBanks-1:0]                 bank_ready;
  logic      [   NumRanks-1:0]                 refresh_busy_q;
  logic      [NumBankSets-1:0]                 set_busy_q;
  logic      [NumBankSets-1:0]                 set_due_q;
  logic      [NumBankSets-1:0][           7:0] hold_count;
  logic      [NumBankSets-1:0]                 hold_open;

  // Entry state
  logic      [PoolEntries-1:0]                 entry_valid;
  logic      [PoolEntries-1:0]                 entry_axi;
  bank_t                                       entry_bank         [PoolEntries];
  row_t                                        entry_row          [PoolEntries];
  logic      [PoolEntries-1:0]                 row_hit;
  logic      [PoolEntries-1:0]                 admitted_due;

  // Bank counts
  logic      [   NumBanks-1:0][CountWidth-1:0] bank_count;
  logic      [   NumBanks-1:0][CountWidth-1:0] bank_axi_count;
  logic      [   NumBanks-1:0]                 alloc_to_bank;
  logic      [   NumBanks-1:0]                 pick_from_bank;
  logic      [   NumBanks-1:0]                 bank_single;
  logic      [ CountWidth-1:0]                 queue_max;
  logic      [ CountWidth-1:0]                 queue_max_less_one;
  logic      [ CountWidth-1:0]                 queue_max_less_two;

  bank_t                                       event_bank;
  bank_t                                       alloc_bank;
  bank_set_t                                   alloc_set;
  bank_t                                       pick_bank;
  logic                                        alloc_take;
  logic                                        alloc_axi;
  logic                                        alloc_hit_now;
  logic                                        alloc_hit_next;
  logic                                        pick_axi;
  logic                                        pick_mark;

  assign event_bank = {be_evt.rank, be_evt.bank_group, be_evt.bank};
  assign alloc_bank = bank_of(alloc.req.dram);
  assign alloc_set  = bank_set_of(alloc_bank);
  assign alloc_take = alloc.valid && !alloc.merged;
  assign alloc_axi  = alloc.req.source != SourceCoh;
  assign pick_bank  = pick.bank;
  assign pick_axi   = entry_axi[pick.entry];

  // Forwarded reads are served from the write buffer and leave the bank alone.
  assign pick_mark  = pick.valid && !pick.forwarded;

  // Decode the bank of each change
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      alloc_to_bank[bank]  = alloc_take && (alloc_bank == bank_t'(bank));
      pick_from_bank[bank] = pick.valid && (pick_bank == bank_t'(bank));
    end
  end

  // Register the refresh levels. The due level is kept as the hold level,
  // which falls once the level has been high for longer than the hold limit
  // and stays low until the level falls.
  always_comb begin
    for (int set = 0; set < NumBankSets; set++) begin
      hold_open[set] = hold_count[set] < hold_limit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_busy_q <= '0;
      set_busy_q     <= '0;
      set_due_q      <= '0;
    end else begin
      refresh_busy_q <= be_refresh_busy;
      set_busy_q     <= be_set_refresh_busy;
      set_due_q      <= be_set_refresh_due & hold_open;
    end
  end

  // Count the run of each due level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count <= '0;
    end else begin
      for (int set = 0; set < NumBankSets; set++) begin
        if (!be_set_refresh_due[set]) begin
          hold_count[set] <= '0;
        end else if (hold_open[set]) begin
          hold_count[set] <= hold_count[set] + 8'd1;
        end
      end
    end
  end

  // Advance the ready counters. They count down through a refresh too, because the busy time of
  // an event already includes the rest of a refresh that it overlaps. The pick raises its bank's counter one edge after the select,
  // so it loads one less than bank_gap, and the bank that pick names is held busy in the cycle
  // between. The bank then reads busy in the same cycles as if it had been raised at the select
  // edge, which keeps waiting entries of the bank from counting that cycle as eligible.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_count <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        logic [BusyWidth-1:0] count;
        count = ready_count[bank];
        if (count != '0) count = count - BusyWidth'(1);
        if (be_evt_valid && (event_bank == bank_t'(bank))) count = be_evt.busy;
        if (pick_mark && (pick_bank == bank_t'(bank)) && (bank_gap != '0) &&
            (count < BusyWidth'(bank_gap) - BusyWidth'(1))) begin
          count = BusyWidth'(bank_gap) - BusyWidth'(1);
        end
        ready_count[bank] <= count;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_ready[bank] = (ready_count[bank] == '0) && !refresh_busy_q[bank>>BankInRankWidth] &&
          !set_busy_q[bank_set_of(bank_t'(bank))] &&
          !(pick_mark && (pick_bank == bank_t'(bank)) && (bank_gap != '0));
    end
  end

  // Track open rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open <= '0;
    end else if (be_evt_valid) begin
      row_open[event_bank] <= be_evt.row_open;
    end
  end

  always_ff @(posedge clk) begin
    if (be_evt_valid) open_row[event_bank] <= be_evt.row;
  end

  // Find the row hit of a new entry
  // An event for the same bank at the allocation edge wins over the shadow.
  assign alloc_hit_now = row_open[alloc_bank] && (open_row[alloc_bank] == alloc.req.dram.row);
  assign alloc_hit_next = (be_evt_valid && (event_bank == alloc_bank)) ?
      (be_evt.row_open && (be_evt.row == alloc.req.dram.row)) : alloc_hit_now;

  // Keep entry coordinates and row hits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_axi   <= '0;
      row_hit     <= '0;
      for (int entry = 0; entry < PoolEntries; entry++) entry_bank[entry] <= '0;
    end else begin
      for (int entry = 0; entry < PoolEntries; entry++) begin
        if (alloc_take && (alloc.entry == entry_t'(entry))) begin
          entry_valid[entry] <= 1'b1;
          entry_axi[entry]   <= alloc_axi;
          entry_bank[entry]  <= alloc_bank;
          row_hit[entry]     <= alloc_hit_next;
        end else begin
          if (pick.valid && (pick.entry == entry_t'(entry))) entry_valid[entry] <= 1'b0;
          if (be_evt_valid && (entry_bank[entry] == event_bank)) begin
            row_hit[entry] <= be_evt.row_open && (be_evt.row == entry_row[entry]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_take) entry_row[alloc.entry] <= alloc.req.dram.row;
  end

  // Note the entries admitted while their set was due. A new entry takes the level of its lookup
  // cycle, and every entry of a set loses the bit once the set's level has been seen low.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_due <= '0;
    end else begin
      for (int entry = 0; entry < PoolEntries; entry++) begin
        if (alloc_take && (alloc.entry == entry_t'(entry))) begin
          admitted_due[entry] <= set_due_q[alloc_set];
        end else if (!set_due_q[bank_set_of(entry_bank[entry])]) begin
          admitted_due[entry] <= 1'b0;
        end
      end
    end
  end

  // Count entries per bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_count     <= '0;
      bank_axi_count <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        bank_count[bank] <= bank_count[bank] + CountWidth'(alloc_to_bank[bank]) -
            CountWidth'(pick_from_bank[bank]);
        bank_axi_count[bank] <= bank_axi_count[bank] +
            CountWidth'(alloc_to_bank[bank] && alloc_axi) -
            CountWidth'(pick_from_bank[bank] && pick_axi);
      end
    end
  end

  // Copy the cap and the two counts below it
  // The cap is protected and changes only while the block is quiesced and idle, so the copy
  // is exact whenever a request can be admitted. It keeps the CSR out of the admission path.
  // Out of reset every bank reads full and none has one place left.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_max          <= '0;
      queue_max_less_one <= '1;
      queue_max_less_two <= '1;
    end else begin
      queue_max          <= CountWidth'(bank_queue_max);
      queue_max_less_one <= CountWidth'(bank_queue_max) - CountWidth'(1);
      queue_max_less_two <= CountWidth'(bank_queue_max) - CountWidth'(2);
    end
  end

  // Flag full banks and single entries
  // The entry in alloc is counted here already, so that the admission in the cycle after it
  // sees every earlier admission and the cap is never exceeded. The cap still counts the entry
  // that pick names, one cycle longer than needed, to keep a subtraction off the admission path.
  // The flag compares the registered count first and adds the change of this cycle last, to
  // keep the adder off the admission and select paths.
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      logic adding;
      logic taking;
      bank_full[bank] = (bank_axi_count[bank] >= queue_max) ||
          (alloc_to_bank[bank] && alloc_axi &&
           (bank_axi_count[bank] + CountWidth'(1) >= queue_max));
      adding = alloc_to_bank[bank];
      taking = pick_from_bank[bank];
      if (adding == taking) begin
        bank_single[bank] = bank_count[bank] == CountWidth'(1);
      end else if (adding) begin
        bank_single[bank] = bank_count[bank] == '0;
      end else begin
        bank_single[bank] = bank_count[bank] == CountWidth'(2);
      end
    end
  end

  // Flag banks with one AXI place left, counting the entry in alloc as bank_full does
  // A cap of one gives a less-two value that no count reaches, so a bank that takes its only
  // place is full and not flagged.
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (alloc_to_bank[bank] && alloc_axi) begin
        bank_one_left[bank] = bank_axi_count[bank] == queue_max_less_two;
      end else begin
        bank_one_left[bank] = bank_axi_count[bank] == queue_max_less_one;
      end
    end
  end

  // Select the state of each entry's bank
  // The entry in alloc is not written yet, so its bank comes from alloc directly.
  always_comb begin
    for (int entry = 0; entry < PoolEntries; entry++) begin
      if (alloc_take && (alloc.entry == entry_t'(entry))) begin
        entry_bank_ready[entry]   = bank_ready[alloc_bank];
        entry_row_hit[entry]      = alloc_hit_now;
        entry_last[entry]         = bank_single[alloc_bank];
        entry_due[entry]          = set_due_q[alloc_set];
        entry_admitted_due[entry] = set_due_q[alloc_set];
      end else begin
        entry_bank_ready[entry]   = bank_ready[entry_bank[entry]];
        entry_row_hit[entry]      = row_hit[entry];
        entry_last[entry]         = bank_single[entry_bank[entry]];
        entry_due[entry]          = set_due_q[bank_set_of(entry_bank[entry])];
        entry_admitted_due[entry] = admitted_due[entry];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  int count_total;

  always_comb begin
    count_total = 0;
    for (int bank = 0; bank < NumBanks; bank++) count_total += int'(bank_count[bank]);
  end

  a_alloc_new_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> !entry_valid[alloc.entry])
  else $error("allocation of entry %0d that is still valid", alloc.entry);

  a_pick_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pick.valid |-> entry_valid[pick.entry])
  else $error("pick of entry %0d that is not valid", pick.entry);

  a_pick_bank_count :
  assert property (@(posedge clk) disable iff (!rst_n) pick.valid |-> (bank_count[pick_bank] != '0))
  else $error("pick of entry %0d names bank %0d with no entries", pick.entry, pick_bank);

  a_pick_bank_axi_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick.valid && pick_axi) |-> (bank_axi_count[pick_bank] != '0))
  else $error("pick of entry %0d names bank %0d with no AXI entries", pick.entry, pick_bank);

  a_pick_bank_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick.valid |-> (pick.bank == entry_bank[pick.entry]))
  else $error("pick of entry %0d names another bank than the entry holds", pick.entry);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_assert
    a_axi_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_to_bank[bank] && alloc_axi && $stable(
        bank_queue_max
    ) |-> (bank_axi_count[bank] < CountWidth'(bank_queue_max)))
    else
      $error(
          "bank %0d takes AXI entry %0d over its cap of %0d",
          bank,
          $sampled(
              bank_axi_count[bank]
          ) + 1,
          $sampled(
              bank_queue_max
          )
      );

    // The cap is a protected field, written only while the pool is empty
    a_axi_cap_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_axi_count[bank] <= CountWidth'(bank_queue_max))
    else
      $error(
          "bank %0d holds %0d AXI entries over its cap of %0d",
          bank,
          $sampled(
              bank_axi_count[bank]
          ),
          $sampled(
              bank_queue_max
          )
      );

    a_one_left :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_one_left[bank] == (int'(bank_axi_count[bank]) + int'(alloc_to_bank[bank] && alloc_axi) +
                              1 == int'(queue_max)))
    else $error("bank %0d one-place flag wrong at %0d AXI entries", bank, bank_axi_count[bank]);

    a_one_left_not_full :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_one_left[bank] && bank_full[bank]))
    else $error("bank %0d flagged both full and with one place left", bank);

    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_count[bank] <= CountWidth'(PoolEntries)) &&
      (bank_axi_count[bank] <= bank_count[bank]))
    else $error("bank %0d count out of range", bank);
  end

  a_cap_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_take && alloc_axi |-> queue_max == CountWidth'(bank_queue_max))
  else $error("AXI entry allocated while the cap copy %0d differs from the cap", queue_max);

  a_count_total :
  assert property (@(posedge clk) disable iff (!rst_n) count_total == $countones(entry_valid))
  else $error("bank counts disagree with the valid entries");

  // Keep the registered due levels of the last cycle and the busy levels of the last three
  logic [NumBankSets-1:0] set_due_last;
  logic [2:0][NumBankSets-1:0] set_busy_seen;
  logic pick_set_was_busy;
  logic [NumBankSets-1:0] set_bank_ready;
  logic [PoolEntries-1:0] entry_due_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_due_last  <= '0;
      set_busy_seen <= '0;
    end else begin
      set_due_last  <= set_due_q;
      set_busy_seen <= {set_busy_seen[1:0], set_busy_q};
    end
  end

  always_comb begin
    pick_set_was_busy = set_busy_seen[2][bank_set_of(pick_bank)];
    set_bank_ready = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank_ready[bank]) set_bank_ready[bank_set_of(bank_t'(bank))] = 1'b1;
    end
    for (int entry = 0; entry < PoolEntries; entry++) begin
      entry_due_last[entry] = set_due_last[bank_set_of(entry_bank[entry])];
    end
  end

  // A pick event follows its qualify cycle by three cycles
  a_pick_set_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pick_mark |-> !pick_set_was_busy)
  else $error("pick of entry %0d qualified while its set was in refresh", pick.entry);

  a_busy_set_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (set_busy_q & set_bank_ready) == '0)
  else $error("banks of sets %b ready while in refresh", set_busy_q & set_bank_ready);

  // Count the run of each due level apart from the design,
  // and check the hold level against it
  logic [NumBankSets-1:0][8:0] due_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_run <= '0;
    end else begin
      for (int set = 0; set < NumBankSets; set++) begin
        if (!be_set_refresh_due[set]) due_run[set] <= '0;
        else if (due_run[set] != '1) due_run[set] <= due_run[set] + 9'd1;
      end
    end
  end

  for (genvar set = 0; set < NumBankSets; set++) begin : g_hold_check
    a_hold_level :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> set_due_q[set] == ($past(
        be_set_refresh_due[set]
    ) && (due_run[set] <= {1'b0, $past(
        hold_limit
    )})))
    else $error("set %0d hold level wrong after a due run of %0d cycles", set, due_run[set]);
  end

  a_admitted_due_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    (entry_valid & admitted_due & ~entry_due_last) == '0)
  else
    $error(
        "entries %h count as admitted while due after the level of their set fell",
        entry_valid & admitted_due & ~entry_due_last
    );
`endif

endmodule
