// Scheduler qualify stage

module lmf_sched_qualify
  import lmf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mode_e mode,

    // Entries, including the one being allocated
    input logic   [PoolEntries-1:0] entry_valid,
    input logic   [PoolEntries-1:0] entry_write,
    input logic   [PoolEntries-1:0] entry_forwarded,
    input class_e [PoolEntries-1:0] entry_class,
    input bank_t  [PoolEntries-1:0] entry_bank,

    // Entry state from the other units
    input logic [PoolEntries-1:0] blocked,
    input logic [PoolEntries-1:0] pinned,
    input logic [PoolEntries-1:0] merge_pending,
    input logic [PoolEntries-1:0] data_complete,
    input logic [PoolEntries-1:0] entry_bank_ready,
    input logic [PoolEntries-1:0] entry_row_hit,
    input logic [PoolEntries-1:0] qos_urgent,
    input logic [PoolEntries-1:0] starve_urgent,
    input logic [PoolEntries-1:0] wait_urgent,

    // Mode inputs
    output logic [PoolEntries-1:0] pickable_write,
    output logic                   read_pending,
    output logic                   write_pending,

    // This cycle's result and its registered copy
    output logic  [PoolEntries-1:0] eligible,
    output logic  [PoolEntries-1:0] qualified,
    output tier_e [PoolEntries-1:0] qualified_tier
);

  logic   [PoolEntries-1:0] data_ready;
  logic   [PoolEntries-1:0] pickable_read;
  logic   [PoolEntries-1:0] starving;
  logic   [PoolEntries-1:0] urgent;
  logic   [PoolEntries-1:0] ready_but_data;
  logic   [PoolEntries-1:0] ready;
  logic   [PoolEntries-1:0] mode_allowed;
  logic   [PoolEntries-1:0] row_hit;
  logic   [PoolEntries-1:0] hit_blocked;
  logic   [PoolEntries-1:0] qualify_ok;
  logic   [   NumBanks-1:0] bank_starving;
  logic   [   NumBanks-1:0][PoolEntries-1:0] starving_in_bank;
  tier_e  [PoolEntries-1:0] tier;

  // Sort out what could be picked, ignoring the mode
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      data_ready[entry] = !entry_write[entry] || (data_complete[entry] && !merge_pending[entry]);
      pickable_write[entry] = entry_valid[entry] && entry_write[entry] && !blocked[entry] &&
          !pinned[entry] && data_ready[entry];
      pickable_read[entry] = entry_valid[entry] && !entry_write[entry] &&
          !entry_forwarded[entry] && !blocked[entry];
      ready_but_data[entry] = entry_valid[entry] && !blocked[entry] && !pinned[entry] &&
          (entry_bank_ready[entry] || entry_forwarded[entry]);
      ready[entry] = ready_but_data[entry] && data_ready[entry];
      starving[entry] = starve_urgent[entry] && !entry_forwarded[entry];
      urgent[entry] = starving[entry] || wait_urgent[entry] || qos_urgent[entry];
      row_hit[entry] = entry_forwarded[entry] || entry_row_hit[entry];
    end
  end

  assign read_pending  = |pickable_read;
  assign write_pending = |pickable_write;

  // Apply the mode
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      if (entry_forwarded[entry] || urgent[entry] || entry_class[entry] == ClassCoh) begin
        mode_allowed[entry] = 1'b1;
      end else if (entry_write[entry]) begin
        mode_allowed[entry] = mode == ModeWrite || !read_pending;
      end else begin
        mode_allowed[entry] = mode == ModeRead || !write_pending;
      end
    end
  end

  // Mark banks holding a starving entry that could go now
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
        starving_in_bank[bank][entry] = starving[entry] && ready[entry] &&
            entry_bank[entry] == bank_t'(bank);
      end
      bank_starving[bank] = |starving_in_bank[bank];
    end
  end

  // Hold back the row hits of those banks
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      hit_blocked[entry] = !urgent[entry] && !entry_forwarded[entry] && entry_row_hit[entry] &&
          bank_starving[entry_bank[entry]];
      eligible[entry] = ready[entry] && mode_allowed[entry] && !hit_blocked[entry];
    end
  end

  // Qualify without waiting for write data, which the select stage checks
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      qualify_ok[entry] = ready_but_data[entry] && mode_allowed[entry] && !hit_blocked[entry];
    end
  end

  // Rank each entry
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      if (urgent[entry]) begin
        tier[entry] = TierUrgent;
      end else if (entry_class[entry] == ClassCoh) begin
        tier[entry] = TierCoh;
      end else if (row_hit[entry]) begin
        tier[entry] = TierHit;
      end else begin
        tier[entry] = TierRest;
      end
    end
  end

  // Register the result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qualified      <= '0;
      qualified_tier <= {PoolEntries{TierRest}};
    end else begin
      qualified      <= qualify_ok;
      qualified_tier <= tier;
    end
  end

endmodule
