// Scheduler age matrix

module lmf_sched_age
  import lmf_pkg::*;
#(
    parameter int unsigned Entries = PoolEntries,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,

    input logic                  alloc_valid,
    input logic [IndexWidth-1:0] alloc_entry,

    input logic [Entries-1:0] entry_valid,

    output logic [Entries-1:0][Entries-1:0] older
);

  localparam int unsigned PairCount = Entries * (Entries - 1) / 2;

  function automatic int unsigned pair_index(int unsigned low, int unsigned high);
    return low * Entries - low * (low + 1) / 2 + high - low - 1;
  endfunction

  // One bit per pair, set when the higher index is the younger entry
  logic [PairCount-1:0] high_younger;

  // Make the new entry younger than every other entry
  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      for (int unsigned low = 0; low < Entries; low++) begin
        for (int unsigned high = low + 1; high < Entries; high++) begin
          if (IndexWidth'(high) == alloc_entry) begin
            high_younger[pair_index(low, high)] <= 1'b1;
          end else if (IndexWidth'(low) == alloc_entry) begin
            high_younger[pair_index(low, high)] <= 1'b0;
          end
        end
      end
    end
  end

  // Expand to the full matrix, older[e][j] set when j is older than e
  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      for (int unsigned other = 0; other < Entries; other++) begin
        if (other < entry) begin
          older[entry][other] = high_younger[pair_index(other, entry)];
        end else if (other > entry) begin
          older[entry][other] = !high_younger[pair_index(entry, other)];
        end else begin
          older[entry][other] = 1'b0;
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // A transitive tournament gives every valid entry a distinct count of older entries.
  function automatic logic strict_order(logic [Entries-1:0][Entries-1:0] matrix,
                                        logic [Entries-1:0] valid);
    logic [Entries-1:0] rank_seen;
    int unsigned valid_count;
    int unsigned rank;
    rank_seen   = '0;
    valid_count = $countones(valid);
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (valid[entry]) begin
        for (int unsigned other = 0; other < Entries; other++) begin
          if (valid[other] && other != entry && matrix[entry][other] == matrix[other][entry]) begin
            return 1'b0;
          end
        end
        rank = $countones(matrix[entry] & valid);
        if (matrix[entry][entry] || rank >= valid_count || rank_seen[rank]) begin
          return 1'b0;
        end
        rank_seen[rank] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  age_strict_order :
  assert property (@(posedge clk) disable iff (!rst_n) strict_order(older, entry_valid))
  else $error("age matrix is not a strict total order over the valid entries");

  // Copy the allocated entry for the check one cycle later. The copy needs no
  // reset because the check is disabled in reset.
  logic [IndexWidth-1:0] last_alloc_entry;
  always_ff @(posedge clk) last_alloc_entry <= alloc_entry;

  age_newest_youngest :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |=>
      (entry_valid & ~older[last_alloc_entry]) == (entry_valid & (Entries'(1) << last_alloc_entry)))
  else $error("entry %0d is not younger than every valid entry", $sampled(last_alloc_entry));
`endif

endmodule
