// Qualify-stage starvation check

module lmf_sched_qualify_check
  import lmf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  [PoolEntries-1:0] entry_valid,
    input logic  [PoolEntries-1:0] entry_write,
    input logic  [PoolEntries-1:0] entry_forwarded,
    input bank_t [PoolEntries-1:0] entry_bank,
    input logic  [PoolEntries-1:0] blocked,
    input logic  [PoolEntries-1:0] pinned,
    input logic  [PoolEntries-1:0] merge_pending,
    input logic  [PoolEntries-1:0] data_complete,
    input logic  [PoolEntries-1:0] entry_bank_ready,
    input logic  [PoolEntries-1:0] entry_row_hit,
    input logic  [PoolEntries-1:0] qos_urgent,
    input logic  [PoolEntries-1:0] starve_urgent,
    input logic  [PoolEntries-1:0] wait_urgent,
    input logic  [PoolEntries-1:0] eligible
);

  logic [PoolEntries-1:0] could_go;
  logic [PoolEntries-1:0] starving;
  logic [   NumBanks-1:0] bank_starving;
  logic [PoolEntries-1:0] hit_held;

  // Find the banks with a starving entry that could be picked now
  always_comb begin
    bank_starving = '0;
    for (int entry = 0; entry < PoolEntries; entry++) begin
      could_go[entry] = entry_valid[entry] && !blocked[entry] && !pinned[entry] &&
          (entry_bank_ready[entry] || entry_forwarded[entry]) && (!entry_write[entry] ||
          (data_complete[entry] && !merge_pending[entry]));
      starving[entry] = starve_urgent[entry] && !entry_forwarded[entry];
      if (starving[entry] && could_go[entry]) bank_starving[entry_bank[entry]] = 1'b1;
    end
    for (int entry = 0; entry < PoolEntries; entry++) begin
      hit_held[entry] = entry_row_hit[entry] && !entry_forwarded[entry] && !starving[entry] &&
          !wait_urgent[entry] && !qos_urgent[entry] && bank_starving[entry_bank[entry]];
    end
  end

  // Assertions
  starving_blocks_hits :
  assert property (@(posedge clk) disable iff (!rst_n) (eligible & hit_held) == '0)
  else $error("row hits eligible beside a starving entry: %h", $sampled(eligible & hit_held));

  starving_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (starving & could_go & ~eligible) == '0)
  else $error("starving entries not eligible: %h", $sampled(starving & could_go & ~eligible));

endmodule

bind lmf_sched_qualify lmf_sched_qualify_check u_qualify_check (.*);
