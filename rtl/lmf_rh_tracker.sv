// Aggressor row tracker

module lmf_rh_tracker
  import lmf_pkg::*;
#(
    parameter int unsigned Entries = 8
) (
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic enable,

    // Registered activation report
    input logic  act_valid,
    input bank_t act_bank,
    input row_t  act_row,

    // Accepted management report
    input logic      report_accept,
    input bank_set_t report_set,

    // Management request taken
    input logic                          take,
    input bank_set_t                     take_set,
    input logic      [NumBankGroups-1:0] take_row_valid,
    input row_t      [NumBankGroups-1:0] take_row,

    // Tracker state of each bank
    output logic [NumBanks-1:0]                      nameable,
    output logic [NumBanks-1:0][TrackCountWidth-1:0] highest_count,
    output logic [NumBanks-1:0][TrackCountWidth-1:0] lowest_count,
    output row_t [NumBanks-1:0]                      highest_row
);

  localparam int unsigned IndexWidth = $clog2(Entries);
  localparam int unsigned KeyWidth = TrackCountWidth + 1;
  localparam logic [TrackCountWidth-1:0] TrackMax = '1;
  localparam int unsigned MacroWidth = 64;

  typedef logic [TrackCountWidth-1:0] count_t;
  typedef logic [KeyWidth-1:0] key_t;

  typedef struct packed {
    logic   valid;
    row_t   row;
    count_t count;
  } track_entry_t;

  // The lowest count and its entry travel with the word, so an update needs
  // no search of the word it starts from.
  typedef struct packed {
    track_entry_t [Entries-1:0] entry;
    count_t                     lowest;
    logic [IndexWidth-1:0]      lowest_index;
  } track_word_t;

  localparam int unsigned WordBits = $bits(track_word_t);
  localparam int unsigned RamWidth = (WordBits + MacroWidth - 1) / MacroWidth * MacroWidth;

  // Per-bank state
  logic        [NumBanks-1:0] written;
  logic        [NumBanks-1:0] adjust_pending;
  logic        [NumBanks-1:0] named_valid;
  row_t        [NumBanks-1:0] named_row;
  logic        [NumBanks-1:0] highest_valid;

  // Pipeline: read, update, write
  logic                       update_valid;
  bank_t                      update_bank;
  row_t                       update_row;
  logic                       write_valid;
  bank_t                      write_bank;
  track_word_t                write_word;
  logic                       write_adjusted;
  logic                       written_valid;
  bank_t                      written_bank;
  track_word_t                written_word;

  logic        [RamWidth-1:0] ram_write_data;
  // The padding to whole macros is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [RamWidth-1:0] ram_read_data;
  /* verilator lint_on UNUSEDSIGNAL */
  track_word_t                ram_word;

  logic                       forward_write;
  logic                       forward_written;
  track_word_t                source;
  logic                       apply;
  track_word_t                update_word;

  logic                       top_valid;
  row_t                       top_row;
  count_t                     top_count;

  // Store one word per bank
  always_comb begin
    ram_write_data = '0;
    ram_write_data[WordBits-1:0] = write_word;
  end

  lmf_ram_1r1w #(
      .Depth(NumBanks),
      .Width(RamWidth)
  ) u_ram (
      .clk       (clk),
      .write     (write_valid),
      .write_addr(write_bank),
      .write_data(ram_write_data),
      .write_mask('1),
      .read      (act_valid),
      .read_addr (act_bank),
      .read_data (ram_read_data)
  );

  assign ram_word = track_word_t'(ram_read_data[WordBits-1:0]);

  // Advance the pipeline
  // Compare the banks one stage early, so the forwarding select comes from a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid    <= 1'b0;
      write_valid     <= 1'b0;
      written_valid   <= 1'b0;
      forward_write   <= 1'b0;
      forward_written <= 1'b0;
    end else begin
      update_valid    <= enable && act_valid;
      write_valid     <= enable && update_valid;
      written_valid   <= enable && write_valid;
      forward_write   <= enable && act_valid && update_valid && (update_bank == act_bank);
      forward_written <= enable && act_valid && write_valid && (write_bank == act_bank);
    end
  end

  always_ff @(posedge clk) begin
    update_bank    <= act_bank;
    update_row     <= act_row;
    write_bank     <= update_bank;
    write_word     <= update_word;
    write_adjusted <= apply;
    written_bank   <= write_bank;
    written_word   <= write_word;
  end

  // Take the newest copy of the word
  // The RAM does not return a word written at the edge of its read, so the word
  // written then is kept one more cycle and forwarded.

  always_comb begin
    if (forward_write) source = write_word;
    else if (forward_written) source = written_word;
    else if (written[update_bank]) source = ram_word;
    else source = '0;
  end

  assign apply = adjust_pending[update_bank];

  // Update the word with one activation
  // Counts are compared as keys: the count before the adjustment, with the
  // named entry at the old lowest count. The order is the same as after the
  // adjustment, so the subtraction runs beside the search for the new lowest.
  always_comb begin
    count_t                  lowest;
    count_t                  adjust;
    logic   [   Entries-1:0] named_hit;
    logic   [   Entries-1:0] row_hit;
    logic   [   Entries-1:0] changed;
    logic   [   Entries-1:0] is_lowest;
    key_t   [   Entries-1:0] key;
    key_t   [   Entries-1:0] new_key;
    logic   [IndexWidth-1:0] replace_index;
    logic                    any_hit;

    lowest = source.lowest;
    adjust = apply ? lowest : '0;
    replace_index = source.lowest_index;
    for (int entry = 0; entry < Entries; entry++) begin
      named_hit[entry] = apply && named_valid[update_bank] && source.entry[entry].valid &&
          (source.entry[entry].row == named_row[update_bank]);
      row_hit[entry] = source.entry[entry].valid && (source.entry[entry].row == update_row);
      if (!source.entry[entry].valid) key[entry] = '0;
      else if (named_hit[entry]) key[entry] = {1'b0, lowest};
      else key[entry] = {1'b0, source.entry[entry].count};
      if (named_hit[entry] && (IndexWidth'(entry) < source.lowest_index)) begin
        replace_index = IndexWidth'(entry);
      end
    end
    any_hit = |row_hit;

    // Count the hit, or replace the lowest entry
    for (int entry = 0; entry < Entries; entry++) begin
      key_t increment;
      changed[entry] = any_hit ? row_hit[entry] : (replace_index == IndexWidth'(entry));
      increment = key[entry] + key_t'(1);
      if (increment[KeyWidth-1] && (adjust == '0)) increment = {1'b0, TrackMax};
      new_key[entry] = changed[entry] ? increment : key[entry];
      update_word.entry[entry].valid = source.entry[entry].valid || changed[entry];
      update_word.entry[entry].row = (changed[entry] && !any_hit) ? update_row :
          source.entry[entry].row;
      update_word.entry[entry].count = TrackCountWidth'(new_key[entry] - {1'b0, adjust});
    end

    // Find the new lowest entry, lowest index on ties
    for (int entry = 0; entry < Entries; entry++) begin
      is_lowest[entry] = 1'b1;
      for (int other = 0; other < Entries; other++) begin
        if (other < entry && new_key[other] <= new_key[entry]) is_lowest[entry] = 1'b0;
        if (other > entry && new_key[other] < new_key[entry]) is_lowest[entry] = 1'b0;
      end
    end
    update_word.lowest = '0;
    update_word.lowest_index = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (is_lowest[entry]) begin
        update_word.lowest = update_word.lowest | update_word.entry[entry].count;
        update_word.lowest_index = update_word.lowest_index | IndexWidth'(entry);
      end
    end
  end

  // Find the highest valid entry of the word being written, lowest index on ties
  always_comb begin
    logic   [Entries-1:0] level_valid;
    row_t   [Entries-1:0] level_row;
    count_t [Entries-1:0] level_count;
    for (int entry = 0; entry < Entries; entry++) begin
      level_valid[entry] = write_word.entry[entry].valid;
      level_row[entry]   = write_word.entry[entry].row;
      level_count[entry] = write_word.entry[entry].count;
    end
    for (int width = Entries; width > 1; width = (width + 1) / 2) begin
      for (int pair = 0; pair < width / 2; pair++) begin
        logic take_right;
        take_right = level_valid[2*pair+1] &&
            (!level_valid[2*pair] || (level_count[2*pair+1] > level_count[2*pair]));
        level_valid[pair] = level_valid[2*pair] || level_valid[2*pair+1];
        level_row[pair] = take_right ? level_row[2*pair+1] : level_row[2*pair];
        level_count[pair] = take_right ? level_count[2*pair+1] : level_count[2*pair];
      end
      if (width % 2 == 1) begin
        level_valid[width/2] = level_valid[width-1];
        level_row[width/2]   = level_row[width-1];
        level_count[width/2] = level_count[width-1];
      end
    end
    top_valid = level_valid[0];
    top_row   = level_row[0];
    top_count = level_count[0];
  end

  // Keep each bank's highest entry and lowest count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written       <= '0;
      highest_valid <= '0;
    end else if (!enable) begin
      written <= '0;
    end else if (write_valid) begin
      written[write_bank]       <= 1'b1;
      highest_valid[write_bank] <= top_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      highest_row[write_bank]   <= top_row;
      highest_count[write_bank] <= top_count;
      lowest_count[write_bank]  <= write_word.lowest;
    end
  end

  // Note the adjustments and the rows named at each take
  // A report sets the adjustment of every bank of its set, and the bank's next
  // update applies it. A report that finds an adjustment still pending adds
  // nothing to it, so the named row stays that of the older take. A bank with
  // an adjustment pending names no row, so its later take leaves the row alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adjust_pending <= '0;
      named_valid    <= '0;
    end else if (!enable) begin
      adjust_pending <= '0;
      named_valid    <= '0;
    end else begin
      if (update_valid && apply) begin
        adjust_pending[update_bank] <= 1'b0;
        named_valid[update_bank]    <= 1'b0;
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        bank_set_t set;
        set = bank_set_of(bank_t'(bank));
        if (report_accept && (report_set == set)) adjust_pending[bank] <= 1'b1;
        if (take && (take_set == set) && !adjust_pending[bank]) begin
          named_valid[bank] <= take_row_valid[BankGroupWidth'(unsigned'(bank)>>BankWidth)];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (take && (take_set == bank_set_of(bank_t'(bank))) && !adjust_pending[bank]) begin
        named_row[bank] <= take_row[BankGroupWidth'(unsigned'(bank)>>BankWidth)];
      end
    end
  end

  // Name no row while an adjustment is pending or on its way to the flops
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      nameable[bank] = written[bank] && highest_valid[bank] && !adjust_pending[bank] &&
          !(write_valid && write_adjusted && (write_bank == bank_t'(bank)));
    end
  end

  // Assertions
`ifndef SYNTHESIS
  track_word_t shadow[NumBanks];

  // Keep every word written, apart from the RAM
  always_ff @(posedge clk) begin
    if (write_valid) shadow[write_bank] <= write_word;
  end

  a_source_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && !forward_write |-> source == (written[update_bank] ? shadow[update_bank] : '0))
  else $error("bank %0d updates from a stale word", update_bank);

  a_forward_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid |-> forward_write == (write_valid && write_bank == update_bank) &&
      forward_written == (written_valid && written_bank == update_bank))
  else $error("bank %0d forwarding select wrong", update_bank);

  a_ram_word_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && !forward_write && !forward_written && written[update_bank] |->
      !$isunknown(
      ram_word
  ))
  else $error("bank %0d reads an unknown word", update_bank);

  a_lowest_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> write_word.entry[write_word.lowest_index].count == write_word.lowest)
  else $error("bank %0d lowest count does not match its entry", write_bank);

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry_assert
    a_lowest_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_word.lowest <= write_word.entry[entry].count &&
        (write_word.entry[entry].valid || write_word.entry[entry].count == '0))
    else
      $error(
          "bank %0d entry %0d below the lowest count or invalid with a count", write_bank, entry
      );

    for (genvar other = entry + 1; other < Entries; other++) begin : g_pair_assert
      a_rows_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        write_valid && write_word.entry[entry].valid && write_word.entry[other].valid |->
          write_word.entry[entry].row != write_word.entry[other].row)
      else $error("bank %0d holds one row in entries %0d and %0d", write_bank, entry, other);
    end
  end

  a_adjust_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && apply |-> update_word.lowest <= TrackCountWidth'(1))
  else $error("bank %0d keeps a lowest count above one after an adjustment", update_bank);
`endif

endmodule
