// Hazard CAM line-tail proof harness

module lmf_hazard_tail_formal
  import lmf_pkg::*;
#(
    parameter int unsigned Entries = 8,
    parameter int unsigned Lines = 3,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input logic clk,

    // Lookup from admission
    input logic                     lookup_request,
    input logic    [           1:0] lookup_line,
    input logic                     lookup_write,
    input logic                     lookup_nonmod,
    input source_t                  lookup_source,
    input logic    [AxiIdWidth-1:0] lookup_id,
    input logic    [IndexWidth-1:0] lookup_entry,

    // Pick from the scheduler
    input logic                  pick_request,
    input logic [IndexWidth-1:0] pick_entry,

    // Write data and urgency
    input logic [Entries-1:0] data_complete,
    input logic [Entries-1:0] complete_now,
    input logic [Entries-1:0] all_bytes,
    input logic [Entries-1:0] urgent
);

  logic                                      rst_n = 1'b0;
  lookup_t                                   lookup;
  lookup_result_t                            lookup_result;
  pick_t                                     pick_now;
  logic           [Entries-1:0]              blocked;
  logic           [Entries-1:0]              pinned;
  logic           [Entries-1:0]              merge_pending;

  logic           [Entries-1:0]              held;
  logic           [Entries-1:0]              held_write;
  logic           [Entries-1:0]              held_forwarded;
  entry_t         [Entries-1:0]              held_source;
  logic                                      pick_allowed;
  logic                                      allocate;

  int unsigned                               tail_count     [Entries];
  logic           [Entries-1:0][Entries-1:0] same_line;

  // Hold reset for the first cycle
  always_ff @(posedge clk) rst_n <= 1'b1;

  lmf_hazard #(
      .Entries(Entries)
  ) u_hazard (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup           (lookup),
      .lookup_result    (lookup_result),
      .pick_now         (pick_now),
      .data_complete    (data_complete),
      .complete_now     (complete_now),
      .all_bytes        (all_bytes),
      .urgent           (urgent),
      .blocked          (blocked),
      .pinned           (pinned),
      .merge_pending    (merge_pending),
      .raw_blocked_reads()
  );

  // Look up a free entry on one of a few lines, so that lines collide, with two IDs
  always_comb assume (lookup_line < 2'(Lines) && lookup_id[AxiIdWidth-1:1] == '0);

  always_comb begin
    lookup        = '0;
    lookup.valid  = lookup_request && !held[lookup_entry];
    lookup.line   = line_addr_t'(lookup_line);
    lookup.write  = lookup_write;
    lookup.source = lookup_source;
    lookup.id     = lookup_id;
    lookup.nonmod = lookup_nonmod;
    lookup.entry  = entry_t'(lookup_entry);
  end

  assign allocate = lookup.valid && !lookup_result.merge;

  // Pick as the scheduler may: a held, unblocked entry, and a write only when no read
  // is pinned to it and its merged data is complete
  assign pick_allowed = held[pick_entry] && !blocked[pick_entry] &&
      (!held_write[pick_entry] || (!pinned[pick_entry] &&
      (!merge_pending[pick_entry] || complete_now[pick_entry])));

  always_comb begin
    pick_now              = '0;
    pick_now.valid        = pick_request && pick_allowed;
    pick_now.entry        = entry_t'(pick_entry);
    pick_now.write        = held_write[pick_entry];
    pick_now.forwarded    = held_forwarded[pick_entry];
    pick_now.source_entry = held_source[pick_entry];
  end

  // Track the entries that admission has handed out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (pick_now.valid) held[pick_entry] <= 1'b0;
      if (allocate) held[lookup_entry] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      held_write[lookup_entry]     <= lookup_write;
      held_forwarded[lookup_entry] <= lookup_result.forward;
      held_source[lookup_entry]    <= lookup_result.target;
    end
  end

  // Compare the lines of the valid entries
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    for (genvar other = 0; other < Entries; other++) begin : g_other
      assign same_line[entry][other] = u_hazard.valid[other] &&
          u_hazard.line[other] == u_hazard.line[entry];
    end
    assign tail_count[entry] = $countones(same_line[entry] & u_hazard.tail);
  end

  // Check one tail per line
  for (genvar entry = 0; entry < Entries; entry++) begin : g_assert
    one_tail_per_line :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(u_hazard.valid[entry] && u_hazard.tail[entry]) ||
      tail_count[entry] == 1);

    line_has_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_hazard.valid[entry] || tail_count[entry] != 0);
  end

  valid_matches_held :
  assert property (@(posedge clk) disable iff (!rst_n) u_hazard.valid == held);

endmodule
