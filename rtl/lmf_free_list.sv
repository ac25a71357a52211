// Free list

module lmf_free_list #(
    parameter int unsigned Entries = 64,
    parameter int unsigned Frees = 1,
    localparam int unsigned ItemWidth = $clog2(Entries)
) (
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation of the lowest free item
    input  logic                 alloc_valid,
    output logic [ItemWidth-1:0] alloc_item,
    output logic                 available,

    // Frees by index
    input logic [Frees-1:0]                free_valid,
    input logic [Frees-1:0][ItemWidth-1:0] free_item,

    output logic [Entries-1:0] free_map
);

  logic [Entries-1:0] freed;

  // Find the lowest free item
  always_comb begin
    alloc_item = '0;
    for (int item = Entries - 1; item >= 0; item--) begin
      if (free_map[item]) alloc_item = ItemWidth'(item);
    end
  end

  assign available = |free_map;

  // Decode the frees
  always_comb begin
    freed = '0;
    for (int item = 0; item < Entries; item++) begin
      for (int slot = 0; slot < Frees; slot++) begin
        if (free_valid[slot] && free_item[slot] == ItemWidth'(item)) freed[item] = 1'b1;
      end
    end
  end

  // Update the map, allocation first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map <= '1;
    end else begin
      for (int item = 0; item < Entries; item++) begin
        if (alloc_valid && alloc_item == ItemWidth'(item)) begin
          free_map[item] <= 1'b0;
        end else if (freed[item]) begin
          free_map[item] <= 1'b1;
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  alloc_was_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> available)
  else $error("allocation with no free item");

  for (genvar slot = 0; slot < Frees; slot++) begin : g_free_assert
    free_was_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_valid[slot] |-> !free_map[free_item[slot]])
    else $error("free of item %0d, which is already free", free_item[slot]);

    for (genvar other = slot + 1; other < Frees; other++) begin : g_distinct
      free_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[slot] && free_valid[other] |-> free_item[slot] != free_item[other])
      else $error("item %0d freed twice in one cycle", free_item[slot]);
    end
  end
`endif

endmodule
