// Qualify-stage starvation check

module lmf_sched_qualify_check
  import lmf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  [PoolEntries-1:0] entry_valid,
    input logic  [PoolEntries-1:0] entry_write,
    input logic  [PoolEntries-1:0] entry_forwarded,
    input logic  [PoolEntries-1:0] blocked,
    input logic  [PoolEntries-1:0] pinned,
    input logic  [PoolEntries-1:0] merge_pending,
    input logic  [PoolEntries-1:0] data_complete,
    input logic  [PoolEntries-1:0] entry_bank_ready,
    input logic  [PoolEntries-1:0] entry_row_hit,
    input logic  [PoolEntries-1:0] qos_urgent,
    input logic  [PoolEntries-1:0] starve_urgent,
    input logic  [PoolEntries-1:0] wait_urgent,
    input logic  [PoolEntries-1:0] marked,
    input logic  [PoolEntries-1:0] eligible,
    input tier_e [PoolEntries-1:0] qualified_tier,
    input logic  [PoolEntries-1:0] qualified_starving,
    input logic  [PoolEntries-1:0] qualified_row_hit
);

  logic [PoolEntries-1:0] could_go;
  logic [PoolEntries-1:0] starving;
  logic [PoolEntries-1:0] hit_holdable;
  logic [PoolEntries-1:0] starving_expected;
  logic [PoolEntries-1:0] holdable_expected;
  logic [PoolEntries-1:0] coherent_expected;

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

  // Register the expected marks as qualify does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starving_expected <= '0;
      holdable_expected <= '0;
      coherent_expected <= '0;
    end else begin
      starving_expected <= starving & could_go;
      holdable_expected <= hit_holdable;
      coherent_expected <= marked & ~starving & ~wait_urgent & ~qos_urgent;
    end
  end

  // Assertions
  starving_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (starving & could_go & ~eligible) == '0)
  else $error("starving entries not eligible: %h", $sampled(starving & could_go & ~eligible));

  starving_marked :
  assert property (@(posedge clk) disable iff (!rst_n) qualified_starving == starving_expected)
  else $error("starving entries marked %h, expected %h", qualified_starving, starving_expected);

  holdable_hits_marked :
  assert property (@(posedge clk) disable iff (!rst_n) qualified_row_hit == holdable_expected)
  else $error("holdable row hits marked %h, expected %h", qualified_row_hit, holdable_expected);

  // An entry that a coherent request waits for goes in either mode, in the coherent tier
  marked_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (marked & could_go & ~eligible) == '0)
  else $error("marked entries not eligible: %h", $sampled(marked & could_go & ~eligible));

  for (genvar entry = 0; entry < PoolEntries; entry++) begin : g_entry
    marked_coherent_tier :
    assert property (@(posedge clk) disable iff (!rst_n)
      coherent_expected[entry] |-> qualified_tier[entry] == TierCoh)
    else $error("marked entry %0d qualified in tier %0d", entry, qualified_tier[entry]);
  end

endmodule

bind lmf_sched_qualify lmf_sched_qualify_check u_qualify_check (.*);
