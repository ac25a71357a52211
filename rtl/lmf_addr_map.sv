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

  typedef logic [LineBitIndexWidth-1:0] bit_index_t;
  typedef bit_index_t [RowSourceBits-1:0] row_table_t;
  typedef logic [RowSourceBits-1:0] row_source_t;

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

  function automatic row_source_t limit_mask_of(logic [RowBitsWidth-1:0] row_bits);
    row_source_t mask;
    for (int row_bit = 0; row_bit < RowSourceBits; row_bit++) begin
      mask[row_bit] = row_bit >= int'(row_bits);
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
  localparam row_source_t LimitMaskReset = limit_mask_of(MapReset.row_bits);

  line_addr_t                        used;
  logic        [LinePaddedWidth-1:0] line_padded;

  row_table_t                        row_table;
  row_source_t                       limit_mask;
  row_source_t                       row_full;
  row_t                              row;

  assign used = used_bits_of(
      map_regs.subch_bit,
      map_regs.rank_bit,
      map_regs.bank_group_bit,
      map_regs.bank_bit,
      map_regs.column_bit
  );

  // Register the table. The map only changes while the block is quiesced, so
  // the one cycle of stale table after a register write is never used.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_table  <= RowTableReset;
      limit_mask <= LimitMaskReset;
    end else begin
      row_table  <= row_table_of(used);
      limit_mask <= limit_mask_of(map_regs.row_bits);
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

  assign row    = row_full[RowWidth-1:0];
  assign beyond = |(row_full & limit_mask);

  // Select and hash the bank bits
  always_comb begin
    subch = line_padded[map_regs.subch_bit];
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

  logic table_current;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_current <= 1'b0;
    end else begin
      table_current <= 1'b1;
    end
  end

  for (genvar row_bit = 0; row_bit < RowSourceBits; row_bit++) begin : g_table_check
    assert property (@(posedge clk) disable iff (!rst_n) table_current && $stable(
        map_regs
    ) |-> row_table[row_bit] < bit_index_t'(LineAddrWidth) && !used[row_table[row_bit]])
    else $error("lmf_addr_map: row bit %0d takes a selected line bit", row_bit);
  end
`endif

endmodule
