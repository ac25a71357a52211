// Write buffer

module lmf_wbuf
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter type wbuf_wr_t = lmf_pkg::wbuf_wr_t,
    parameter type alloc_t = lmf_pkg::alloc_t,
    parameter type pick_t = lmf_pkg::pick_t
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Writers, AXI ports then the coherent port
    input  logic     [NumSources-1:0] wr_valid,
    input  wbuf_wr_t [NumSources-1:0] wr,
    output logic     [NumSources-1:0] wr_ready,

    // Allocation and merges
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the entry, write, merged and source fields concern the write buffer.
    input alloc_t alloc,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read for dispatch and forwarding, addressed by the select stage
    input logic   rd_valid,
    input entry_t rd_entry,

    // Data of that read in the next cycle, when pick names it
    /* verilator lint_off UNUSEDSIGNAL */
    // Bank, tier and mode of the pick are not needed here.
    input  pick_t      pick,
    /* verilator lint_on UNUSEDSIGNAL */
    output line_data_t rd_data,
    output line_mask_t rd_mask,

    // Line state, with and without the clear of the line in alloc
    output logic [PoolEntries-1:0] data_complete,
    output logic [PoolEntries-1:0] data_complete_q,
    output logic [PoolEntries-1:0] complete_now,
    output logic [PoolEntries-1:0] all_bytes
);

  localparam int unsigned ByteWidth = 8;

  // The min build has no coherent writer
  localparam logic [NumSources-1:0] Writers = {Cfg.coh_en, {NumAxiPorts{1'b1}}};

  function automatic line_data_t beat_bits(line_mask_t strb);
    line_data_t bits;
    for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
      bits[byte_index*ByteWidth+:ByteWidth] = {ByteWidth{strb[byte_index]}};
    end
    return bits;
  endfunction

  logic       [ NumSources-1:0]                offered;
  logic                                        beat_valid;
  wbuf_wr_t                                    beat;
  line_data_t                                  beat_bit_mask;
  logic                                        clear_line;
  logic       [PoolEntries-1:0][StrbWidth-1:0] byte_enable;
  logic       [PoolEntries-1:0][StrbWidth-1:0] byte_enable_next;
  logic       [PoolEntries-1:0]                data_complete_next;
  logic       [PoolEntries-1:0]                clear_mask;
  line_data_t                                  array_data;
  logic                                        read_valid;
  entry_t                                      read_entry;
  logic                                        written_valid;
  entry_t                                      written_entry;
  line_data_t                                  written_data;
  line_mask_t                                  written_strb;
  logic                                        read_hit;

  // Take the one line offered. Only the source that alloc names drives a line, so the
  // select is an AND-OR of the writers with no arbitration.
  assign offered    = wr_valid & Writers;
  assign wr_ready   = offered;
  assign beat_valid = |offered;

  always_comb begin
    beat = '0;
    for (int writer = 0; writer < NumSources; writer++) begin
      beat = beat | (wr[writer] & {$bits(wbuf_wr_t) {offered[writer]}});
    end
  end

  assign beat_bit_mask = beat_bits(beat.strb);

  // Line array
  lmf_ram_1r1w #(
      .Depth(PoolEntries),
      .Width(DataWidth)
  ) u_array (
      .clk       (clk),
      .write     (beat_valid),
      .write_addr(beat.entry),
      .write_data(beat.data),
      .write_mask(beat_bit_mask),
      .read      (rd_valid),
      .read_addr (rd_entry),
      .read_data (array_data)
  );

  // Clear a new write line first, then add the beat of the same edge
  assign clear_line = alloc.valid && alloc.req.write && !alloc.merged;

  always_comb begin
    for (int entry = 0; entry < PoolEntries; entry++) begin
      byte_enable_next[entry]   = byte_enable[entry];
      data_complete_next[entry] = data_complete_q[entry];
      if (clear_line && alloc.entry == entry_t'(entry)) begin
        byte_enable_next[entry]   = '0;
        data_complete_next[entry] = 1'b0;
      end
      if (beat_valid && beat.entry == entry_t'(entry)) begin
        byte_enable_next[entry] = byte_enable_next[entry] | beat.strb;
        if (beat.last) begin
          data_complete_next[entry] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_enable     <= '0;
      data_complete_q <= '0;
    end else begin
      byte_enable     <= byte_enable_next;
      data_complete_q <= data_complete_next;
    end
  end

  // Hide the old state of a line allocated to a new write this cycle
  always_comb begin
    clear_mask = '0;
    if (clear_line) clear_mask[alloc.entry] = 1'b1;
  end

  assign data_complete = data_complete_q & ~clear_mask;

  always_comb begin
    for (int entry = 0; entry < PoolEntries; entry++) begin
      complete_now[entry] = beat_valid && beat.last && beat.entry == entry_t'(entry);
      all_bytes[entry]    = &byte_enable[entry] && !clear_mask[entry];
    end
  end

  // Name the line read at the last edge
  assign read_valid = pick.valid && (pick.write || pick.forwarded);
  assign read_entry = pick.forwarded ? pick.source_entry : pick.entry;

  // Keep the beat of the last edge for the bypass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid <= 1'b0;
    end else begin
      written_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      written_entry <= beat.entry;
      written_data  <= beat.data;
      written_strb  <= beat.strb;
    end
  end

  // Replace the bytes written at the read edge, which the RAM returns as unknown. Both sides
  // of the compare are registers.
  assign read_hit = read_valid && written_valid && written_entry == read_entry;

  always_comb begin
    for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
      rd_data[byte_index*ByteWidth+:ByteWidth] = read_hit && written_strb[byte_index] ?
          written_data[byte_index*ByteWidth+:ByteWidth] :
          array_data[byte_index*ByteWidth+:ByteWidth];
    end
  end

  assign rd_mask = byte_enable[read_entry];

  // Assertions
`ifndef SYNTHESIS
  logic        [PoolEntries-1:0] allocated;
  logic                          read_pending;
  entry_t                        read_addressed;
  int unsigned                   collisions;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated    <= '0;
      read_pending <= 1'b0;
      collisions   <= 0;
    end else begin
      if (clear_line) begin
        allocated[alloc.entry] <= 1'b1;
      end
      read_pending <= rd_valid;
      if (read_hit) begin
        collisions <= collisions + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    read_addressed <= rd_entry;
  end

  read_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pending == read_valid && (!read_valid || read_addressed == read_entry))
  else $error("lmf_wbuf: pick does not name the line read at the last edge");

  bypass_written_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_hit |-> ((rd_data ^ written_data) & beat_bits(
      written_strb
  )) == '0)
  else
    $error(
        "lmf_wbuf: collision %0d on line %0d returned other bytes than written",
        collisions,
        read_entry
    );

  read_write_collision :
  cover property (@(posedge clk) disable iff (!rst_n) read_hit);

  one_writer_per_edge :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_valid))
  else $error("lmf_wbuf: writers %b offer lines at one edge", $sampled(wr_valid));

  ready_equals_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ready == wr_valid)
  else $error("lmf_wbuf: line offered by writers %b not taken", $sampled(wr_valid & ~wr_ready));

  write_named_by_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> alloc.valid && alloc.req.write && alloc.entry == beat.entry
      && offered[alloc.req.source])
  else
    $error(
        "lmf_wbuf: line %0d written in a cycle whose alloc does not name it", $sampled(beat.entry)
    );

  alloc_write_has_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc.valid && alloc.req.write |-> beat_valid)
  else $error("lmf_wbuf: write admitted to line %0d without its data", $sampled(alloc.entry));

  whole_line_written :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat.last)
  else $error("lmf_wbuf: line %0d written without last", $sampled(beat.entry));

  beat_to_allocated_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> allocated[beat.entry] || (clear_line && alloc.entry == beat.entry));

  for (genvar entry = 0; entry < PoolEntries; entry++) begin : g_grow
    byte_enables_only_grow :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(clear_line && alloc.entry == entry_t'(entry))
        |=> (byte_enable[entry] & $past(
        byte_enable[entry]
    )) == $past(
        byte_enable[entry]
    ));
  end

  // Check every enabled byte of a read for X
  always @(posedge clk) begin
    if (rst_n && read_pending) begin
      for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
        if (rd_mask[byte_index]) begin
          enabled_byte_known :
          assert (!$isunknown(rd_data[byte_index*ByteWidth+:ByteWidth]))
          else $error("lmf_wbuf: read byte %0d is X", byte_index);
        end
      end
    end
  end
`endif

endmodule
