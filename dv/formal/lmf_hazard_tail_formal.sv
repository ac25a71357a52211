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

    // Select stage of the scheduler
    input logic                  select_request,
    input logic [IndexWidth-1:0] select_entry,
    input logic [   Entries-1:0] select_candidate,

    // Write data and urgency
    input logic [Entries-1:0] data_complete,
    input logic [Entries-1:0] complete_now,
    input logic [Entries-1:0] all_bytes,
    input logic [Entries-1:0] urgent
);

  logic                                      rst_n = 1'b0;
  lookup_t                                   lookup;
  lookup_result_t                            lookup_result;
  pick_t                                     pick;
  logic           [Entries-1:0]              blocked;
  logic           [Entries-1:0]              pinned;
  logic           [Entries-1:0]              merge_pending;
  logic           [Entries-1:0]              marked;

  logic           [Entries-1:0]              held;
  logic           [Entries-1:0]              held_write;
  logic           [Entries-1:0]              held_forwarded;
  logic           [Entries-1:0]              held_coherent;
  entry_t         [Entries-1:0]              held_source;
  logic           [Entries-1:0]              picked_now;
  logic                                      select_allowed;
  logic                                      select_valid;
  logic                                      allocate;
  logic           [Entries-1:0][Entries-1:0] older;

  // Views of the CAM state
  logic           [Entries-1:0]              cam_valid;
  logic           [Entries-1:0]              cam_tail;
  logic           [Entries-1:0]              cam_forwarded;
  logic           [Entries-1:0][Entries-1:0] same_line;
  logic           [Entries-1:0][Entries-1:0] chained_older;
  logic           [Entries-1:0][Entries-1:0] reader_of;

  // Per-entry results
  logic           [Entries-1:0]              tail_single;
  logic           [Entries-1:0]              tail_present;
  logic           [Entries-1:0]              pred_sound;
  logic           [Entries-1:0]              source_sound;
  logic           [Entries-1:0]              head_sound;
  logic           [Entries-1:0]              tail_sound;
  logic           [Entries-1:0]              pins_sound;
  logic           [Entries-1:0]              record_sound;
  logic           [Entries-1:0]              age_sound;
  logic           [Entries-1:0]              line_sound;
  logic                                      pick_sound;

  // Hold reset for the first cycle
  always_ff @(posedge clk) rst_n <= 1'b1;

  lmf_hazard #(
      .Entries(Entries)
  ) u_hazard (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup           (lookup),
      .lookup_result    (lookup_result),
      .pick             (pick),
      .select_candidate (select_candidate),
      .data_complete    (data_complete),
      .complete_now     (complete_now),
      .all_bytes        (all_bytes),
      .urgent           (urgent),
      .blocked          (blocked),
      .pinned           (pinned),
      .merge_pending    (merge_pending),
      .marked           (marked),
      .raw_blocked_reads()
  );

  // Order the entries by allocation
  lmf_sched_age #(
      .Entries(Entries)
  ) u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(allocate),
      .alloc_entry(lookup_entry),
      .entry_valid(held),
      .older      (older)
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

  // Decode the registered pick
  always_comb begin
    picked_now = '0;
    if (pick.valid) picked_now[pick.entry] = 1'b1;
  end

  // Select as the scheduler may: a held, unblocked candidate that the pick does not
  // name, and a write only when no read is pinned to it and no merge is pending
  assign select_allowed = held[select_entry] && !picked_now[select_entry] &&
      select_candidate[select_entry] && !blocked[select_entry] &&
      (!held_write[select_entry] || (!pinned[select_entry] && !merge_pending[select_entry]));

  assign select_valid = select_request && select_allowed;

  // Register the pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick <= '0;
    end else begin
      pick              <= '0;
      pick.valid        <= select_valid;
      pick.entry        <= entry_t'(select_entry);
      pick.write        <= held_write[select_entry];
      pick.forwarded    <= held_forwarded[select_entry];
      pick.source_entry <= held_source[select_entry];
    end
  end

  // Track the entries that admission has handed out, freed by the registered pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (pick.valid) held[pick.entry] <= 1'b0;
      if (allocate) held[lookup_entry] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      held_write[lookup_entry]     <= lookup_write;
      held_forwarded[lookup_entry] <= lookup_result.forward;
      held_coherent[lookup_entry]  <= lookup_source == SourceCoh;
      held_source[lookup_entry]    <= lookup_result.target;
    end
  end

  // Relate the entries of the CAM
  always_comb begin
    cam_valid     = u_hazard.valid;
    cam_tail      = u_hazard.tail;
    cam_forwarded = u_hazard.forwarded;
    for (int entry = 0; entry < Entries; entry++) begin
      for (int other = 0; other < Entries; other++) begin
        same_line[entry][other] = cam_valid[other] && u_hazard.line[other] == u_hazard.line[entry];
        chained_older[entry][other] = same_line[entry][other] && !cam_forwarded[other] &&
            older[entry][other];
        reader_of[entry][other] = cam_valid[other] && cam_forwarded[other] &&
            u_hazard.forward_source[other] == entry_t'(entry);
      end
    end
  end

  // Judge each entry
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      entry_t pred;
      entry_t source;
      pred = u_hazard.pred[entry];
      source = u_hazard.forward_source[entry];
      tail_single[entry] = !(cam_valid[entry] && cam_tail[entry]) ||
          $countones(same_line[entry] & cam_tail) == 1;
      tail_present[entry] = !cam_valid[entry] || (same_line[entry] & cam_tail) != '0;
      pred_sound[entry]      = !(cam_valid[entry] && u_hazard.has_pred[entry]) ||
          (pred < entry_t'(Entries) && held[pred] && chained_older[entry][pred] &&
          (chained_older[entry] & ~older[pred] & ~(Entries'(1) << pred)) == '0);
      source_sound[entry]    = !cam_forwarded[entry] ||
          (cam_valid[entry] && !cam_tail[entry] && !u_hazard.has_pred[entry] &&
          source < entry_t'(Entries) && held[source] && older[entry][source] &&
          u_hazard.write[source] && !cam_forwarded[source] &&
          u_hazard.line[source] == u_hazard.line[entry]);
      head_sound[entry]      = !cam_valid[entry] || cam_forwarded[entry] ||
          u_hazard.has_pred[entry] || chained_older[entry] == '0;
      tail_sound[entry]      = !cam_tail[entry] || (!cam_forwarded[entry] && (same_line[entry] &
          ~cam_forwarded & ~older[entry] & ~(Entries'(1) << entry)) == '0);
      pins_sound[entry] = int'(u_hazard.pin_count[entry]) == $countones(reader_of[entry]);
      line_sound[entry] = !held[entry] || u_hazard.line[entry] < line_addr_t'(Lines);
      record_sound[entry]    = !held[entry] || (held_write[entry] == u_hazard.write[entry] &&
          held_forwarded[entry] == cam_forwarded[entry] &&
          (!held_forwarded[entry] || held_source[entry] == u_hazard.forward_source[entry]));
    end
  end

  // Check that the pick still names an entry it may take
  always_comb begin
    pick_sound = !pick.valid || (pick.entry < entry_t'(Entries) && held[pick.entry] &&
        !blocked[pick.entry] && pick.write == held_write[pick.entry] &&
        pick.forwarded == held_forwarded[pick.entry] &&
        pick.source_entry == held_source[pick.entry] &&
        (!pick.write || (!pinned[pick.entry] && !merge_pending[pick.entry])));
  end

  // Check that the age order is transitive over the held entries
  always_comb begin
    for (int first = 0; first < Entries; first++) begin
      age_sound[first] = !older[first][first];
      for (int second = 0; second < Entries; second++) begin
        if (held[first] && held[second] && older[first][second] &&
            (older[second] & held & ~older[first]) != '0) begin
          age_sound[first] = 1'b0;
        end
      end
    end
  end

  // Check one tail per line
  always_comb begin
    if (rst_n) begin
      one_tail_per_line : assert (tail_single == '1);
      line_has_tail : assert (tail_present == '1);
    end
  end

  // Strengthen the induction with the shape of the chains
  always_comb begin
    if (rst_n) begin
      valid_matches_held : assert (cam_valid == held && (cam_tail & ~cam_valid) == '0);
      lines_drawn : assert (line_sound == '1);
      pred_older_on_line : assert (pred_sound == '1);
      source_older_on_line : assert (source_sound == '1);
      head_oldest : assert (head_sound == '1);
      tail_youngest : assert (tail_sound == '1);
      pins_counted : assert (pins_sound == '1);
      records_match : assert (record_sound == '1);
      age_order : assert (age_sound == '1);
      pick_takeable : assert (pick_sound);
    end
  end

  // Check the coherent marks
  always_comb begin
    if (rst_n) begin
      marks_held : assert ((marked & ~held) == '0);
      coherent_marked : assert ((held & held_coherent & ~marked) == '0);
      marked_untouched :
      assert (!(lookup.valid && (lookup_result.merge || lookup_result.forward) &&
                marked[lookup_result.target]));
    end
  end

endmodule
