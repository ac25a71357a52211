// Qualify-stage starvation, due-hold and activation-hold check

module lmf_sched_qualify_check
  import lmf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mode_e mode,
    input logic  refresh_aware,

    input logic   [PoolEntries-1:0] entry_valid,
    input logic   [PoolEntries-1:0] entry_write,
    input logic   [PoolEntries-1:0] entry_forwarded,
    input class_e [PoolEntries-1:0] entry_class,
    input logic   [PoolEntries-1:0] blocked,
    input logic   [PoolEntries-1:0] pinned,
    input logic   [PoolEntries-1:0] merge_pending,
    input logic   [PoolEntries-1:0] data_complete,
    input logic   [PoolEntries-1:0] entry_bank_ready,
    input logic   [PoolEntries-1:0] entry_row_hit,
    input logic   [PoolEntries-1:0] qos_urgent,
    input logic   [PoolEntries-1:0] starve_urgent,
    input logic   [PoolEntries-1:0] wait_urgent,
    input logic   [PoolEntries-1:0] marked,
    input logic   [PoolEntries-1:0] entry_due,
    input logic   [PoolEntries-1:0] entry_admitted_due,
    input logic   [PoolEntries-1:0] entry_act_hold,
    input logic   [PoolEntries-1:0] eligible,
    input logic   [PoolEntries-1:0] due_held,
    input logic   [PoolEntries-1:0] act_held,
    input logic   [PoolEntries-1:0] wait_counted,
    input logic   [PoolEntries-1:0] qualified,
    input tier_e  [PoolEntries-1:0] qualified_tier,
    input logic   [PoolEntries-1:0] qualified_starving,
    input logic   [PoolEntries-1:0] qualified_row_hit
);

  logic [PoolEntries-1:0] could_go;
  logic [PoolEntries-1:0] starving;
  logic [PoolEntries-1:0] hit_holdable;
  logic [PoolEntries-1:0] starving_expected;
  logic [PoolEntries-1:0] holdable_expected;
  logic [PoolEntries-1:0] coherent_expected;
  logic [PoolEntries-1:0] exempt;
  logic [PoolEntries-1:0] hit_goes;
  logic [PoolEntries-1:0] held_expected;
  logic [PoolEntries-1:0] held_last;
  logic [PoolEntries-1:0] act_expected;
  logic [PoolEntries-1:0] act_last;
  logic [PoolEntries-1:0] free_to_go;

  // Find the starving entries that could be picked now, and the row hits they would hold
  always_comb begin
    for (int entry = 0; entry < PoolEntries; entry++) begin
      could_go[entry] = entry_valid[entry] && !blocked[entry] && !pinned[entry] &&
          (entry_bank_ready[entry] || entry_forwarded[entry]) && (!entry_write[entry] ||
          (data_complete[entry] && !merge_pending[entry]));
      starving[entry] = starve_urgent[entry] && !entry_forwarded[entry];
      hit_holdable[entry] = entry_valid[entry] && entry_row_hit[entry] &&
          !entry_forwarded[entry] && !starving[entry] && !wait_urgent[entry] && !qos_urgent[entry];
    end
  end

  // Form the due hold from the rules: urgent, coherent, marked and forwarded entries never wait,
  // and a row hit from before the due level goes while it could be picked now
  always_comb begin
    for (int entry = 0; entry < PoolEntries; entry++) begin
      exempt[entry] = starving[entry] || wait_urgent[entry] || qos_urgent[entry] ||
          entry_class[entry] == ClassCoh || marked[entry] || entry_forwarded[entry];
      hit_goes[entry] = entry_row_hit[entry] && !entry_admitted_due[entry] && !blocked[entry] &&
          entry_write[entry] == (mode == ModeWrite);
      held_expected[entry] = refresh_aware && entry_valid[entry] && entry_due[entry] &&
          !exempt[entry] && !hit_goes[entry];
    end
  end

  // Form the activation hold: every entry of a held bank that needs an activation, whatever its
  // urgency or class
  always_comb begin
    for (int entry = 0; entry < PoolEntries; entry++) begin
      act_expected[entry] = entry_act_hold[entry] && entry_valid[entry] &&
          !entry_forwarded[entry] && !entry_row_hit[entry];
      free_to_go[entry] = could_go[entry] && !act_expected[entry];
    end
  end

  // Register the expected marks as qualify does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starving_expected <= '0;
      holdable_expected <= '0;
      coherent_expected <= '0;
      held_last         <= '0;
      act_last          <= '0;
    end else begin
      starving_expected <= starving & free_to_go;
      holdable_expected <= hit_holdable;
      coherent_expected <= marked & ~starving & ~wait_urgent & ~qos_urgent;
      held_last         <= due_held;
      act_last          <= act_held;
    end
  end

  // Assertions
  starving_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (starving & free_to_go & ~eligible) == '0)
  else $error("starving entries not eligible: %h", $sampled(starving & free_to_go & ~eligible));

  starving_marked :
  assert property (@(posedge clk) disable iff (!rst_n) qualified_starving == starving_expected)
  else $error("starving entries marked %h, expected %h", qualified_starving, starving_expected);

  holdable_hits_marked :
  assert property (@(posedge clk) disable iff (!rst_n) qualified_row_hit == holdable_expected)
  else $error("holdable row hits marked %h, expected %h", qualified_row_hit, holdable_expected);

  // An entry that a coherent request waits for goes in either mode, in the coherent tier
  marked_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (marked & free_to_go & ~eligible) == '0)
  else $error("marked entries not eligible: %h", $sampled(marked & free_to_go & ~eligible));

  due_hold_exact :
  assert property (@(posedge clk) disable iff (!rst_n) due_held == held_expected)
  else $error("due holds %h, expected %h", $sampled(due_held), $sampled(held_expected));

  held_never_exempt :
  assert property (@(posedge clk) disable iff (!rst_n) (due_held & exempt) == '0)
  else
    $error("urgent, coherent, marked or forwarded entries held: %h", $sampled(due_held & exempt));

  held_only_when_aware :
  assert property (@(posedge clk) disable iff (!rst_n) !refresh_aware |-> due_held == '0)
  else $error("entries %h held with refresh awareness clear", $sampled(due_held));

  held_not_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (due_held & eligible) == '0)
  else $error("held entries eligible: %h", $sampled(due_held & eligible));

  held_not_qualified :
  assert property (@(posedge clk) disable iff (!rst_n) (qualified & held_last) == '0)
  else $error("held entries qualified: %h", $sampled(qualified & held_last));

  // A held entry counts its wait whenever it could go but for the hold and the mode
  held_wait_counted :
  assert property (@(posedge clk) disable iff (!rst_n) (due_held & (could_go ^ wait_counted)) == '0)
  else
    $error(
        "held entries %h count their wait apart from their readiness",
        $sampled(
            due_held & (could_go ^ wait_counted)
        )
    );

  free_wait_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (~due_held & ~act_held & (eligible ^ wait_counted)) == '0)
  else
    $error(
        "entries %h count their wait apart from their eligibility",
        $sampled(
            ~due_held & ~act_held & (eligible ^ wait_counted)
        )
    );

  act_hold_exact :
  assert property (@(posedge clk) disable iff (!rst_n) act_held == act_expected)
  else $error("activation holds %h, expected %h", $sampled(act_held), $sampled(act_expected));

  act_held_not_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (act_held & eligible) == '0)
  else $error("entries %h eligible under the activation hold", $sampled(act_held & eligible));

  act_held_not_qualified :
  assert property (@(posedge clk) disable iff (!rst_n) (qualified & act_last) == '0)
  else $error("entries %h qualified under the activation hold", $sampled(qualified & act_last));

  act_held_wait_counted :
  assert property (@(posedge clk) disable iff (!rst_n) (act_held & (could_go ^ wait_counted)) == '0)
  else
    $error(
        "entries %h under the activation hold count their wait apart from their readiness",
        $sampled(
            act_held & (could_go ^ wait_counted)
        )
    );

  for (genvar entry = 0; entry < PoolEntries; entry++) begin : g_entry
    marked_coherent_tier :
    assert property (@(posedge clk) disable iff (!rst_n)
      coherent_expected[entry] |-> qualified_tier[entry] == TierCoh)
    else $error("marked entry %0d qualified in tier %0d", entry, qualified_tier[entry]);
  end

endmodule

bind lmf_sched_qualify lmf_sched_qualify_check u_qualify_check (.*);
