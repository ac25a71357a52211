// Line-address hazard CAM

module lmf_hazard
  import lmf_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Forwarding is not done in this version, so the build options are not read.
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type lookup_t = lmf_pkg::lookup_t,
    parameter type lookup_result_t = lmf_pkg::lookup_result_t,
    parameter type pick_t = lmf_pkg::pick_t
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  lookup_t        lookup,
    output lookup_result_t lookup_result,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the picked entry is read.
    input pick_t pick_now,
    /* verilator lint_on UNUSEDSIGNAL */

    /* verilator lint_off UNUSEDSIGNAL */
    // Line state for merging and forwarding, which this version does not do.
    input logic [PoolEntries-1:0] data_complete,
    input logic [PoolEntries-1:0] complete_now,
    input logic [PoolEntries-1:0] all_bytes,
    input logic [PoolEntries-1:0] urgent,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [PoolEntries-1:0] blocked,
    output logic [PoolEntries-1:0] pinned,
    output logic [PoolEntries-1:0] merge_pending,
    output logic [EntryWidth:0]    raw_blocked_reads
);

  localparam int unsigned KeyWidth = SourceWidth + AxiIdWidth;

  // Entry state
  logic       [PoolEntries-1:0]               valid;
  line_addr_t [PoolEntries-1:0]               line;
  logic       [PoolEntries-1:0]               write;
  logic       [PoolEntries-1:0]               tail;
  logic       [PoolEntries-1:0]               has_pred;
  entry_t     [PoolEntries-1:0]               pred;
  logic       [PoolEntries-1:0]               pred_write;

  // Order-token state
  logic       [PoolEntries-1:0]               order_tail;
  logic       [PoolEntries-1:0]               order_has_pred;
  entry_t     [PoolEntries-1:0]               order_pred;
  logic       [PoolEntries-1:0][KeyWidth-1:0] order_key;

  // Lookup
  logic       [PoolEntries-1:0]               picked_now;
  logic       [PoolEntries-1:0]               line_match;
  logic       [PoolEntries-1:0]               order_match;
  logic       [   KeyWidth-1:0]               lookup_key;
  entry_t                                     line_pred;
  entry_t                                     order_pred_entry;
  logic                                       line_pred_write;

  assign lookup_key = {lookup.source, lookup.id};

  // Match the line tail and the order tail, ignoring the entry picked now
  always_comb begin
    picked_now = '0;
    if (pick_now.valid) picked_now[pick_now.entry] = 1'b1;
    for (int entry = 0; entry < PoolEntries; entry++) begin
      line_match[entry] = valid[entry] && tail[entry] && !picked_now[entry]
          && (line[entry] == lookup.line);
      order_match[entry] = valid[entry] && order_tail[entry] && !picked_now[entry]
          && (order_key[entry] == lookup_key);
    end
  end

  // Encode the one-hot matches
  always_comb begin
    line_pred = '0;
    order_pred_entry = '0;
    line_pred_write = 1'b0;
    for (int entry = 0; entry < PoolEntries; entry++) begin
      if (line_match[entry]) begin
        line_pred = entry_t'(entry);
        line_pred_write = write[entry];
      end
      if (order_match[entry]) order_pred_entry = entry_t'(entry);
    end
  end

  // Every request joins its line's chain; merging and forwarding are not done
  assign lookup_result = '0;

  // Update chains at the edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      tail <= '0;
      has_pred <= '0;
      order_tail <= '0;
      order_has_pred <= '0;
    end else begin
      for (int entry = 0; entry < PoolEntries; entry++) begin
        if (picked_now[entry]) begin
          valid[entry] <= 1'b0;
          tail[entry] <= 1'b0;
          order_tail[entry] <= 1'b0;
        end
        if (has_pred[entry] && pick_now.valid && (pred[entry] == pick_now.entry)) begin
          has_pred[entry] <= 1'b0;
        end
        if (order_has_pred[entry] && pick_now.valid && (order_pred[entry] == pick_now.entry)) begin
          order_has_pred[entry] <= 1'b0;
        end
        if (lookup.valid && line_match[entry]) tail[entry] <= 1'b0;
        if (lookup.valid && lookup.nonmod && order_match[entry]) order_tail[entry] <= 1'b0;
      end
      if (lookup.valid) begin
        valid[lookup.entry] <= 1'b1;
        tail[lookup.entry] <= 1'b1;
        has_pred[lookup.entry] <= |line_match;
        order_tail[lookup.entry] <= lookup.nonmod;
        order_has_pred[lookup.entry] <= lookup.nonmod && (|order_match);
      end
    end
  end

  // Payload of a new entry
  always_ff @(posedge clk) begin
    if (lookup.valid) begin
      line[lookup.entry] <= lookup.line;
      write[lookup.entry] <= lookup.write;
      pred[lookup.entry] <= line_pred;
      pred_write[lookup.entry] <= line_pred_write;
      order_pred[lookup.entry] <= order_pred_entry;
      order_key[lookup.entry] <= lookup_key;
    end
  end

  // Outputs
  assign blocked = valid & (has_pred | order_has_pred);
  assign pinned = '0;
  assign merge_pending = '0;

  // Count reads waiting on a pending write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_blocked_reads <= '0;
    end else begin
      raw_blocked_reads <=
          ($bits(raw_blocked_reads))'($countones(valid & ~write & has_pred & pred_write));
    end
  end

`ifndef SYNTHESIS
  // Assertions
  one_line_tail :
  assert property (@(posedge clk) disable iff (!rst_n) lookup.valid |-> $onehot0(line_match));

  one_order_tail :
  assert property (@(posedge clk) disable iff (!rst_n) lookup.valid |-> $onehot0(order_match));

  allocate_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) lookup.valid |-> !valid[lookup.entry]);

  pick_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pick_now.valid |-> valid[pick_now.entry]);

  pick_unblocked_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_now.valid |-> !has_pred[pick_now.entry] && !order_has_pred[pick_now.entry]);

  for (genvar entry = 0; entry < PoolEntries; entry++) begin : g_assert_entry
    pred_is_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[entry] && has_pred[entry] |-> valid[pred[entry]]);
  end
`endif

endmodule
