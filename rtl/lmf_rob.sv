// Read reorder buffer

module lmf_rob
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter type alloc_t = lmf_pkg::alloc_t,
    parameter type be_ret_t = lmf_pkg::be_ret_t,
    parameter type ring_slot_t = lmf_pkg::ring_slot_t,
    parameter type rob_line_out_t = lmf_pkg::rob_line_out_t
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Read order rings, one per AXI port
    input  logic       [NumAxiPorts-1:0] ring_push,
    input  ring_slot_t [NumAxiPorts-1:0] ring_slot,
    output slot_t      [NumAxiPorts-1:0] ring_next_slot,
    output logic       [NumAxiPorts-1:0] ring_full,

    // Admissions of both subchannels
    input alloc_t [NumSubch-1:0] alloc,

    // Back-end read returns
    input logic    [NumSubch-1:0] be_ret_valid,
    input be_ret_t [NumSubch-1:0] be_ret,

    // Forwarded lines
    input  logic       [NumSubch-1:0] fwd_valid,
    input  rob_line_t  [NumSubch-1:0] fwd_line,
    input  line_data_t [NumSubch-1:0] fwd_data,
    output logic       [NumSubch-1:0] fwd_credit_return,

    // Release to the AXI ports
    output logic          [NumAxiPorts-1:0] rline_valid,
    output rob_line_out_t [NumAxiPorts-1:0] rline,
    input  logic          [NumAxiPorts-1:0] rline_credit,

    // Release to the coherent port, by tag
    output logic                         coh_line_valid,
    output logic       [CohTagWidth-1:0] coh_line_tag,
    output line_data_t                   coh_line_data,
    output logic                         coh_line_error,
    input  logic                         coh_line_hold,

    // Freed lines, up to two per bank per cycle
    output logic      [NumSubch-1:0][1:0] free_valid,
    output rob_line_t [NumSubch-1:0][1:0] free_line,
    output source_t   [NumSubch-1:0][1:0] free_source,

    // Status
    output logic empty,
    output logic error_valid
);

  localparam int unsigned NumCopies = 2;
  localparam int unsigned SubchIndex = RobTagWidth - 1;
  localparam int unsigned CohLines = NumSubch * int'(Cfg.coh_credits);
  localparam int unsigned CohIndexWidth = (CohLines > 1) ? $clog2(CohLines) : 1;
  localparam int unsigned CohCountWidth = $clog2(CohLines + 1);
  localparam int unsigned FwdLines = int'(Cfg.fwd_buffer_lines);
  localparam int unsigned FwdIndexWidth = (FwdLines > 1) ? $clog2(FwdLines) : 1;
  localparam int unsigned CohSources = 2 * NumSubch;

  // The response port holds the coherent release for one cycle at most once
  // in CohHoldSpacing cycles. A coherent line is released within CohWaitLimit
  // cycles of its data's arrival, behind at most CohLines - 1 older lines and
  // the holds.
  localparam int unsigned CohHoldSpacing = 10;
  localparam int unsigned CohWaitLimit =
      CohLines + (CohLines + CohHoldSpacing - 2) / (CohHoldSpacing - 1);

  typedef logic [PortWidth-1:0] port_index_t;
  typedef logic [CohIndexWidth-1:0] coh_index_t;
  typedef logic [CohCountWidth-1:0] coh_count_t;
  typedef logic [FwdIndexWidth-1:0] fwd_index_t;

  // A coherent line waits in its bank or, when forwarded, in the forward buffer
  typedef struct packed {
    rob_tag_t   tag;
    logic       forwarded;
    fwd_index_t fwd_index;
  } coh_entry_t;

  // Line table
  logic          [   NumSubch-1:0][  RobBankLines-1:0] line_busy;
  logic          [   NumSubch-1:0][  RobBankLines-1:0] line_present;
  logic          [   NumSubch-1:0][  RobBankLines-1:0] line_coh;
  logic          [   NumSubch-1:0][  RobBankLines-1:0] line_error;
  logic          [CohTagWidth-1:0]                     owner_tag           [NumSubch][RobBankLines];

  // Admission binds
  logic          [   NumSubch-1:0]                     bind_axi;
  logic          [   NumSubch-1:0]                     bind_coh;
  rob_tag_t      [   NumSubch-1:0]                     bind_tag;

  // Bank writes
  logic          [   NumSubch-1:0]                     write_valid;
  logic          [   NumSubch-1:0]                     write_from_return;
  rob_line_t     [   NumSubch-1:0]                     write_line;
  rob_tag_t      [   NumSubch-1:0]                     write_tag;
  logic          [   NumSubch-1:0]                     write_error;
  rob_tag_t      [   NumSubch-1:0]                     return_tag;
  logic          [   NumSubch-1:0]                     fwd_write;
  rob_line_t     [   NumSubch-1:0]                     fwd_write_line;
  rob_tag_t      [   NumSubch-1:0]                     fwd_write_tag;
  logic          [   NumSubch-1:0]                     fwd_empty;
  logic          [   NumSubch-1:0]                     return_error;

  // Ring fills and releases
  logic          [NumAxiPorts-1:0][      NumSubch-1:0] ring_bind_valid;
  logic          [NumAxiPorts-1:0][      NumSubch-1:0] ring_fill_hit;
  logic          [NumAxiPorts-1:0]                     ring_empty;
  logic          [NumAxiPorts-1:0]                     release_request;
  logic          [NumAxiPorts-1:0]                     release_no_line;
  rob_line_t     [NumAxiPorts-1:0]                     release_line;
  logic          [NumAxiPorts-1:0][    AxiIdWidth-1:0] release_id;
  logic          [NumAxiPorts-1:0][BeatCountWidth-1:0] release_beats;
  logic          [NumAxiPorts-1:0]                     release_last;
  logic          [NumAxiPorts-1:0][               1:0] release_resp;
  logic          [NumAxiPorts-1:0]                     release_bank;
  logic          [NumAxiPorts-1:0]                     release_grant;
  logic          [NumAxiPorts-1:0]                     release_copy;

  // Coherent release queue
  logic          [   NumSubch-1:0]                     coh_fwd_push;
  fwd_index_t    [   NumSubch-1:0]                     fwd_push_index;
  logic          [ CohSources-1:0]                     coh_push;
  coh_entry_t    [ CohSources-1:0]                     coh_push_entry;
  coh_index_t    [ CohSources-1:0]                     coh_slot;
  coh_count_t                                          coh_push_count;
  coh_entry_t    [   CohLines-1:0]                     coh_queue;
  coh_index_t                                          coh_head;
  coh_index_t                                          coh_tail;
  coh_count_t                                          coh_count;
  coh_entry_t                                          coh_head_entry;
  logic                                                coh_request;
  logic                                                coh_bank;
  rob_line_t                                           coh_line;
  logic                                                coh_grant;
  logic          [   NumSubch-1:0]                     fwd_take;
  line_data_t    [   NumSubch-1:0]                     fwd_read_data;

  // Bank reads
  logic          [   NumSubch-1:0][     NumCopies-1:0] read_valid;
  rob_line_t     [   NumSubch-1:0][     NumCopies-1:0] read_line;
  source_t       [   NumSubch-1:0][     NumCopies-1:0] read_source;
  line_data_t    [   NumSubch-1:0][     NumCopies-1:0] read_data;

  // Output registers
  logic          [NumAxiPorts-1:0]                     out_valid;
  logic          [NumAxiPorts-1:0]                     out_no_line;
  logic          [NumAxiPorts-1:0]                     out_bank;
  logic          [NumAxiPorts-1:0]                     out_copy;
  rob_line_out_t [NumAxiPorts-1:0]                     out_meta;
  logic                                                coh_out_valid;
  logic                                                coh_out_bank;
  logic                                                coh_out_forwarded;
  fwd_index_t                                          coh_out_fwd_index;
  logic          [CohTagWidth-1:0]                     coh_out_tag;
  logic                                                coh_out_error;
  logic          [   NumSubch-1:0][     NumCopies-1:0] free_pending;
  rob_line_t     [   NumSubch-1:0][     NumCopies-1:0] free_pending_line;
  source_t       [   NumSubch-1:0][     NumCopies-1:0] free_pending_source;

  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      return_error[subch] = be_ret[subch].error;
    end
  end

  // Decode admissions into binds
  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      logic read_alloc;
      read_alloc = alloc[subch].valid && !alloc[subch].merged && !alloc[subch].req.write;
      bind_axi[subch] = read_alloc && alloc[subch].req.source < source_t'(NumAxiPorts);
      bind_coh[subch] = Cfg.coh_en && read_alloc && alloc[subch].req.source == SourceCoh;
      bind_tag[subch] = {subch[0], alloc[subch].rob_line};
      for (int port = 0; port < NumAxiPorts; port++) begin
        ring_bind_valid[port][subch] =
            bind_axi[subch] && alloc[subch].req.source == source_t'(port);
      end
    end
  end

  // Data banks
  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_bank
    lmf_rob_bank #(
        .Cfg(Cfg)
    ) u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .ret_valid        (be_ret_valid[subch]),
        .ret_line         (be_ret[subch].tag[RobLineWidth-1:0]),
        .ret_data         (be_ret[subch].data),
        .fwd_valid        (fwd_valid[subch]),
        .fwd_line         (fwd_line[subch]),
        .fwd_data         (fwd_data[subch]),
        .fwd_coh          (coh_fwd_push[subch]),
        .fwd_take         (fwd_take[subch]),
        .fwd_take_index   (coh_head_entry.fwd_index),
        .fwd_read_index   (coh_out_fwd_index),
        .fwd_push_index   (fwd_push_index[subch]),
        .fwd_read_data    (fwd_read_data[subch]),
        .fwd_credit_return(fwd_credit_return[subch]),
        .fwd_empty        (fwd_empty[subch]),
        .write_valid      (write_valid[subch]),
        .write_from_return(write_from_return[subch]),
        .write_line       (write_line[subch]),
        .fwd_write        (fwd_write[subch]),
        .fwd_write_line   (fwd_write_line[subch]),
        .read_valid       (read_valid[subch]),
        .read_line        (read_line[subch]),
        .read_data        (read_data[subch])
    );

    assign write_error[subch]   = write_from_return[subch] && be_ret[subch].error;

    assign write_tag[subch]     = {subch[0], write_line[subch]};
    assign return_tag[subch]    = {subch[0], be_ret[subch].tag[RobLineWidth-1:0]};
    assign fwd_write_tag[subch] = {subch[0], fwd_write_line[subch]};
  end

  // Order rings
  for (genvar port = 0; port < NumAxiPorts; port++) begin : g_ring
    slot_t [NumSubch-1:0] bind_slot;
    for (genvar subch = 0; subch < NumSubch; subch++) begin : g_subch
      assign bind_slot[subch] = alloc[subch].req.slot;
    end

    lmf_rob_ring #(
        .Cfg        (Cfg),
        .ring_slot_t(ring_slot_t)
    ) u_ring (
        .clk            (clk),
        .rst_n          (rst_n),
        .push           (ring_push[port]),
        .push_slot      (ring_slot[port]),
        .next_slot      (ring_next_slot[port]),
        .full           (ring_full[port]),
        .bind_valid     (ring_bind_valid[port]),
        .bind_slot      (bind_slot),
        .bind_line      (bind_tag),
        .ret_valid      (be_ret_valid),
        .ret_line       (return_tag),
        .ret_error      (return_error),
        .fwd_write      (fwd_write),
        .fwd_line       (fwd_write_tag),
        .fill_hit       (ring_fill_hit[port]),
        .release_request(release_request[port]),
        .release_no_line(release_no_line[port]),
        .release_bank   (release_bank[port]),
        .release_line   (release_line[port]),
        .release_id     (release_id[port]),
        .release_beats  (release_beats[port]),
        .release_last   (release_last[port]),
        .release_resp   (release_resp[port]),
        .release_grant  (release_grant[port]),
        .credit_return  (rline_credit[port]),
        .empty          (ring_empty[port])
    );
  end

  // Queue coherent lines in the order their data arrives
  function automatic coh_index_t coh_after(coh_index_t index, int unsigned step);
    int unsigned position;
    position = int'(index) + step;
    if (position >= CohLines) begin
      position = position - CohLines;
    end
    return coh_index_t'(position);
  endfunction

  // Take each bank's coherent return ahead of its coherent forward
  always_comb begin
    int unsigned offset;
    for (int subch = 0; subch < NumSubch; subch++) begin
      coh_fwd_push[subch] = fwd_valid[subch] && line_coh[subch][fwd_line[subch]];

      coh_push[2*subch] = write_valid[subch] && line_coh[subch][write_line[subch]];
      coh_push_entry[2*subch] = '0;
      coh_push_entry[2*subch].tag = write_tag[subch];

      coh_push[2*subch+1] = coh_fwd_push[subch];
      coh_push_entry[2*subch+1].tag = {subch[0], fwd_line[subch]};
      coh_push_entry[2*subch+1].forwarded = 1'b1;
      coh_push_entry[2*subch+1].fwd_index = fwd_push_index[subch];
    end
    offset = 0;
    for (int source = 0; source < CohSources; source++) begin
      coh_slot[source] = coh_after(coh_tail, offset);
      offset += int'(coh_push[source]);
    end
    coh_push_count = coh_count_t'(offset);
  end

  // Advance the head at a release and the tail past the arrivals
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coh_head  <= '0;
      coh_tail  <= '0;
      coh_count <= '0;
    end else begin
      if (coh_grant) begin
        coh_head <= coh_after(coh_head, 1);
      end
      coh_tail  <= coh_after(coh_tail, int'(coh_push_count));
      coh_count <= coh_count + coh_push_count - coh_count_t'(coh_grant);
    end
  end

  // Store the arrivals
  always_ff @(posedge clk) begin
    for (int source = 0; source < CohSources; source++) begin
      if (coh_push[source]) begin
        coh_queue[coh_slot[source]] <= coh_push_entry[source];
      end
    end
  end

  // Release the oldest queued line unless the response port holds it back
  assign coh_head_entry = coh_queue[coh_head];
  assign coh_request    = coh_count != '0 && !coh_line_hold;
  assign coh_bank       = coh_head_entry.tag[SubchIndex];
  assign coh_line       = coh_head_entry.tag[RobLineWidth-1:0];

  // Mark a forwarded line taken as it is released
  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      fwd_take[subch] = coh_grant && coh_head_entry.forwarded && coh_bank == subch[0];
    end
  end

  // Share the four read ports
  lmf_rob_arb u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .coh_request (coh_request),
      .coh_bank    (coh_bank),
      .coh_grant   (coh_grant),
      .port_request(release_request),
      .port_bank   (release_bank),
      .port_no_line(release_no_line),
      .port_grant  (release_grant),
      .port_copy   (release_copy)
  );

  always_comb begin
    read_valid  = '0;
    read_line   = '0;
    read_source = '0;
    if (coh_grant) begin
      read_valid[coh_bank][0]  = 1'b1;
      read_line[coh_bank][0]   = coh_line;
      read_source[coh_bank][0] = SourceCoh;
    end
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (release_grant[port] && !release_no_line[port]) begin
        read_valid[release_bank[port]][release_copy[port]]  = 1'b1;
        read_line[release_bank[port]][release_copy[port]]   = release_line[port];
        read_source[release_bank[port]][release_copy[port]] = source_t'(port);
      end
    end
  end

  // Track line state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_busy    <= '0;
      line_present <= '0;
      line_coh     <= '0;
      line_error   <= '0;
    end else begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        for (int copy = 0; copy < NumCopies; copy++) begin
          if (read_valid[subch][copy]) begin
            line_busy[subch][read_line[subch][copy]]    <= 1'b0;
            line_present[subch][read_line[subch][copy]] <= 1'b0;
          end
        end
        if (write_valid[subch]) begin
          line_present[subch][write_line[subch]] <= 1'b1;
          line_error[subch][write_line[subch]]   <= write_error[subch];
        end
        if (coh_fwd_push[subch]) begin
          line_present[subch][fwd_line[subch]] <= 1'b1;
          line_error[subch][fwd_line[subch]]   <= 1'b0;
        end
        if (bind_axi[subch] || bind_coh[subch]) begin
          line_busy[subch][alloc[subch].rob_line]    <= 1'b1;
          line_present[subch][alloc[subch].rob_line] <= 1'b0;
          line_coh[subch][alloc[subch].rob_line]     <= bind_coh[subch];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (bind_axi[subch] || bind_coh[subch]) begin
        owner_tag[subch][alloc[subch].rob_line] <= alloc[subch].req.id;
      end
    end
  end

  // Register what the read ports hand out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid     <= '0;
      coh_out_valid <= 1'b0;
      free_pending  <= '0;
      error_valid   <= 1'b0;
    end else begin
      out_valid     <= release_grant;
      coh_out_valid <= coh_grant;
      free_pending  <= read_valid;
      error_valid   <= |(be_ret_valid & return_error);
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      out_no_line[port]    <= release_no_line[port];
      out_bank[port]       <= release_bank[port];
      out_copy[port]       <= release_copy[port];
      out_meta[port].id    <= release_id[port];
      out_meta[port].beats <= release_beats[port];
      out_meta[port].last  <= release_last[port];
      out_meta[port].resp  <= release_resp[port];
      out_meta[port].data  <= '0;
    end
    coh_out_bank        <= coh_bank;
    coh_out_forwarded   <= coh_head_entry.forwarded;
    coh_out_fwd_index   <= coh_head_entry.fwd_index;
    coh_out_tag         <= owner_tag[coh_bank][coh_line];
    coh_out_error       <= line_error[coh_bank][coh_line];
    free_pending_line   <= read_line;
    free_pending_source <= read_source;
  end

  // Drive the released lines
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      rline_valid[port] = out_valid[port];
      rline[port]       = out_meta[port];
      rline[port].data  = out_no_line[port] ? '0 : read_data[out_bank[port]][out_copy[port]];
    end
  end

  assign coh_line_valid = coh_out_valid;
  assign coh_line_tag = coh_out_tag;
  assign coh_line_data = coh_out_forwarded ? fwd_read_data[coh_out_bank] :
      read_data[coh_out_bank][0];
  assign coh_line_error = coh_out_error;

  assign free_valid = free_pending;
  assign free_line = free_pending_line;
  assign free_source = free_pending_source;

  assign empty = &ring_empty && line_busy == '0 && &fwd_empty && out_valid == '0 &&
      !coh_out_valid && free_pending == '0;

  // Assertions
`ifndef SYNTHESIS
  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_check
    return_to_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        be_ret_valid[subch] |-> be_ret[subch].tag[SubchIndex] == subch[0]);

    return_to_waiting_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        be_ret_valid[subch] |-> line_busy[subch][be_ret[subch].tag[RobLineWidth-1:0]] &&
        !line_present[subch][be_ret[subch].tag[RobLineWidth-1:0]]);

    forward_to_waiting_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        fwd_valid[subch] |-> line_busy[subch][fwd_line[subch]] &&
        !line_present[subch][fwd_line[subch]]);

    write_to_waiting_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[subch] |-> line_busy[subch][write_line[subch]] &&
        !line_present[subch][write_line[subch]]);

    bind_free_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bind_axi[subch] || bind_coh[subch]) |-> !line_busy[subch][alloc[subch].rob_line]);

    for (genvar copy = 0; copy < NumCopies; copy++) begin : g_copy
      read_present_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_valid[subch][copy] |-> line_busy[subch][read_line[subch][copy]] &&
          line_present[subch][read_line[subch][copy]]);

      read_not_written :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_valid[subch][copy] && write_valid[subch] |->
          read_line[subch][copy] != write_line[subch]);
    end

    no_double_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        &read_valid[subch] |-> read_line[subch][0] != read_line[subch][1]);

    logic [NumAxiPorts-1:0] fill_hits;

    for (genvar port = 0; port < NumAxiPorts; port++) begin : g_port
      assign fill_hits[port] = ring_fill_hit[port][subch];
    end

    write_fills_owner_slot :
    assert property (@(posedge clk) disable iff (!rst_n) write_valid[subch] |-> $countones(
        fill_hits
    ) == (line_coh[subch][write_line[subch]] ? 0 : 1));
  end

  // Count the cycles each coherent line waits with its data, in its bank or
  // in the forward buffer
  logic        [NumSubch-1:0][RobBankLines-1:0] coh_waiting;
  int unsigned                                  coh_wait    [NumSubch][RobBankLines];

  assign coh_waiting = line_busy & line_present & line_coh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        for (int line = 0; line < RobBankLines; line++) begin
          coh_wait[subch][line] <= 0;
        end
      end
    end else begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        for (int line = 0; line < RobBankLines; line++) begin
          coh_wait[subch][line] <= coh_waiting[subch][line] ? coh_wait[subch][line] + 1 : 0;
        end
      end
    end
  end

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_coh_check
    logic [RobBankLines-1:0] coh_held;

    assign coh_held = line_busy[subch] & line_coh[subch];

    coh_lines_within_credits :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        coh_held
    ) <= int'(Cfg.coh_credits));

    for (genvar line = 0; line < RobBankLines; line++) begin : g_line
      coh_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          coh_waiting[subch][line] |-> coh_wait[subch][line] < CohWaitLimit);
    end
  end

  coh_queue_holds_waiting_lines :
  assert property (@(posedge clk) disable iff (!rst_n) int'(coh_count) == $countones(coh_waiting));

  coh_head_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_count != '0 |-> coh_waiting[coh_bank][coh_line]);

  coh_hold_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_line_hold |=> !coh_line_hold [* CohHoldSpacing - 1]);
`endif

endmodule
