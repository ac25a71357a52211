// Scheduler qualify stage

module lmf_sched_qualify
  import lmf_pkg::*;
(
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input mode_e mode,
    input logic  refresh_aware,

    // Entries, including the one being allocated
    input logic   [PoolEntries-1:0] entry_valid,
    input logic   [PoolEntries-1:0] entry_write,
    input logic   [PoolEntries-1:0] entry_forwarded,
    input class_e [PoolEntries-1:0] entry_class,
    input logic   [PoolEntries-1:0] marked,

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
    input logic [PoolEntries-1:0] entry_due,
    input logic [PoolEntries-1:0] entry_admitted_due,
    input logic [PoolEntries-1:0] entry_act_hold,

    // Mode inputs
    output logic [PoolEntries-1:0] pickable_write,
    output logic                   read_pending,
    output logic                   write_pending,

    // This cycle's result and its registered copy
    output logic  [PoolEntries-1:0] due_held,
    output logic  [PoolEntries-1:0] act_held,
    output logic  [PoolEntries-1:0] wait_counted,
    output logic  [PoolEntries-1:0] qualified,
    output tier_e [PoolEntries-1:0] qualified_tier,

    // Registered inputs of the tier stage's row-hit hold
    output logic [PoolEntries-1:0] qualified_starving,
    output logic [PoolEntries-1:0] qualified_row_hit
);

  logic  [PoolEntries-1:0] data_ready;
  logic  [PoolEntries-1:0] pickable_read;
  logic  [PoolEntries-1:0] starving;
  logic  [PoolEntries-1:0] urgent;
  logic  [PoolEntries-1:0] coherent;
  logic  [PoolEntries-1:0] ready_but_data;
  logic  [PoolEntries-1:0] ready;
  logic  [PoolEntries-1:0] mode_allowed;
  logic  [PoolEntries-1:0] row_hit;
  logic  [PoolEntries-1:0] eligible;
  logic  [PoolEntries-1:0] mode_kind;
  logic  [PoolEntries-1:0] due_exempt;
  logic  [PoolEntries-1:0] held;
  logic  [PoolEntries-1:0] starving_ready;
  logic  [PoolEntries-1:0] holdable_hit;
  logic  [PoolEntries-1:0] qualify_ok;
  tier_e [PoolEntries-1:0] tier;

  // Hold back the entries of a due set. A row hit admitted before the set fell due goes on
  // only while it could be picked now, so that a row hit that waits keeps the set busy no longer
  // than a row miss. The mode term uses the registered mode alone, because the pending counts
  // are formed from the hold.
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      starving[entry] = starve_urgent[entry] && !entry_forwarded[entry];
      urgent[entry] = starving[entry] || wait_urgent[entry] || qos_urgent[entry];
      coherent[entry] = entry_class[entry] == ClassCoh || marked[entry];
      mode_kind[entry] = entry_write[entry] == (mode == ModeWrite);
      due_exempt[entry] = entry_row_hit[entry] && !entry_admitted_due[entry] && !blocked[entry] &&
          mode_kind[entry];
      due_held[entry] = refresh_aware && entry_valid[entry] && entry_due[entry] &&
          !urgent[entry] && !coherent[entry] && !entry_forwarded[entry] && !due_exempt[entry];
    end
  end

  // Hold back the entries of a bank over its activation limit unless they need no activation.
  // No urgency or class exempts them. The per-entry hold is a flop, so this term settles well
  // before the due hold and the OR below adds no depth to the pending-write count.
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      act_held[entry] = entry_act_hold[entry] && entry_valid[entry] &&
          !entry_forwarded[entry] && !entry_row_hit[entry];
    end
  end

  assign held = due_held | act_held;

  // Sort out what could be picked, ignoring the mode
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      data_ready[entry] = !entry_write[entry] || (data_complete[entry] && !merge_pending[entry]);
      pickable_write[entry] = entry_valid[entry] && entry_write[entry] && !blocked[entry] &&
          !pinned[entry] && data_ready[entry] && !held[entry];
      pickable_read[entry] = entry_valid[entry] && !entry_write[entry] &&
          !entry_forwarded[entry] && !blocked[entry] && !held[entry];
      ready_but_data[entry] = entry_valid[entry] && !blocked[entry] && !pinned[entry] &&
          (entry_bank_ready[entry] || entry_forwarded[entry]);
      ready[entry] = ready_but_data[entry] && data_ready[entry];
      row_hit[entry] = entry_forwarded[entry] || entry_row_hit[entry];
    end
  end

  assign read_pending  = |pickable_read;
  assign write_pending = |pickable_write;

  // Apply the mode
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      if (entry_forwarded[entry] || urgent[entry] || coherent[entry]) begin
        mode_allowed[entry] = 1'b1;
      end else if (entry_write[entry]) begin
        mode_allowed[entry] = mode == ModeWrite || !read_pending;
      end else begin
        mode_allowed[entry] = mode == ModeRead || !write_pending;
      end
    end
  end

  // Mark the starving entries that could go now and the row hits they hold back. The tier
  // stage applies the hold, so that it ends with the starving entry's pick. A starving entry
  // under the activation hold cannot go, so it holds back no row hit of its bank.
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      starving_ready[entry] = starving[entry] && ready[entry] && !act_held[entry];
      holdable_hit[entry] = entry_valid[entry] && !urgent[entry] && !entry_forwarded[entry] &&
          entry_row_hit[entry];
      eligible[entry] = ready[entry] && mode_allowed[entry] && !held[entry];
    end
  end

  // Count the wait of a held entry whatever the mode, so that it turns urgent even while its
  // set stays due and the other mode runs
  assign wait_counted = eligible | (ready & held);

  // Qualify without waiting for write data, which the select stage checks
  assign qualify_ok   = ready_but_data & mode_allowed & ~held;

  // Rank each entry
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      if (urgent[entry]) begin
        tier[entry] = TierUrgent;
      end else if (coherent[entry]) begin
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
      qualified          <= '0;
      qualified_tier     <= {PoolEntries{TierRest}};
      qualified_starving <= '0;
      qualified_row_hit  <= '0;
    end else begin
      qualified          <= qualify_ok;
      qualified_tier     <= tier;
      qualified_starving <= starving_ready;
      qualified_row_hit  <= holdable_hit;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  held_not_qualified :
  assert property (@(posedge clk) disable iff (!rst_n) (qualified & $past(due_held)) == '0)
  else $error("entries %h qualified while held by a due refresh", $past(due_held) & qualified);

  held_not_pickable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((pickable_write | pickable_read) & due_held) == '0)
  else $error("entries %h held by a due refresh count as pickable", due_held);

  held_only_when_aware :
  assert property (@(posedge clk) disable iff (!rst_n) !refresh_aware |-> due_held == '0)
  else $error("entries held by a due refresh with refresh awareness off");

  held_never_urgent_or_coherent :
  assert property (@(posedge clk) disable iff (!rst_n)
    (due_held & (urgent | coherent | entry_forwarded)) == '0)
  else $error("urgent, coherent or forwarded entries %h held by a due refresh", due_held);

  held_counts_wait :
  assert property (@(posedge clk) disable iff (!rst_n) (due_held & ready & ~wait_counted) == '0)
  else $error("held entries %h that are ready do not count their wait", due_held & ready);

  act_held_not_qualified :
  assert property (@(posedge clk) disable iff (!rst_n) (qualified & $past(act_held)) == '0)
  else $error("entries %h qualified under the activation hold", $past(act_held) & qualified);

  act_held_not_pickable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((pickable_write | pickable_read) & act_held) == '0)
  else $error("entries %h under the activation hold count as pickable", act_held);

  act_held_needs_activation :
  assert property (@(posedge clk) disable iff (!rst_n) (act_held & row_hit) == '0)
  else $error("row hits or forwarded reads %h under the activation hold", act_held & row_hit);

  act_held_counts_wait :
  assert property (@(posedge clk) disable iff (!rst_n) (act_held & ready & ~wait_counted) == '0)
  else $error("entries %h under the activation hold do not count their wait", act_held & ready);
`endif

endmodule
