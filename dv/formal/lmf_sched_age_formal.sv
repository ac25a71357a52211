// Age matrix proof harness

module lmf_sched_age_formal #(
    parameter int unsigned Entries = 8,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input logic                  clk,
    input logic                  alloc_request,
    input logic [IndexWidth-1:0] alloc_entry,
    input logic [   Entries-1:0] free_request
);

  logic                               rst_n = 1'b0;
  logic                               alloc_valid;
  logic [   Entries-1:0]              entry_valid;
  logic [   Entries-1:0]              free_valid;
  logic [   Entries-1:0][Entries-1:0] older;
  logic                               allocated;
  logic [IndexWidth-1:0]              allocated_entry;

  // Hold reset for the first cycle
  always_ff @(posedge clk) rst_n <= 1'b1;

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

  // Allocate free entries only, and free any set of valid ones
  assign alloc_valid = alloc_request && !entry_valid[alloc_entry];
  assign free_valid  = free_request & entry_valid;

  // Keep the valid bits as the scheduler does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid     <= '0;
      allocated       <= 1'b0;
      allocated_entry <= '0;
    end else begin
      entry_valid     <= (entry_valid & ~free_valid) | (Entries'(alloc_valid) << alloc_entry);
      allocated       <= alloc_valid;
      allocated_entry <= alloc_entry;
    end
  end

  logic [Entries-1:0]                           self_older;
  logic [Entries-1:0][Entries-1:0]              pair_broken;
  logic [Entries-1:0][Entries-1:0][Entries-1:0] chain_broken;

  // Find the pairs and chains that break the order
  for (genvar first = 0; first < Entries; first++) begin : g_first
    assign self_older[first] = older[first][first];
    for (genvar second = 0; second < Entries; second++) begin : g_second
      if (first == second) begin : g_same
        assign pair_broken[first][second] = 1'b0;
      end else begin : g_pair
        assign pair_broken[first][second] = entry_valid[first] && entry_valid[second] &&
            older[first][second] == older[second][first];
      end
      for (genvar third = 0; third < Entries; third++) begin : g_third
        assign chain_broken[first][second][third] = entry_valid[first] && entry_valid[second] &&
            entry_valid[third] && older[first][second] && older[second][third] &&
            !older[first][third];
      end
    end
  end

  // Check the order over the valid entries
  age_irreflexive :
  assert property (@(posedge clk) disable iff (!rst_n) self_older == '0);

  age_antisymmetric :
  assert property (@(posedge clk) disable iff (!rst_n) pair_broken == '0);

  age_transitive :
  assert property (@(posedge clk) disable iff (!rst_n) chain_broken == '0);

  age_newest_youngest :
  assert property (@(posedge clk) disable iff (!rst_n)
    !allocated || (entry_valid & ~older[allocated_entry]) ==
        (Entries'(1) << allocated_entry));

endmodule
