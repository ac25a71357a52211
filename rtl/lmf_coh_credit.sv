// Coherent credits of one subchannel

module lmf_coh_credit
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    localparam int unsigned Credits = int'(Cfg.coh_credits),
    localparam int unsigned CountWidth = $clog2(Credits + 1)
) (
    input logic clk,
    // The assertions use the reset as their disable term.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic open,
    input logic quiesce,

    // Home node, one cycle after the port
    input  logic request,
    input  logic credit_return,
    input  logic grant_seen,
    output logic accept,
    output logic protocol_error,

    // Grant pulse to the home node
    output logic grant,

    // Coherent write allocation
    input logic                     write_alloc,
    input logic   [CohTagWidth-1:0] write_alloc_tag,
    input entry_t                   write_alloc_entry,
    input logic                     write_alloc_merged,

    // Registered pick of an entry that holds a coherent write
    input logic   write_picked,
    input entry_t write_picked_entry,

    // WriteAck sent
    input logic                     ack_sent,
    input logic   [CohTagWidth-1:0] ack_sent_tag,
    input entry_t                   ack_sent_entry,
    input logic                     ack_sent_merged,

    // Reads and answers beyond capacity
    input logic released,

    // Status
    output logic all_held,
    output logic outstanding
);

  localparam int unsigned TagCount = 2 ** CohTagWidth;

  typedef logic [CohTagWidth-1:0] tag_t;

  logic   [ CountWidth-1:0] held;
  logic   [ CountWidth-1:0] home;
  logic   [ CountWidth-1:0] in_use;
  logic                     home_left;
  logic                     return_taken;
  logic                     grant_now;

  tag_t   [PoolEntries-1:0] entry_tag;
  logic                     pick_event;
  entry_t                   pick_entry;
  tag_t                     pick_tag;
  logic                     ack_event;
  tag_t                     ack_tag;
  entry_t                   ack_entry;
  logic                     ack_merged;
  logic   [   TagCount-1:0] tag_picked;
  logic   [PoolEntries-1:0] entry_acked;
  logic                     same_write;
  logic                     pick_done;
  logic                     ack_done;
  logic   [            2:0] release_total;

  // Check the home node's credit for a request, then for a return
  assign accept = request && (home != '0);
  assign home_left = (home - CountWidth'(accept)) != '0;
  assign return_taken = credit_return && home_left;
  assign protocol_error = (request && !accept) || (credit_return && !home_left);

  // Grant one held credit per cycle while open and not quiesced
  assign grant_now = open && !quiesce && (held != '0);

  // Keep the tag of each entry that holds a coherent write
  always_ff @(posedge clk) begin
    if (write_alloc && !write_alloc_merged) begin
      entry_tag[write_alloc_entry] <= write_alloc_tag;
    end
  end

  // Register the pick and the WriteAck with their tag and entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_event <= 1'b0;
      ack_event  <= 1'b0;
    end else begin
      pick_event <= write_picked;
      ack_event  <= ack_sent;
    end
  end

  always_ff @(posedge clk) begin
    pick_entry <= write_picked_entry;
    pick_tag   <= entry_tag[write_picked_entry];
    ack_tag    <= ack_sent_tag;
    ack_entry  <= ack_sent_entry;
    ack_merged <= ack_sent_merged;
  end

  // A write's credit is due at the later of its pick and its WriteAck. The
  // first of the two is marked on the resource still held after it: a pick
  // marks the tag, which the home node keeps until the WriteAck, and a WriteAck
  // marks the entry, which stays taken until the pick. Neither key alone is
  // enough, because the home node may reuse a tag once it has its WriteAck and
  // the pool may reuse an entry once it is picked. A pick and a WriteAck in one
  // cycle are one write only when both entry and tag match. A merged write
  // gave its entry up at allocation, so its WriteAck is last.
  assign same_write = pick_event && ack_event && !ack_merged && (pick_entry == ack_entry) &&
      (pick_tag == ack_tag);
  assign pick_done = pick_event && (entry_acked[pick_entry] || same_write);
  assign ack_done = ack_event && !same_write && (ack_merged || tag_picked[ack_tag]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_picked  <= '0;
      entry_acked <= '0;
    end else begin
      if (pick_event && !same_write) begin
        if (entry_acked[pick_entry]) begin
          entry_acked[pick_entry] <= 1'b0;
        end else begin
          tag_picked[pick_tag] <= 1'b1;
        end
      end
      if (ack_event && !ack_merged && !same_write) begin
        if (tag_picked[ack_tag]) begin
          tag_picked[ack_tag] <= 1'b0;
        end else begin
          entry_acked[ack_entry] <= 1'b1;
        end
      end
    end
  end

  // Count the credits due this cycle
  assign release_total = 3'(released) + 3'(pick_done) + 3'(ack_done);

  // Move the counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held   <= CountWidth'(Credits);
      home   <= '0;
      in_use <= '0;
      grant  <= 1'b0;
    end else begin
      held <= held - CountWidth'(grant_now) + CountWidth'(release_total) +
          CountWidth'(return_taken);
      home <= home + CountWidth'(grant_seen) - CountWidth'(accept) - CountWidth'(return_taken);
      in_use <= in_use + CountWidth'(accept) - CountWidth'(release_total);
      grant <= grant_now;
    end
  end

  assign all_held    = held == CountWidth'(Credits);
  assign outstanding = in_use != '0;

  // Assertions
`ifndef SYNTHESIS
  int total;

  // Number every coherent write at allocation and mark its entry free, its
  // WriteAck and its credit by that number, apart from the tag and entry marks
  // above. The number wraps at SerialWindow, far beyond the writes allocated
  // while one write holds its credit.
  localparam int unsigned SerialWidth = 12;
  localparam int unsigned SerialWindow = 2 ** SerialWidth;

  typedef logic [SerialWidth-1:0] serial_t;

  serial_t                    serial;
  serial_t [ PoolEntries-1:0] entry_serial;
  serial_t [    TagCount-1:0] tag_serial;
  logic    [SerialWindow-1:0] freed;
  logic    [SerialWindow-1:0] acked;
  logic    [SerialWindow-1:0] credited;
  serial_t                    pick_serial;
  serial_t                    ack_serial;

  assign total = int'(held) + int'(home) + int'(in_use) + int'(grant) + int'(grant_seen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial   <= '0;
      freed    <= '0;
      acked    <= '0;
      credited <= '0;
    end else begin
      if (pick_done) begin
        credited[pick_serial] <= 1'b1;
      end
      if (ack_done) begin
        credited[ack_serial] <= 1'b1;
      end
      if (write_picked) begin
        freed[entry_serial[write_picked_entry]] <= 1'b1;
      end
      if (ack_sent) begin
        acked[tag_serial[ack_sent_tag]] <= 1'b1;
      end
      if (write_alloc) begin
        serial <= serial + 1'b1;
        tag_serial[write_alloc_tag] <= serial;
        freed[serial] <= write_alloc_merged;
        acked[serial] <= 1'b0;
        credited[serial] <= 1'b0;
        if (!write_alloc_merged) begin
          entry_serial[write_alloc_entry] <= serial;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    pick_serial <= entry_serial[write_picked_entry];
    ack_serial  <= tag_serial[ack_sent_tag];
  end

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) held <= CountWidth'(Credits))
  else $error("lmf_coh_credit: %0d credits held at the block", $sampled(held));

  a_home_range :
  assert property (@(posedge clk) disable iff (!rst_n) home <= CountWidth'(Credits))
  else $error("lmf_coh_credit: %0d credits at the home node", $sampled(home));

  a_in_use_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_use <= CountWidth'(Credits))
  else $error("lmf_coh_credit: %0d credits in use", $sampled(in_use));

  a_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) total == Credits)
  else $error("lmf_coh_credit: credits add up to %0d", $sampled(total));

  a_release_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) int'(release_total) <= int'(in_use))
  else $error("lmf_coh_credit: %0d credits released beyond those in use", $sampled(release_total));

  a_pick_release_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_done |-> freed[pick_serial] && acked[pick_serial])
  else $error("lmf_coh_credit: tag %0h released at its pick, not acked", $sampled(pick_tag));

  a_ack_release_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_done |-> freed[ack_serial] && acked[ack_serial])
  else $error("lmf_coh_credit: tag %0h released at its WriteAck, not freed", $sampled(ack_tag));

  // A pick and a WriteAck of one cycle that share only the entry belong to
  // two writes. The older one left the entry at its pick and waits for its
  // WriteAck, and the newer one is not yet acknowledged because WriteAcks keep
  // arrival order.
  a_entry_reused :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_event && ack_event && !ack_merged && pick_entry == ack_entry && pick_tag != ack_tag
      |-> tag_picked[ack_tag] && !entry_acked[pick_entry])
  else $error("lmf_coh_credit: entry %0d reused before its pick", $sampled(pick_entry));

  // A pick and a WriteAck of one cycle that share only the tag belong to an
  // older write, acknowledged before its pick, and a newer write that took
  // its tag. Only the older write's entry mark is checked, because the newer
  // write may already be picked and hold the tag mark.
  a_tag_reused :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_event && ack_event && !ack_merged && pick_tag == ack_tag && pick_entry != ack_entry
      |-> entry_acked[pick_entry])
  else $error("lmf_coh_credit: tag %0h reused before its WriteAck", $sampled(ack_tag));

  a_pick_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) pick_done |-> !credited[pick_serial])
  else $error("lmf_coh_credit: tag %0h released again at its pick", $sampled(pick_tag));

  a_ack_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_done |-> !credited[ack_serial] && !(pick_done && pick_serial == ack_serial))
  else $error("lmf_coh_credit: tag %0h released again at its WriteAck", $sampled(ack_tag));

  // The mark of the write before can still be clearing in the allocation cycle.
  a_alloc_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_alloc |->
      (!tag_picked[write_alloc_tag] || (ack_event && ack_tag == write_alloc_tag)) &&
      (write_alloc_merged || !entry_acked[write_alloc_entry] ||
       (pick_event && pick_entry == write_alloc_entry)))
  else $error("lmf_coh_credit: tag %0h allocated over a credit mark", $sampled(write_alloc_tag));
`endif

endmodule
