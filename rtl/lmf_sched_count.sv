// Scheduler starvation and wait counters

module lmf_sched_count
  import lmf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ 7:0] starve_threshold,
    input logic [11:0] wait_limit,

    input logic  [PoolEntries-1:0]                  entry_valid,
    input bank_t [PoolEntries-1:0]                  entry_bank,
    input logic  [PoolEntries-1:0]                  entry_forwarded,
    input logic  [PoolEntries-1:0][PoolEntries-1:0] older,

    // Qualify result and the select winner of this cycle
    input logic [PoolEntries-1:0] eligible,
    input logic [PoolEntries-1:0] winner,

    // Last cycle's pick of a bank
    input logic   bank_picked,
    input entry_t bank_pick_entry,
    input bank_t  bank_pick_bank,

    output logic [PoolEntries-1:0] starve_urgent,
    output logic [PoolEntries-1:0] wait_urgent
);

  localparam int unsigned StarveWidth = 8;
  localparam int unsigned WaitWidth = 12;

  logic [PoolEntries-1:0][StarveWidth-1:0] starve_count;
  logic [PoolEntries-1:0][  WaitWidth-1:0] wait_count;
  logic [PoolEntries-1:0]                  bypassed;

  // Find the entries that the last pick passed over in its bank
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      bypassed[entry] = bank_picked && entry_valid[entry] && !entry_forwarded[entry] &&
          entry_bank[entry] == bank_pick_bank && older[bank_pick_entry][entry];
    end
  end

  // Count, clearing at the pick edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_count <= '0;
      wait_count   <= '0;
    end else begin
      for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
        if (winner[entry]) begin
          starve_count[entry] <= '0;
          wait_count[entry]   <= '0;
        end else begin
          if (bypassed[entry] && starve_count[entry] != '1) begin
            starve_count[entry] <= starve_count[entry] + 1'b1;
          end
          if (eligible[entry] && wait_count[entry] != '1) begin
            wait_count[entry] <= wait_count[entry] + 1'b1;
          end
        end
      end
    end
  end

  // Compare with the limits
  always_comb begin
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      starve_urgent[entry] = starve_count[entry] >= starve_threshold;
      wait_urgent[entry]   = wait_count[entry] >= wait_limit;
    end
  end

endmodule
