// Address map

module lmf_addr_map
  import lmf_pkg::*;
(
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input map_regs_t map_regs,

    input  line_addr_t line,
    output logic       subch,
    output dram_addr_t dram,
    output logic       beyond
);

  localparam int unsigned LinePaddedWidth = 2 ** LineBitIndexWidth;
  localparam int unsigned FreeCountWidth = $clog2(LineAddrWidth + 1);

  typedef logic [LineBitIndexWidth-1:0] bit_index_t;
  typedef bit_index_t [RowSourceBits-1:0] row_table_t;
  typedef logic [RowSourceBits-1:0] row_source_t;
  typedef logic [FreeCountWidth-1:0] free_count_t;
  typedef free_count_t [LineAddrWidth-1:0] free_counts_t;

  // Mark the line bits taken by the bank, rank, column and subchannel fields
  function automatic line_addr_t used_bits_of(
      bit_index_t subch_bit, logic [RankWidth-1:0][LineBitIndexWidth-1:0] rank_bit,
      logic [BankGroupWidth-1:0][LineBitIndexWidth-1:0] bank_group_bit,
      logic [BankWidth-1:0][LineBitIndexWidth-1:0] bank_bit,
      logic [ColumnWidth-1:0][LineBitIndexWidth-1:0] column_bit);
    line_addr_t used;
    used = '0;
    used[subch_bit] = 1'b1;
    for (int index = 0; index < RankWidth; index++) begin
      used[rank_bit[index]] = 1'b1;
    end
    for (int index = 0; index < BankGroupWidth; index++) begin
      used[bank_group_bit[index]] = 1'b1;
    end
    for (int index = 0; index < BankWidth; index++) begin
      used[bank_bit[index]] = 1'b1;
    end
    for (int index = 0; index < ColumnWidth; index++) begin
      used[column_bit[index]] = 1'b1;
    end
    return used;
  endfunction

  // Number the free line bits in ascending order
  function automatic row_table_t row_table_of(line_addr_t used);
    bit_index_t position;
    row_table_t table_out;
    table_out = '0;
    position  = '0;
    for (int line_bit = 0; line_bit < LineAddrWidth; line_bit++) begin
      if (!used[line_bit]) begin
        for (int row_bit = 0; row_bit < RowSourceBits; row_bit++) begin
          if (position == bit_index_t'(row_bit)) begin
            table_out[row_bit] = bit_index_t'(line_bit);
          end
        end
        position = position + 1'b1;
      end
    end
    return table_out;
  endfunction

  // Count the free line bits at or below each line bit, in log2 steps
  function automatic free_counts_t free_counts_of(line_addr_t used);
    free_counts_t count;
    for (int line_bit = 0; line_bit < LineAddrWidth; line_bit++) begin
      count[line_bit] = free_count_t'(!used[line_bit]);
    end
    for (int span = 1; span < LineAddrWidth; span = span * 2) begin
      for (int line_bit = LineAddrWidth - 1; line_bit >= span; line_bit--) begin
        count[line_bit] = count[line_bit] + count[line_bit-span];
      end
    end
    return count;
  endfunction

  // Give row bit r the free line bit whose count is r + 1
  function automatic row_table_t row_table_select(line_addr_t used, free_counts_t count);
    row_table_t table_out;
    table_out = '0;
    for (int row_bit = 0; row_bit < RowSourceBits; row_bit++) begin
      for (int line_bit = 0; line_bit < LineAddrWidth; line_bit++) begin
        if (!used[line_bit] && count[line_bit] == free_count_t'(row_bit + 1)) begin
          table_out[row_bit] = table_out[row_bit] | bit_index_t'(line_bit);
        end
      end
    end
    return table_out;
  endfunction

  // Mark the free line bits that land at or above row bit ROW_BITS
  function automatic line_addr_t beyond_mask_select(line_addr_t used, free_counts_t count,
                                                    logic [RowBitsWidth-1:0] row_bits);
    line_addr_t mask;
    for (int line_bit = 0; line_bit < LineAddrWidth; line_bit++) begin
      mask[line_bit] = !used[line_bit] && count[line_bit] > free_count_t'(row_bits)
          && count[line_bit] <= free_count_t'(RowSourceBits);
    end
    return mask;
  endfunction

  localparam map_regs_t MapReset = map_regs_default();
  localparam line_addr_t UsedReset = used_bits_of(
      MapReset.subch_bit,
      MapReset.rank_bit,
      MapReset.bank_group_bit,
      MapReset.bank_bit,
      MapReset.column_bit
  );
  localparam row_table_t RowTableReset = row_table_of(UsedReset);
  localparam free_counts_t FreeCountReset = free_counts_of(UsedReset);
  localparam line_addr_t BeyondMaskReset = beyond_mask_select(
      UsedReset, FreeCountReset, MapReset.row_bits
  );

  line_addr_t                         used;
  line_addr_t                         used_q;
  logic         [   RowBitsWidth-1:0] row_bits_q;
  free_counts_t                       free_count;
  line_addr_t                         counted_used;
  logic         [   RowBitsWidth-1:0] counted_row_bits;

  bit_index_t                         subch_bit_q;
  row_table_t                         row_table;
  line_addr_t                         beyond_mask;
  logic         [LinePaddedWidth-1:0] line_padded;
  row_source_t                        row_full;
  row_t                               row;

  assign used = used_bits_of(
      map_regs.subch_bit,
      map_regs.rank_bit,
      map_regs.bank_group_bit,
      map_regs.bank_bit,
      map_regs.column_bit
  );

  // Build the row table and the capacity mask in three stages: the used bits,
  // their free counts, then the selects. A map write reaches them
  // MapSettleCycles later. QUIESCE stays set at least that long, because the
  // APB transfer that clears it takes three cycles. The subchannel select is
  // registered too, as it steers the queue-full check of the request path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q           <= UsedReset;
      row_bits_q       <= MapReset.row_bits;
      free_count       <= FreeCountReset;
      counted_used     <= UsedReset;
      counted_row_bits <= MapReset.row_bits;
      row_table        <= RowTableReset;
      beyond_mask      <= BeyondMaskReset;
      subch_bit_q      <= MapReset.subch_bit;
    end else begin
      used_q           <= used;
      row_bits_q       <= map_regs.row_bits;
      free_count       <= free_counts_of(used_q);
      counted_used     <= used_q;
      counted_row_bits <= row_bits_q;
      row_table        <= row_table_select(counted_used, free_count);
      beyond_mask      <= beyond_mask_select(counted_used, free_count, counted_row_bits);
      subch_bit_q      <= map_regs.subch_bit;
    end
  end

  // Pad the line to the index range so that no select can run off its end
  assign line_padded = LinePaddedWidth'(line);

  // Gather the row
  always_comb begin
    for (int row_bit = 0; row_bit < RowSourceBits; row_bit++) begin
      row_full[row_bit] = line_padded[row_table[row_bit]];
    end
  end

  assign row = row_full[RowWidth-1:0];

  // Check capacity on the line bits, clear of the row gather
  assign beyond = |(line & beyond_mask);

  // Select and hash the bank bits
  always_comb begin
    subch = line_padded[subch_bit_q];
    dram = '0;
    dram.row = row;
    for (int index = 0; index < RankWidth; index++) begin
      dram.rank[index] = line_padded[map_regs.rank_bit[index]];
    end
    for (int index = 0; index < BankGroupWidth; index++) begin
      dram.bank_group[index] = line_padded[map_regs.bank_group_bit[index]]
          ^ (^(row & map_regs.bank_group_hash[index]));
    end
    for (int index = 0; index < BankWidth; index++) begin
      dram.bank[index] = line_padded[map_regs.bank_bit[index]] ^ (^(row & map_regs.bank_hash[index]));
    end
    for (int index = 0; index < ColumnWidth; index++) begin
      dram.column[index] = line_padded[map_regs.column_bit[index]];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $countones(used) == MappedBits)
  else $error("lmf_addr_map: map selects one line bit twice");

  assert property (@(posedge clk) disable iff (!rst_n) map_regs.row_bits <= RowBitsWidth'(RowWidth))
  else $error("lmf_addr_map: row width above %0d", RowWidth);

  // Count the cycles for which the map has held its value
  localparam int unsigned SteadyWidth = $clog2(MapSettleCycles + 1);

  map_regs_t                   map_regs_q;
  logic      [SteadyWidth-1:0] steady_cycles;
  logic                        table_current;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_regs_q    <= MapReset;
      steady_cycles <= '0;
    end else begin
      map_regs_q <= map_regs;
      if (map_regs != map_regs_q) begin
        steady_cycles <= '0;
      end else if (steady_cycles != SteadyWidth'(MapSettleCycles)) begin
        steady_cycles <= steady_cycles + 1'b1;
      end
    end
  end

  assign table_current = map_regs == map_regs_q &&
      steady_cycles >= SteadyWidth'(MapSettleCycles - 1);

  for (genvar row_bit = 0; row_bit < RowSourceBits; row_bit++) begin : g_table_check
    assert property (@(posedge clk) disable iff (!rst_n) table_current |->
        row_table[row_bit] < bit_index_t'(LineAddrWidth) && !used[row_table[row_bit]])
    else $error("lmf_addr_map: row bit %0d takes a selected line bit", row_bit);
  end

  // Mark the row bits at or above ROW_BITS
  function automatic row_source_t limit_mask_of(logic [RowBitsWidth-1:0] row_bits);
    row_source_t mask;
    for (int row_bit = 0; row_bit < RowSourceBits; row_bit++) begin
      mask[row_bit] = row_bit >= int'(row_bits);
    end
    return mask;
  endfunction

  // Compare the table with the serial count, which numbers the free bits one by one
  row_table_t row_table_serial;
  logic       beyond_expected;
  logic       line_known;

  assign row_table_serial = row_table_of(used);
  assign beyond_expected  = |(row_full & limit_mask_of(map_regs.row_bits));
  assign line_known       = !$isunknown(line);

  assert property (@(posedge clk) disable iff (!rst_n) table_current |-> row_table == row_table_serial)
  else $error("lmf_addr_map: row table differs from the serial count");

  // Skip the capacity check while the line is unknown, as before the first request
  assert property (@(posedge clk) disable iff (!rst_n)
      table_current && line_known |-> beyond == beyond_expected)
  else $error("lmf_addr_map: capacity check differs from the row and ROW_BITS");
`endif

endmodule
