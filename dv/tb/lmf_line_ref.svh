// Address map and memory pattern

class lmf_line_ref;
  map_regs_t regs;

  function new();
    regs = map_regs_default();
  endfunction

  // Decode a line address into subchannel and DRAM coordinates
  function void decode(input line_addr_t line, output int subch, output dram_addr_t dram,
                       output bit beyond);
    bit [LineAddrWidth-1:0] picked;
    bit [LineAddrWidth-1:0] compressed;
    int position;

    picked = '0;
    picked[regs.subch_bit] = 1'b1;
    picked[regs.rank_bit[0]] = 1'b1;
    for (int i = 0; i < BankGroupWidth; i++) picked[regs.bank_group_bit[i]] = 1'b1;
    for (int i = 0; i < BankWidth; i++) picked[regs.bank_bit[i]] = 1'b1;
    for (int i = 0; i < ColumnWidth; i++) picked[regs.column_bit[i]] = 1'b1;

    // Compress the remaining bits into the row
    compressed = '0;
    position   = 0;
    for (int i = 0; i < LineAddrWidth; i++) begin
      if (!picked[i]) begin
        compressed[position] = line[i];
        position++;
      end
    end
    beyond = (compressed >> regs.row_bits) != 0;

    subch = line[regs.subch_bit];
    dram.row = compressed[RowWidth-1:0];
    dram.rank = line[regs.rank_bit[0]];
    for (int i = 0; i < BankGroupWidth; i++) begin
      dram.bank_group[i] = line[regs.bank_group_bit[i]] ^ (^(dram.row & regs.bank_group_hash[i]));
    end
    for (int i = 0; i < BankWidth; i++) begin
      dram.bank[i] = line[regs.bank_bit[i]] ^ (^(dram.row & regs.bank_hash[i]));
    end
    for (int i = 0; i < ColumnWidth; i++) dram.column[i] = line[regs.column_bit[i]];
  endfunction

  // Build the line address of given coordinates, the inverse of decode
  function line_addr_t encode(int subch, dram_addr_t dram);
    bit [LineAddrWidth-1:0] picked;
    line_addr_t line;
    int position;

    picked = '0;
    line = '0;
    picked[regs.subch_bit] = 1'b1;
    line[regs.subch_bit] = subch[0];
    picked[regs.rank_bit[0]] = 1'b1;
    line[regs.rank_bit[0]] = dram.rank;
    for (int i = 0; i < BankGroupWidth; i++) begin
      picked[regs.bank_group_bit[i]] = 1'b1;
      line[regs.bank_group_bit[i]]   = dram.bank_group[i] ^ (^(dram.row & regs.bank_group_hash[i]));
    end
    for (int i = 0; i < BankWidth; i++) begin
      picked[regs.bank_bit[i]] = 1'b1;
      line[regs.bank_bit[i]]   = dram.bank[i] ^ (^(dram.row & regs.bank_hash[i]));
    end
    for (int i = 0; i < ColumnWidth; i++) begin
      picked[regs.column_bit[i]] = 1'b1;
      line[regs.column_bit[i]]   = dram.column[i];
    end
    position = 0;
    for (int i = 0; i < LineAddrWidth; i++) begin
      if (!picked[i]) begin
        line[i] = (position < RowWidth) ? dram.row[position] : 1'b0;
        position++;
      end
    end
    return line;
  endfunction

  function int subch_of(line_addr_t line);
    return int'(line[regs.subch_bit]);
  endfunction

  function bit is_beyond(line_addr_t line);
    int subch;
    dram_addr_t dram;
    bit beyond;
    decode(line, subch, dram, beyond);
    return beyond;
  endfunction

  function line_data_t initial_data(line_addr_t line);
    int subch;
    dram_addr_t dram;
    bit beyond;
    decode(line, subch, dram, beyond);
    return pattern_line(dram_key(subch, dram));
  endfunction
endclass

function automatic longint unsigned dram_key(int subch, dram_addr_t dram);
  longint unsigned key;
  key = (longint'(subch) << 30) | (longint'(dram.rank) << 29) | (longint'(dram.bank_group) << 26) |
      (longint'(dram.bank) << 24) | (longint'(dram.row) << 6) | longint'(dram.column);
  return key;
endfunction

// Reset contents of DRAM, shared with the reference model
function automatic line_data_t pattern_line(longint unsigned key);
  bit [63:0] hash;
  line_data_t data;
  hash = key * 64'h9E3779B97F4A7C15;
  for (int k = 0; k < StrbWidth; k++) begin
    data[8*k+:8] = 8'(hash >> (8 * (k % 8))) + 8'(37 * (k / 8));
  end
  return data;
endfunction
