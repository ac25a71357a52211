// Scheduler starvation and wait counters

module lmf_sched_count
  import lmf_pkg::*;
#(
    parameter int unsigned Entries = PoolEntries,
    parameter int unsigned Banks = NumBanks,
    localparam int unsigned IndexWidth = $clog2(Entries),
    localparam int unsigned BankIndexBits = $clog2(Banks)
) (
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [ 7:0] starve_threshold,
    input logic [11:0] wait_limit,

    input logic [Entries-1:0]                    entry_valid,
    input logic [Entries-1:0][BankIndexBits-1:0] entry_bank,
    input logic [Entries-1:0]                    entry_forwarded,
    input logic [Entries-1:0][      Entries-1:0] older,

    // Qualify result, and the entries valid or being allocated this cycle
    input logic [Entries-1:0] eligible,
    input logic [Entries-1:0] now_valid,

    // Last cycle's pick of a bank
    input logic                     bank_picked,
    input logic [   IndexWidth-1:0] bank_pick_entry,
    input logic [BankIndexBits-1:0] bank_pick_bank,

    output logic [Entries-1:0] starve_urgent,
    output logic [Entries-1:0] wait_urgent
);

  localparam int unsigned StarveWidth = 8;
  localparam int unsigned WaitWidth = 12;

  logic [Entries-1:0][StarveWidth-1:0] starve_count;
  logic [Entries-1:0][  WaitWidth-1:0] wait_count;
  logic [Entries-1:0]                  bypassed;

  // Find the entries that the last pick passed over in its bank
  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      bypassed[entry] = bank_picked && entry_valid[entry] && !entry_forwarded[entry] &&
          entry_bank[entry] == bank_pick_bank && older[bank_pick_entry][entry];
    end
  end

  // Count, clearing while the entry is free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_count <= '0;
      wait_count   <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (!now_valid[entry]) begin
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
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      starve_urgent[entry] = starve_count[entry] >= starve_threshold;
      wait_urgent[entry]   = wait_count[entry] >= wait_limit;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Count the bypasses again in a wider counter, so that a lost increment or a
  // wrong clear shows as a mismatch in urgency.
  logic [Entries-1:0][StarveWidth:0] bypass_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_seen <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (!now_valid[entry]) begin
          bypass_seen[entry] <= '0;
        end else if (bypassed[entry] && !bypass_seen[entry][StarveWidth]) begin
          bypass_seen[entry] <= bypass_seen[entry] + 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_assert_entry
    starve_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      starve_urgent[entry] == (bypass_seen[entry] >= {1'b0, starve_threshold}))
    else $error("entry %0d has the wrong urgency after %0d bypasses", entry, bypass_seen[entry]);
  end
`endif

endmodule
