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

    // Back-end status
    input logic                   be_evt_valid,
    input be_evt_t                be_evt,
    input logic    [NumRanks-1:0] be_refresh_busy,

    // Pool changes
    // Only the DRAM coordinates and source of a new entry are kept, and the registered pick
    // is read by the assertions alone.
    /* verilator lint_off UNUSEDSIGNAL */
    input alloc_t alloc,
    input pick_t  pick_now,
    input pick_t  pick,
    /* verilator lint_on UNUSEDSIGNAL */

    // State per entry and per bank
    output logic [PoolEntries-1:0] entry_row_hit,
    output logic [PoolEntries-1:0] entry_bank_ready,
    output logic [   NumBanks-1:0] bank_read_full,
    output logic [   NumBanks-1:0] bank_write_full,
    output logic                   pick_last_to_bank
);

  localparam int unsigned CountWidth = 7;
  localparam int unsigned BankInRankWidth = BankGroupWidth + BankWidth;

  // Bank shadow
  logic  [   NumBanks-1:0]                 row_open;
  row_t                                    open_row         [   NumBanks];
  logic  [   NumBanks-1:0][ BusyWidth-1:0] ready_count;
  logic  [   NumBanks-1:0]                 bank_ready;

  // Entry state
  logic  [PoolEntries-1:0]                 entry_valid;
  logic  [PoolEntries-1:0]                 entry_axi;
  logic  [PoolEntries-1:0]                 entry_write;
  bank_t                                   entry_bank       [PoolEntries];
  row_t                                    entry_row        [PoolEntries];
  logic  [PoolEntries-1:0]                 row_hit;
  logic  [PoolEntries-1:0]                 entry_last;

  // Bank counts
  logic  [   NumBanks-1:0][CountWidth-1:0] bank_count;
  logic  [   NumBanks-1:0][CountWidth-1:0] bank_read_count;
  logic  [   NumBanks-1:0][CountWidth-1:0] bank_write_count;
  logic  [   NumBanks-1:0]                 alloc_to_bank;
  logic  [   NumBanks-1:0]                 pick_from_bank;
  logic  [   NumBanks-1:0]                 bank_single;

  bank_t                                   event_bank;
  bank_t                                   alloc_bank;
  bank_t                                   pick_bank;
  logic                                    alloc_take;
  logic                                    alloc_axi;
  logic                                    alloc_write;
  logic                                    alloc_hit_now;
  logic                                    alloc_hit_next;
  logic                                    pick_axi;
  logic                                    pick_write;
  logic                                    pick_mark;

  assign event_bank = {be_evt.rank, be_evt.bank_group, be_evt.bank};
  assign alloc_bank = bank_of(alloc.req.dram);
  assign alloc_take = alloc.valid && !alloc.merged;
  assign alloc_axi = alloc.req.source != SourceCoh;
  assign alloc_write = alloc.req.write;
  assign pick_bank = entry_bank[pick_now.entry];
  assign pick_axi = entry_axi[pick_now.entry];
  assign pick_write = entry_write[pick_now.entry];

  // Forwarded reads are served from the write buffer and leave the bank alone.
  assign pick_mark = pick_now.valid && !pick_now.forwarded;

  // Decode the bank of each change
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      alloc_to_bank[bank]  = alloc_take && (alloc_bank == bank_t'(bank));
      pick_from_bank[bank] = pick_now.valid && (pick_bank == bank_t'(bank));
    end
  end

  // Advance the ready counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_count <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        logic [BusyWidth-1:0] count;
        logic                 held;
        held  = be_refresh_busy[bank>>BankInRankWidth];
        count = ready_count[bank];
        if (!held && (count != '0)) count = count - BusyWidth'(1);
        if (be_evt_valid && (event_bank == bank_t'(bank))) count = be_evt.busy;
        if (pick_mark && (pick_bank == bank_t'(bank)) && (count < BusyWidth'(bank_gap))) begin
          count = BusyWidth'(bank_gap);
        end
        ready_count[bank] <= count;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_ready[bank] = (ready_count[bank] == '0) && !be_refresh_busy[bank>>BankInRankWidth];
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
      entry_write <= '0;
      row_hit     <= '0;
      for (int entry = 0; entry < PoolEntries; entry++) entry_bank[entry] <= '0;
    end else begin
      for (int entry = 0; entry < PoolEntries; entry++) begin
        if (alloc_take && (alloc.entry == entry_t'(entry))) begin
          entry_valid[entry] <= 1'b1;
          entry_axi[entry]   <= alloc_axi;
          entry_write[entry] <= alloc_write;
          entry_bank[entry]  <= alloc_bank;
          row_hit[entry]     <= alloc_hit_next;
        end else begin
          if (pick_now.valid && (pick_now.entry == entry_t'(entry))) entry_valid[entry] <= 1'b0;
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

  // Count entries per bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_count       <= '0;
      bank_read_count  <= '0;
      bank_write_count <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        bank_count[bank] <= bank_count[bank] + CountWidth'(alloc_to_bank[bank]) -
            CountWidth'(pick_from_bank[bank]);
        bank_read_count[bank] <= bank_read_count[bank] +
            CountWidth'(alloc_to_bank[bank] && alloc_axi && !alloc_write) -
            CountWidth'(pick_from_bank[bank] && pick_axi && !pick_write);
        bank_write_count[bank] <= bank_write_count[bank] +
            CountWidth'(alloc_to_bank[bank] && alloc_axi && alloc_write) -
            CountWidth'(pick_from_bank[bank] && pick_axi && pick_write);
      end
    end
  end

  // Flag full banks and single entries
  // The entry in alloc is counted here already, so that the admission in the cycle after
  // it sees the bank's true count. Reads and writes are capped apart, so writes that wait
  // for their data never keep out the reads that bring it.
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      logic [CountWidth-1:0] read_count_now;
      logic [CountWidth-1:0] write_count_now;
      logic [CountWidth-1:0] count_now;
      read_count_now = bank_read_count[bank] +
          CountWidth'(alloc_to_bank[bank] && alloc_axi && !alloc_write);
      write_count_now = bank_write_count[bank] +
          CountWidth'(alloc_to_bank[bank] && alloc_axi && alloc_write);
      count_now = bank_count[bank] + CountWidth'(alloc_to_bank[bank]);
      bank_read_full[bank] = read_count_now >= CountWidth'(bank_queue_max);
      bank_write_full[bank] = write_count_now >= CountWidth'(bank_queue_max);
      bank_single[bank] = count_now == CountWidth'(1);
    end
  end

  // Select the state of each entry's bank
  // The entry in alloc is not written yet, so its bank comes from alloc directly.
  always_comb begin
    for (int entry = 0; entry < PoolEntries; entry++) begin
      if (alloc_take && (alloc.entry == entry_t'(entry))) begin
        entry_bank_ready[entry] = bank_ready[alloc_bank];
        entry_row_hit[entry]    = alloc_hit_now;
        entry_last[entry]       = bank_single[alloc_bank];
      end else begin
        entry_bank_ready[entry] = bank_ready[entry_bank[entry]];
        entry_row_hit[entry]    = row_hit[entry];
        entry_last[entry]       = bank_single[entry_bank[entry]];
      end
    end
  end

  assign pick_last_to_bank = pick_now.valid && entry_last[pick_now.entry];

  // Assertions
`ifndef SYNTHESIS
  entry_t last_pick_entry;
  int     count_total;

  always_ff @(posedge clk) last_pick_entry <= pick_now.entry;

  always_comb begin
    count_total = 0;
    for (int bank = 0; bank < NumBanks; bank++) count_total += int'(bank_count[bank]);
  end

  a_alloc_new_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> !entry_valid[alloc.entry])
  else $error("allocation of entry %0d that is still valid", alloc.entry);

  a_pick_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_now.valid |-> entry_valid[pick_now.entry])
  else $error("pick of entry %0d that is not valid", pick_now.entry);

  a_pick_bank_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_now.valid |-> (bank_count[pick_bank] != '0))
  else $error("pick of entry %0d names bank %0d with no entries", pick_now.entry, pick_bank);

  a_pick_bank_axi_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick_now.valid && pick_axi) |->
        ((pick_write ? bank_write_count[pick_bank] : bank_read_count[pick_bank]) != '0))
  else $error("pick of entry %0d names bank %0d with no AXI entries", pick_now.entry, pick_bank);

  a_pick_bank_matches :
  assert property (@(posedge clk) disable iff (!rst_n) pick_mark |-> (pick_now.bank == pick_bank))
  else $error("pick of entry %0d names another bank than the entry holds", pick_now.entry);

  a_pick_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_now.valid |=> (pick.valid && (pick.entry == last_pick_entry)))
  else $error("registered pick does not follow the select stage");

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_assert
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_count[bank] <= CountWidth'(PoolEntries)) &&
      (bank_read_count[bank] + bank_write_count[bank] <= bank_count[bank]))
    else $error("bank %0d count out of range", bank);
  end

  a_count_total :
  assert property (@(posedge clk) disable iff (!rst_n) count_total == $countones(entry_valid))
  else $error("bank counts disagree with the valid entries");
`endif

endmodule
