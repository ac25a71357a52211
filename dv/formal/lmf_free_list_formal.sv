// Free list proof harness

module lmf_free_list_formal #(
    parameter int unsigned Entries = 8,
    parameter int unsigned Frees = 2,
    localparam int unsigned ItemWidth = $clog2(Entries)
) (
    input logic                            clk,
    input logic                            alloc_request,
    input logic [Frees-1:0]                free_valid,
    input logic [Frees-1:0][ItemWidth-1:0] free_item
);

  logic                        rst_n = 1'b0;
  logic        [  Entries-1:0] held;
  logic        [  Entries-1:0] released;
  logic                        alloc_valid;
  logic        [ItemWidth-1:0] alloc_item;
  logic                        available;
  logic        [  Entries-1:0] free_map;
  int unsigned                 item_total;
  logic                        alloc_is_lowest;

  // Hold reset for the first cycle
  always_ff @(posedge clk) rst_n <= 1'b1;

  lmf_free_list #(
      .Entries(Entries),
      .Frees  (Frees)
  ) u_free_list (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_item (alloc_item),
      .available  (available),
      .free_valid (free_valid),
      .free_item  (free_item),
      .free_map   (free_map)
  );

  // Allocate only when the list offers an item, as the admission stage does
  assign alloc_valid = alloc_request && available;

  // Free only items that an owner holds, each once
  for (genvar slot = 0; slot < Frees; slot++) begin : g_free_rules
    always_comb assume (!free_valid[slot] || held[free_item[slot]]);
    for (genvar other = slot + 1; other < Frees; other++) begin : g_distinct
      always_comb
        assume (!(free_valid[slot] && free_valid[other]) || free_item[slot] != free_item[other]);
    end
  end

  // Track the owners
  always_comb begin
    released = '0;
    for (int slot = 0; slot < Frees; slot++) begin
      if (free_valid[slot]) released[free_item[slot]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int item = 0; item < Entries; item++) begin
        if (alloc_valid && alloc_item == ItemWidth'(item)) begin
          held[item] <= 1'b1;
        end else if (released[item]) begin
          held[item] <= 1'b0;
        end
      end
    end
  end

  // Count the items and find the lowest free one in the owners' view
  always_comb begin
    item_total = $countones(free_map) + $countones(held);
    alloc_is_lowest = !held[alloc_item];
    for (int lower = 0; lower < Entries; lower++) begin
      if (lower < int'(alloc_item) && !held[lower]) alloc_is_lowest = 1'b0;
    end
  end

  // Check the list against the owners
  free_map_matches :
  assert property (@(posedge clk) disable iff (!rst_n) free_map == ~held);

  no_item_lost :
  assert property (@(posedge clk) disable iff (!rst_n) item_total == Entries && (free_map & held) == '0);

  alloc_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_valid || !held[alloc_item]);

  alloc_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) !available || alloc_is_lowest);

  available_matches :
  assert property (@(posedge clk) disable iff (!rst_n) available == (held != '1));

endmodule
