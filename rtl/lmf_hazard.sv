// Line-address hazard CAM

module lmf_hazard
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter int unsigned Entries = PoolEntries,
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
    // Bank, tier and mode of the pick are not needed here.
    input pick_t pick,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [Entries-1:0] select_candidate,
    input logic [Entries-1:0] data_complete,
    input logic [Entries-1:0] complete_now,
    input logic [Entries-1:0] all_bytes,
    input logic [Entries-1:0] urgent,

    output logic [ Entries-1:0] blocked,
    output logic [ Entries-1:0] pinned,
    output logic [ Entries-1:0] merge_pending,
    output logic [EntryWidth:0] raw_blocked_reads
);

  localparam int unsigned KeyWidth = SourceWidth + 1 + AxiIdWidth;

  // At most Entries-1 forwarded reads can pin one write
  localparam int unsigned PinWidth = EntryWidth;

  typedef logic [PinWidth-1:0] pin_count_t;

  // Entry state
  logic       [ Entries-1:0]               valid;
  line_addr_t [ Entries-1:0]               line;
  logic       [ Entries-1:0]               write;
  logic       [ Entries-1:0]               nonmod;
  logic       [ Entries-1:0]               coherent;
  logic       [ Entries-1:0]               tail;
  logic       [ Entries-1:0]               has_pred;
  entry_t     [ Entries-1:0]               pred;
  logic       [ Entries-1:0]               pred_write;

  // Forwarding and merge state
  logic       [ Entries-1:0]               forwarded;
  entry_t     [ Entries-1:0]               forward_source;
  pin_count_t [ Entries-1:0]               pin_count;
  logic       [ Entries-1:0]               merge_wait;

  // Order-token state
  logic       [ Entries-1:0]               order_tail;
  logic       [ Entries-1:0]               order_has_pred;
  entry_t     [ Entries-1:0]               order_pred;
  logic       [ Entries-1:0][KeyWidth-1:0] order_key;

  // Lookup
  logic       [ Entries-1:0]               picked_now;
  logic       [ Entries-1:0]               unpinned_now;
  logic       [ Entries-1:0]               line_match;
  logic       [ Entries-1:0]               order_match;
  logic       [KeyWidth-1:0]               lookup_key;
  entry_t                                  line_pred;
  entry_t                                  order_pred_entry;
  logic                                    line_hit;
  logic                                    tail_write;
  logic                                    tail_coherent;
  logic                                    tail_nonmod;
  logic                                    tail_complete;
  logic                                    tail_all_bytes;
  logic                                    tail_pinned;
  logic                                    tail_merge_wait;
  logic                                    tail_urgent;
  logic                                    tail_candidate;
  logic                                    do_merge;
  logic                                    do_forward;
  logic                                    do_allocate;

  // Reads and writes of one ID are ordered separately
  assign lookup_key = {lookup.source, lookup.write, lookup.id};

  // Decode the registered pick and the pin it drops
  always_comb begin
    picked_now   = '0;
    unpinned_now = '0;
    if (pick.valid) begin
      picked_now[pick.entry] = 1'b1;
      if (pick.forwarded) unpinned_now[pick.source_entry] = 1'b1;
    end
  end

  // Match the line tail and the order tail, ignoring the entry that pick names
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      line_match[entry] = valid[entry] && tail[entry] && !picked_now[entry]
          && (line[entry] == lookup.line);
      order_match[entry] = valid[entry] && order_tail[entry] && !picked_now[entry]
          && (order_key[entry] == lookup_key);
    end
  end

  // Encode the one-hot matches and collect the tail's state
  always_comb begin
    line_pred = '0;
    order_pred_entry = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (line_match[entry]) line_pred = entry_t'(entry);
      if (order_match[entry]) order_pred_entry = entry_t'(entry);
    end
  end

  // Collect the tail's state. The write buffer applies the clear of the line in
  // alloc to data_complete and all_bytes, so a reused line never shows its old
  // occupant's data. A pin still counts in the cycle that pick names its read.
  always_comb begin
    line_hit = |line_match;
    tail_write = |(line_match & write);
    tail_nonmod = |(line_match & nonmod);
    tail_coherent = |(line_match & coherent);
    tail_complete = |(line_match & data_complete);
    tail_all_bytes = |(line_match & all_bytes);
    tail_pinned = |(line_match & pinned);
    tail_merge_wait = |(line_match & merge_wait);
    tail_urgent = |(line_match & urgent);
    tail_candidate = |(line_match & select_candidate);
  end

  // Merge into a complete write, or forward from one that covers the line.
  // Non-modifiable requests take part in neither. AXI does not allow them to
  // be merged, and a forwarded read that waited on the order token of the
  // write it pins would never be picked. A select candidate can be picked in
  // this cycle, after its line has been read, so it takes neither. An AXI
  // write never merges into a coherent write, which would then wait for the
  // AXI master's W data and could miss the coherent wait bound.
  always_comb begin
    do_merge = lookup.valid && lookup.write && !lookup.nonmod && line_hit && tail_write
        && !tail_nonmod && tail_complete && !tail_pinned && !tail_merge_wait && !tail_urgent
        && !tail_candidate && !(Cfg.coh_en && tail_coherent && lookup.source != SourceCoh);
    do_forward = Cfg.fwd_en && lookup.valid && !lookup.write && !lookup.nonmod && line_hit
        && tail_write && tail_complete && tail_all_bytes && !tail_merge_wait && !tail_urgent
        && !tail_candidate;
    do_allocate = lookup.valid && !do_merge;
  end

  always_comb begin
    lookup_result = '0;
    lookup_result.merge = do_merge;
    lookup_result.forward = do_forward;
    lookup_result.target = line_pred;
  end

  // Update chains, pins and order tokens at the edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      tail <= '0;
      has_pred <= '0;
      forwarded <= '0;
      order_tail <= '0;
      order_has_pred <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (picked_now[entry]) begin
          valid[entry] <= 1'b0;
          tail[entry] <= 1'b0;
          forwarded[entry] <= 1'b0;
          order_tail[entry] <= 1'b0;
        end
        if (has_pred[entry] && pick.valid && (pred[entry] == pick.entry)) begin
          has_pred[entry] <= 1'b0;
        end
        if (order_has_pred[entry] && pick.valid && (order_pred[entry] == pick.entry)) begin
          order_has_pred[entry] <= 1'b0;
        end
        if (do_allocate && !do_forward && line_match[entry]) tail[entry] <= 1'b0;
        if (do_allocate && lookup.nonmod && order_match[entry]) order_tail[entry] <= 1'b0;
      end
      if (do_allocate) begin
        valid[lookup.entry] <= 1'b1;
        tail[lookup.entry] <= !do_forward;
        has_pred[lookup.entry] <= line_hit && !do_forward;
        forwarded[lookup.entry] <= do_forward;
        order_tail[lookup.entry] <= lookup.nonmod;
        order_has_pred[lookup.entry] <= lookup.nonmod && (|order_match);
      end
    end
  end

  // Count pins per write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_count <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (do_forward && (line_pred == entry_t'(entry))) begin
          if (!unpinned_now[entry]) pin_count[entry] <= pin_count[entry] + 1'b1;
        end else if (unpinned_now[entry]) begin
          pin_count[entry] <= pin_count[entry] - 1'b1;
        end
      end
    end
  end

  // Hold a merge target until the merged line's last beat is written. A new
  // merge wins over a last beat of the same edge, so that a merge is never lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_wait <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (do_merge && (line_pred == entry_t'(entry))) begin
          merge_wait[entry] <= 1'b1;
        end else if (complete_now[entry]) begin
          merge_wait[entry] <= 1'b0;
        end
      end
    end
  end

  // Payload of a new entry
  always_ff @(posedge clk) begin
    if (do_allocate) begin
      line[lookup.entry] <= lookup.line;
      write[lookup.entry] <= lookup.write;
      nonmod[lookup.entry] <= lookup.nonmod;
      coherent[lookup.entry] <= lookup.source == SourceCoh;
      pred[lookup.entry] <= line_pred;
      pred_write[lookup.entry] <= tail_write;
      forward_source[lookup.entry] <= line_pred;
      order_pred[lookup.entry] <= order_pred_entry;
      order_key[lookup.entry] <= lookup_key;
    end
  end

  // Outputs
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      pinned[entry] = pin_count[entry] != '0;
    end
  end

  assign blocked = valid & (has_pred | order_has_pred);
  assign merge_pending = merge_wait;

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
  logic [Entries-1:0] tail_line_clash;
  logic [Entries-1:0] pinned_last;
  logic [Entries-1:0] unpinned_last;

  always_ff @(posedge clk) begin
    pinned_last   <= pinned;
    unpinned_last <= unpinned_now;
  end

  always_comb begin
    tail_line_clash = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      for (int other = 0; other < Entries; other++) begin
        if (other != entry && valid[entry] && tail[entry] && valid[other] && tail[other]
            && (line[other] == line[entry])) begin
          tail_line_clash[entry] = 1'b1;
        end
      end
    end
  end

  one_line_tail :
  assert property (@(posedge clk) disable iff (!rst_n) lookup.valid |-> $onehot0(line_match));

  one_tail_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) tail_line_clash == '0);

  one_order_tail :
  assert property (@(posedge clk) disable iff (!rst_n) lookup.valid |-> $onehot0(order_match));

  allocate_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) lookup.valid |-> !valid[lookup.entry]);

  merge_target_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_merge |-> pin_count[line_pred] == '0 && !merge_wait[line_pred] && !urgent[line_pred]);

  axi_merge_not_coherent :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_merge && lookup.source != SourceCoh |-> !coherent[line_pred])
  else $error("AXI write merged into coherent write %0d", line_pred);

  merge_never_forward :
  assert property (@(posedge clk) disable iff (!rst_n) !(do_merge && do_forward));

  pick_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pick.valid |-> valid[pick.entry]);

  pick_unblocked_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick.valid |-> !has_pred[pick.entry] && !order_has_pred[pick.entry]);

  pick_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick.valid && write[pick.entry] |-> pin_count[pick.entry] == '0 && !merge_wait[pick.entry]);

  pick_forward_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick.valid |-> pick.forwarded == forwarded[pick.entry]
      && (!pick.forwarded || pick.source_entry == forward_source[pick.entry]));

  // The select stage must not pick a merge or forward target in the lookup cycle
  target_not_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_merge || do_forward |=> !(pick.valid && pick.entry == $past(
      line_pred
  )));

  // A write allocated at the last edge has no data yet, whatever its line held before
  logic   last_write_new;
  entry_t last_write_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_new <= 1'b0;
    end else begin
      last_write_new <= do_allocate && lookup.write;
    end
  end

  always_ff @(posedge clk) begin
    last_write_entry <= lookup.entry;
  end

  reused_line_not_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      (do_merge || do_forward) && last_write_new |-> line_pred != last_write_entry);

  merge_apart_from_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) do_merge |-> !complete_now[line_pred]);

  for (genvar entry = 0; entry < Entries; entry++) begin : g_assert_entry
    pred_is_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[entry] && has_pred[entry] |-> valid[pred[entry]]);

    order_pred_is_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[entry] && order_has_pred[entry] |-> valid[order_pred[entry]]);

    forwarded_unchained :
    assert property (@(posedge clk) disable iff (!rst_n)
        forwarded[entry] |-> valid[entry] && !has_pred[entry] && !tail[entry]);

    forward_source_pinned :
    assert property (@(posedge clk) disable iff (!rst_n)
        forwarded[entry] |-> pin_count[forward_source[entry]] != '0);

    pins_drop_at_picks :
    assert property (@(posedge clk) disable iff (!rst_n)
        pinned_last[entry] && !pinned[entry] |-> unpinned_last[entry]);

    pins_on_writes :
    assert property (@(posedge clk) disable iff (!rst_n)
        pin_count[entry] != '0 |-> valid[entry] && write[entry] && !merge_wait[entry]);

    merge_on_writes :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_wait[entry] |-> valid[entry] && write[entry]);
  end
`endif

endmodule
