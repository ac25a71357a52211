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
    output logic [ Entries-1:0] marked,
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
  logic       [ Entries-1:0]               line_equal;
  logic       [ Entries-1:0]               line_match;
  logic       [ Entries-1:0]               order_match;
  logic       [KeyWidth-1:0]               lookup_key;
  entry_t                                  line_pred;
  entry_t                                  order_pred_entry;
  logic                                    line_hit;
  logic                                    tail_write;
  logic                                    tail_marked;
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

  // Match the line and the order tail, ignoring the entry that pick names
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      line_equal[entry] = valid[entry] && !picked_now[entry] && (line[entry] == lookup.line);
      line_match[entry] = line_equal[entry] && tail[entry];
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
    tail_marked = |(line_match & marked);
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
  // this cycle, after its line has been read, so it takes neither. A marked
  // write takes neither, because a stream of merges or pins timed at its ready
  // points could hold a coherent request past its wait bound.
  always_comb begin
    do_merge = lookup.valid && lookup.write && !lookup.nonmod && line_hit && tail_write
        && !tail_nonmod && tail_complete && !tail_pinned && !tail_merge_wait && !tail_urgent
        && !tail_candidate && !tail_marked;
    do_forward = Cfg.fwd_en && lookup.valid && !lookup.write && !lookup.nonmod && line_hit
        && tail_write && tail_complete && tail_all_bytes && !tail_merge_wait && !tail_urgent
        && !tail_candidate && !tail_marked;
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

  // Hold a merge target until the merged line is written at the next edge. A
  // new merge wins over a write of the same edge, so that a merge is never lost.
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

  // Mark the entries that a coherent request waits for
  // A coherent lookup marks its line and its own entry. Each edge then marks
  // the line and order predecessors of the marked entries, so the mark walks
  // one link per cycle. The pick clears a mark, and a new entry starts clear.
  if (Cfg.coh_en) begin : g_marks
    logic                            coh_lookup;
    logic [Entries-1:0][Entries-1:0] waited_on;
    logic [Entries-1:0]              spread;

    assign coh_lookup = lookup.valid && lookup.source == SourceCoh;

    // Find the entries that a marked entry waits on
    always_comb begin
      for (int target = 0; target < Entries; target++) begin
        for (int waiter = 0; waiter < Entries; waiter++) begin
          waited_on[target][waiter] = marked[waiter] &&
              ((has_pred[waiter] && pred[waiter] == entry_t'(target)) ||
               (order_has_pred[waiter] && order_pred[waiter] == entry_t'(target)));
        end
        spread[target] = valid[target] && (|waited_on[target]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        marked <= '0;
      end else begin
        for (int entry = 0; entry < Entries; entry++) begin
          if (picked_now[entry]) begin
            marked[entry] <= 1'b0;
          end else if ((coh_lookup && line_equal[entry]) || spread[entry]) begin
            marked[entry] <= 1'b1;
          end
        end
        if (do_allocate) marked[lookup.entry] <= coh_lookup;
      end
    end
  end else begin : g_no_marks
    assign marked = '0;
  end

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

  merge_not_marked :
  assert property (@(posedge clk) disable iff (!rst_n) do_merge |-> !marked[line_pred])
  else $error("write merged into marked write %0d", $sampled(line_pred));

  forward_not_marked :
  assert property (@(posedge clk) disable iff (!rst_n) do_forward |-> !marked[line_pred])
  else $error("read forwarded from marked write %0d", $sampled(line_pred));

  marks_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (marked & ~valid) == '0)
  else $error("marks %h on invalid entries", $sampled(marked & ~valid));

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

    // The merged line is written at the edge after the merge's lookup
    merge_written_next :
    assert property (@(posedge clk) disable iff (!rst_n) merge_wait[entry] |-> complete_now[entry])
    else $error("merge target %0d not written in the cycle after the merge", entry);

    merge_one_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) merge_wait[entry] |=> !merge_wait[entry])
    else $error("merge target %0d masked for more than one cycle", entry);
  end

  if (Cfg.coh_en) begin : g_assert_marks
    logic [Entries-1:0] coherent_entry;

    always_ff @(posedge clk) begin
      if (do_allocate) coherent_entry[lookup.entry] <= lookup.source == SourceCoh;
    end

    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      coherent_marked :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid[entry] && coherent_entry[entry] |-> marked[entry])
      else $error("coherent entry %0d unmarked", entry);

      new_entry_unmarked :
      assert property (@(posedge clk) disable iff (!rst_n)
          do_allocate && lookup.entry == entry_t'(entry) && lookup.source != SourceCoh
          |=> !marked[entry]);

      line_marked :
      assert property (@(posedge clk) disable iff (!rst_n)
          g_marks.coh_lookup && line_equal[entry] |=> marked[entry]);

      pred_marked :
      assert property (@(posedge clk) disable iff (!rst_n)
          marked[entry] && has_pred[entry] && !picked_now[pred[entry]] |=> marked[$past(
          pred[entry]
      )])
      else $error("line predecessor of marked entry %0d left unmarked", entry);

      order_pred_marked :
      assert property (@(posedge clk) disable iff (!rst_n)
          marked[entry] && order_has_pred[entry] && !picked_now[order_pred[entry]]
          |=> marked[$past(
          order_pred[entry]
      )])
      else $error("order predecessor of marked entry %0d left unmarked", entry);

      mark_held_to_pick :
      assert property (@(posedge clk) disable iff (!rst_n)
          marked[entry] && !picked_now[entry] |=> marked[entry]);

      mark_cleared_at_pick :
      assert property (@(posedge clk) disable iff (!rst_n) picked_now[entry] |=> !marked[entry]);
    end
  end
`endif

endmodule
