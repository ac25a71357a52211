// Scheduler copy of the activation hold

module lmf_sched_hold
  import lmf_pkg::*;
(
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic  [   NumBanks-1:0] bank_hold,
    input bank_t [PoolEntries-1:0] entry_bank,
    input logic  [PoolEntries-1:0] alloc_hit,
    input bank_t                   alloc_bank,

    // Hold of each entry's bank as it was one cycle earlier
    output logic [PoolEntries-1:0] entry_hold
);

  logic  [   NumBanks-1:0] bank_hold_q;
  logic  [PoolEntries-1:0] entry_hold_q;
  bank_t [PoolEntries-1:0] next_bank;

  // Find each entry's bank after this edge
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      next_bank[entry] = alloc_hit[entry] ? alloc_bank : entry_bank[entry];
    end
  end

  // Register the hold per entry. This costs a cycle of hold latency and keeps the 64-way bank
  // select off the qualify path, whose pickable-write count already limits the subchannel.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_hold_q  <= '0;
      entry_hold_q <= '0;
    end else begin
      bank_hold_q <= bank_hold;
      for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
        entry_hold_q[entry] <= bank_hold[next_bank[entry]];
      end
    end
  end

  // Read the entry being allocated from the bank copy, which has the same age
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      entry_hold[entry] = alloc_hit[entry] ? bank_hold_q[alloc_bank] : entry_hold_q[entry];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar entry = 0; entry < PoolEntries; entry++) begin : g_entry
    entry_hold_follows_bank :
    assert property (@(posedge clk) disable iff (!rst_n) !alloc_hit[entry] && !$isunknown(
        entry_bank[entry]
    ) && $past(
        rst_n
    ) |-> entry_hold[entry] == bank_hold_q[entry_bank[entry]])
    else $error("entry %0d reads a hold that is not its bank's", entry);
  end
`endif

endmodule
