// Starvation bound proof harness

module lmf_sched_starve_formal #(
    parameter int unsigned Entries = 8,
    parameter int unsigned Banks = 4,
    localparam int unsigned IndexWidth = $clog2(Entries),
    localparam int unsigned BankIndexBits = $clog2(Banks)
) (
    input logic clk,

    // Limits, held for the whole run
    input logic [ 7:0] starve_threshold,
    input logic [11:0] wait_limit,

    // New entries
    input logic                     alloc_request,
    input logic [   IndexWidth-1:0] alloc_entry,
    input logic [BankIndexBits-1:0] alloc_bank,

    // Entry state from the rest of the subchannel
    input logic [Entries-1:0] ready,
    input logic [Entries-1:0] row_hit,
    input logic [Entries-1:0] qos_urgent,
    input logic [Entries-1:0] coherent,

    // Due hold, and whether a held entry could go but for the hold and the mode
    input logic [Entries-1:0] held,
    input logic [Entries-1:0] countable,

    // Credits and the bank gap, applied after the tiers are formed
    input logic [Entries-1:0] live
);

  localparam int unsigned CountWidth = 9;
  localparam int unsigned WaitCountWidth = IndexWidth + 1;
  localparam int unsigned WaitWidth = 13;

  logic                                         rst_n = 1'b0;
  logic [              7:0]                     threshold_held;
  logic [             11:0]                     wait_limit_held;

  logic                                         alloc_valid;
  logic [      Entries-1:0]                     entry_valid;
  logic [      Entries-1:0]                     now_valid;
  logic [      Entries-1:0][ BankIndexBits-1:0] entry_bank;
  logic [      Entries-1:0][       Entries-1:0] older;
  logic [      Entries-1:0]                     starve_urgent;
  logic [      Entries-1:0]                     wait_urgent;

  logic [      Entries-1:0]                     urgent;
  logic [      Entries-1:0]                     ready_now;
  logic [        Banks-1:0]                     bank_starving;
  logic [      Entries-1:0]                     hit_blocked;
  logic [      Entries-1:0]                     eligible;
  logic [      Entries-1:0]                     counting;
  logic [      Entries-1:0]                     pickable;
  logic [      Entries-1:0]                     urgent_live;
  logic [      Entries-1:0]                     coherent_live;
  logic [      Entries-1:0]                     hit_live;
  logic [      Entries-1:0]                     candidates;
  logic [      Entries-1:0]                     winner;
  logic                                         pick_valid;
  logic [   IndexWidth-1:0]                     pick_entry;
  logic [BankIndexBits-1:0]                     pick_bank;

  logic                                         last_pick_valid;
  logic [   IndexWidth-1:0]                     last_pick_entry;
  logic [BankIndexBits-1:0]                     last_pick_bank;

  logic [      Entries-1:0]                     passed_now;
  logic [      Entries-1:0]                     passed_last;
  logic [      Entries-1:0][    CountWidth-1:0] passed_count;
  logic [      Entries-1:0][    CountWidth-1:0] bypass_count;
  logic [      Entries-1:0][WaitCountWidth-1:0] urgent_wait;
  logic [      Entries-1:0][     WaitWidth-1:0] counted;
  logic [      Entries-1:0][     WaitWidth-1:0] held_run;

  // Hold reset for the first cycle and the limits after it
  always_ff @(posedge clk) begin
    rst_n           <= 1'b1;
    threshold_held  <= starve_threshold;
    wait_limit_held <= wait_limit;
  end

  always_comb
    assume (!rst_n || (starve_threshold == threshold_held && wait_limit == wait_limit_held));

  // Age order and counters under test
  lmf_sched_age #(
      .Entries(Entries)
  ) u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_entry(alloc_entry),
      .entry_valid(entry_valid),
      .older      (older)
  );

  lmf_sched_count #(
      .Entries(Entries),
      .Banks  (Banks)
  ) u_count (
      .clk             (clk),
      .rst_n           (rst_n),
      .starve_threshold(starve_threshold),
      .wait_limit      (wait_limit),
      .entry_valid     (entry_valid),
      .entry_bank      (entry_bank),
      .entry_forwarded ('0),
      .older           (older),
      .eligible        (counting),
      .now_valid       (now_valid),
      .bank_picked     (last_pick_valid),
      .bank_pick_entry (last_pick_entry),
      .bank_pick_bank  (last_pick_bank),
      .starve_urgent   (starve_urgent),
      .wait_urgent     (wait_urgent)
  );

  // Allocate only an entry that was free for a whole cycle
  // Admission frees an entry from the registered pick and cannot hand it out
  // while that pick is presented. The counters need that free cycle to clear.
  assign alloc_valid = alloc_request && !entry_valid[alloc_entry] &&
      !(last_pick_valid && last_pick_entry == alloc_entry);

  assign now_valid = entry_valid | (Entries'(alloc_valid) << alloc_entry);

  // Hold only entries in the pool that are neither urgent nor coherent
  always_comb assume ((held & ~now_valid) == '0 && (held & (urgent | coherent)) == '0);

  // Hold the row hits of a bank with a ready starving entry
  // A held row hit stays eligible and counts toward its wait limit, as in the
  // scheduler, but it cannot be picked. An entry held by a due refresh is not
  // eligible and counts its wait while it is countable.
  always_comb begin
    urgent    = starve_urgent | wait_urgent | qos_urgent;
    ready_now = entry_valid & ready;
    bank_starving = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (starve_urgent[entry] && ready_now[entry]) bank_starving[entry_bank[entry]] = 1'b1;
    end
    for (int entry = 0; entry < Entries; entry++) begin
      hit_blocked[entry] = !urgent[entry] && row_hit[entry] && bank_starving[entry_bank[entry]];
    end
    eligible = ready_now & ~held;
    counting = eligible | (held & countable);
    pickable = eligible & ~hit_blocked;
  end

  // Pick the oldest live entry of the highest tier that has one
  // Coherent and marked entries take the tier between urgent and row hit.
  always_comb begin
    urgent_live   = pickable & urgent & live;
    coherent_live = pickable & coherent & live;
    hit_live      = pickable & row_hit & live;
    if (urgent_live != '0) begin
      candidates = urgent_live;
    end else if (coherent_live != '0) begin
      candidates = coherent_live;
    end else if (hit_live != '0) begin
      candidates = hit_live;
    end else begin
      candidates = pickable & live;
    end
    for (int entry = 0; entry < Entries; entry++) begin
      winner[entry] = candidates[entry] && (candidates & older[entry]) == '0;
    end
  end

  always_comb begin
    pick_valid = winner != '0;
    pick_entry = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (winner[entry]) pick_entry = IndexWidth'(entry);
    end
    pick_bank = entry_bank[pick_entry];
  end

  // Find the entries that a pick passes over in its bank
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      passed_now[entry] = pick_valid && entry_valid[entry] && !winner[entry] &&
          entry_bank[entry] == pick_bank && older[pick_entry][entry];
      passed_last[entry] = last_pick_valid && entry_valid[entry] &&
          entry_bank[entry] == last_pick_bank && older[last_pick_entry][entry];
    end
  end

  // Keep the entries and the last pick as the scheduler does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid     <= '0;
      entry_bank      <= '0;
      last_pick_valid <= 1'b0;
      last_pick_entry <= '0;
      last_pick_bank  <= '0;
    end else begin
      entry_valid <= (entry_valid & ~winner) | (Entries'(alloc_valid) << alloc_entry);
      if (alloc_valid) entry_bank[alloc_entry] <= alloc_bank;
      last_pick_valid <= pick_valid;
      last_pick_entry <= pick_entry;
      last_pick_bank  <= pick_bank;
    end
  end

  // Count the picks that passed each entry, at the pick and as the counter sees them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_count <= '0;
      bypass_count <= '0;
      urgent_wait  <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (alloc_valid && alloc_entry == IndexWidth'(entry)) begin
          passed_count[entry] <= '0;
          bypass_count[entry] <= '0;
        end else begin
          if (passed_now[entry] && !passed_count[entry][CountWidth-1]) begin
            passed_count[entry] <= passed_count[entry] + 1'b1;
          end
          if (passed_last[entry] && !bypass_count[entry][CountWidth-1]) begin
            bypass_count[entry] <= bypass_count[entry] + 1'b1;
          end
        end
        if (entry_valid[entry] && urgent[entry] && ready[entry] && live[entry] && pick_valid &&
            !winner[entry]) begin
          urgent_wait[entry] <= urgent_wait[entry] + 1'b1;
        end else begin
          urgent_wait[entry] <= '0;
        end
      end
    end
  end

  // Count the cycles the wait counter should have counted, and the cycles in a
  // row that each entry has been held and countable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted  <= '0;
      held_run <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (!now_valid[entry]) begin
          counted[entry] <= '0;
        end else if (counting[entry] && !counted[entry][WaitWidth-1]) begin
          counted[entry] <= counted[entry] + 1'b1;
        end
        if (held[entry] && countable[entry]) begin
          held_run[entry] <= held_run[entry] + 1'b1;
        end else begin
          held_run[entry] <= '0;
        end
      end
    end
  end

  // Check the bound for each entry
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    starve_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      !entry_valid[entry] ||
      starve_urgent[entry] == (bypass_count[entry] >= {1'b0, starve_threshold}));

    starve_passed_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      !entry_valid[entry] || starve_urgent[entry] ||
      passed_count[entry] <= {1'b0, starve_threshold});

    urgent_never_passed :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(passed_now[entry] && urgent[entry] && ready[entry] && live[entry]));

    starving_blocks_hits :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(winner[entry] && !urgent[entry] && row_hit[entry] && bank_starving[entry_bank[entry]]));

    urgent_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      urgent_wait[entry] <= WaitCountWidth'(Entries - 1));

    wait_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      wait_urgent[entry] == (counted[entry] >= WaitWidth'(wait_limit)));

    held_turns_urgent :
    assert property (@(posedge clk) disable iff (!rst_n)
      !now_valid[entry] || held_run[entry] < WaitWidth'(wait_limit) || wait_urgent[entry]);

    held_run_bound :
    assert property (@(posedge clk) disable iff (!rst_n) held_run[entry] <= WaitWidth'(wait_limit));

    // Strengthen the induction with the counts it cannot infer
    // A picked entry keeps its count until the edge after its pick is presented.
    starve_count_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid[entry] ? CountWidth'(u_count.starve_count[entry]) ==
          (bypass_count[entry][CountWidth-1] ? CountWidth'(255) : bypass_count[entry])
                         : (u_count.starve_count[entry] == '0 ||
                            (last_pick_valid && last_pick_entry == IndexWidth'(entry))));

    passed_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      !entry_valid[entry] || passed_count[entry] ==
          (bypass_count[entry][CountWidth-1] ? bypass_count[entry] :
           bypass_count[entry] + CountWidth'(passed_last[entry])));

    wait_count_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      WaitWidth'(u_count.wait_count[entry]) ==
          (counted[entry][WaitWidth-1] ? WaitWidth'(4095) : counted[entry]));

    held_run_counted :
    assert property (@(posedge clk) disable iff (!rst_n) held_run[entry] <= counted[entry]);

    urgent_wait_older :
    assert property (@(posedge clk) disable iff (!rst_n)
      urgent_wait[entry] == '0 || (entry_valid[entry] &&
      WaitCountWidth'(urgent_wait[entry]) + WaitCountWidth'($countones(
        entry_valid & older[entry]
    )) <= WaitCountWidth'(Entries - 1)));
  end

endmodule
