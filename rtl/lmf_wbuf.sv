// Write buffer

module lmf_wbuf
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter type wbuf_wr_t = lmf_pkg::wbuf_wr_t,
    parameter type alloc_t = lmf_pkg::alloc_t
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
    // Only the entry, write and merged fields concern the write buffer.
    input alloc_t alloc,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read for dispatch and forwarding, data one cycle later
    input  logic       rd_valid,
    input  entry_t     rd_entry,
    output line_data_t rd_data,
    output line_mask_t rd_mask,

    // Line state
    output logic [PoolEntries-1:0] data_complete,
    output logic [PoolEntries-1:0] complete_now,
    output logic [PoolEntries-1:0] all_bytes
);

  localparam int unsigned CohWriter = NumSources - 1;
  localparam int unsigned ByteWidth = 8;

  typedef logic [PortWidth-1:0] port_index_t;

  port_index_t                                  rr_next;
  logic        [ NumSources-1:0]                grant;
  logic                                         beat_valid;
  wbuf_wr_t                                     beat;
  line_data_t                                   beat_bit_mask;
  logic                                         clear_line;
  logic        [PoolEntries-1:0][StrbWidth-1:0] byte_enable;
  logic        [PoolEntries-1:0][StrbWidth-1:0] byte_enable_next;
  logic        [PoolEntries-1:0]                data_complete_next;
  logic        [PoolEntries-1:0]                data_complete_q;
  logic        [PoolEntries-1:0]                clear_mask;
  logic                                         read_hit;
  line_data_t                                   array_data;
  line_data_t                                   bypass_data;
  line_mask_t                                   bypass_strb;
  line_mask_t                                   read_mask;

  function automatic int unsigned port_after(port_index_t base, int unsigned step);
    int unsigned port;
    port = int'(base) + step;
    if (port >= NumAxiPorts) begin
      port = port - NumAxiPorts;
    end
    return port;
  endfunction

  // Grant the coherent writer first, then the AXI ports in turn
  always_comb begin
    grant = '0;
    if (Cfg.coh_en && wr_valid[CohWriter]) begin
      grant[CohWriter] = 1'b1;
    end else begin
      for (int step = NumAxiPorts - 1; step >= 0; step--) begin
        for (int port = 0; port < NumAxiPorts; port++) begin
          if (port == port_after(rr_next, step) && wr_valid[port]) begin
            grant = '0;
            grant[port] = 1'b1;
          end
        end
      end
    end
  end

  assign wr_ready   = grant;
  assign beat_valid = |grant;

  // Advance the round robin past the granted port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next <= '0;
    end else if (!grant[CohWriter]) begin
      for (int port = 0; port < NumAxiPorts; port++) begin
        if (grant[port]) begin
          rr_next <= (port == NumAxiPorts - 1) ? '0 : port_index_t'(port + 1);
        end
      end
    end
  end

  // Select the granted beat
  always_comb begin
    beat = '0;
    for (int writer = 0; writer < NumSources; writer++) begin
      if (grant[writer]) begin
        beat = wr[writer];
      end
    end
  end

  always_comb begin
    for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
      beat_bit_mask[byte_index*ByteWidth+:ByteWidth] = {ByteWidth{beat.strb[byte_index]}};
    end
  end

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

  // Capture the beat that writes the line being read
  assign read_hit = beat_valid && rd_valid && beat.entry == rd_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_strb <= '0;
      read_mask   <= '0;
    end else if (rd_valid) begin
      bypass_strb <= read_hit ? beat.strb : '0;
      read_mask   <= byte_enable_next[rd_entry];
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      bypass_data <= beat.data;
    end
  end

  // Merge bypassed bytes over the array word
  always_comb begin
    for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
      rd_data[byte_index*ByteWidth+:ByteWidth] = bypass_strb[byte_index] ?
          bypass_data[byte_index*ByteWidth+:ByteWidth] :
          array_data[byte_index*ByteWidth+:ByteWidth];
    end
  end

  assign rd_mask = read_mask;

  // Assertions
`ifndef SYNTHESIS
  logic [PoolEntries-1:0] allocated;
  logic                   read_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated    <= '0;
      read_pending <= 1'b0;
    end else begin
      if (clear_line) begin
        allocated[alloc.entry] <= 1'b1;
      end
      read_pending <= rd_valid;
    end
  end

  ready_only_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_ready & ~wr_valid) == '0);

  one_beat_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_ready));

  write_port_kept_busy :
  assert property (@(posedge clk) disable iff (!rst_n) |wr_valid |-> |wr_ready);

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
