// Coherent port

module lmf_coh_port
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter type coh_req_t = lmf_pkg::coh_req_t,
    parameter type coh_rsp_t = lmf_pkg::coh_rsp_t,
    parameter type line_req_t = lmf_pkg::line_req_t,
    parameter type alloc_t = lmf_pkg::alloc_t,
    parameter type wbuf_wr_t = lmf_pkg::wbuf_wr_t,
    parameter type pick_t = lmf_pkg::pick_t
) (
    input logic clk,
    // The assertions use the reset as their disable term.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic      open,
    input logic      quiesce,
    input map_regs_t map_regs,

    // Home node
    input  logic                    coh_req_valid,
    input  coh_req_t                coh_req,
    output logic     [NumSubch-1:0] coh_credit_grant,
    input  logic     [NumSubch-1:0] coh_credit_return,
    output logic                    coh_quiesce_req,
    output logic                    coh_rsp_valid,
    output coh_rsp_t                coh_rsp,

    // Admission
    output logic      [NumSubch-1:0] req_valid,
    output line_req_t [NumSubch-1:0] req,
    input  logic      [NumSubch-1:0] req_pop,
    // Only coherent admissions and their entry, merge and tag are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  alloc_t    [NumSubch-1:0] alloc,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write buffers
    output logic     [NumSubch-1:0] wbuf_wr_valid,
    output wbuf_wr_t [NumSubch-1:0] wbuf_wr,
    // Ready is only checked, because the coherent writer is always served first.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [NumSubch-1:0] wbuf_wr_ready,
    /* verilator lint_on UNUSEDSIGNAL */

    // Registered picks; only the entry and its kind are used
    /* verilator lint_off UNUSEDSIGNAL */
    input pick_t [NumSubch-1:0] pick,
    /* verilator lint_on UNUSEDSIGNAL */

    // Coherent read data from the ROB
    input  logic                         line_valid,
    input  logic       [CohTagWidth-1:0] line_tag,
    input  line_data_t                   line_data,
    input  logic                         line_error,
    output logic                         line_hold,

    // Status
    output logic       credits_home,
    output logic       busy,
    output logic       credit_error,
    output line_addr_t credit_error_line,
    output logic       decode_error,
    output line_addr_t decode_error_line
);

  localparam int unsigned QueueDepth = int'(Cfg.coh_queue_depth);
  localparam int unsigned TagCount = 2 ** CohTagWidth;

  typedef logic [CohTagWidth-1:0] tag_t;

  typedef struct packed {
    line_req_t  req;
    line_data_t data;
    line_mask_t mask;
  } queue_item_t;

  // Sampled home node signals
  logic                                        sample_valid;
  coh_req_t                                    sample_req;
  logic        [NumSubch-1:0]                  sample_return;
  logic        [NumSubch-1:0]                  sample_grant;

  // Mapping and credit check
  logic                                        map_subch;
  dram_addr_t                                  map_dram;
  logic                                        map_beyond;
  logic                                        sample_write;
  logic        [NumSubch-1:0]                  subch_request;
  logic        [NumSubch-1:0]                  subch_accept;
  logic        [NumSubch-1:0]                  subch_error;
  logic                                        accepted;
  queue_item_t                                 item;

  // Queues toward admission
  logic        [NumSubch-1:0]                  queue_push;
  logic        [NumSubch-1:0]                  queue_full;
  logic        [NumSubch-1:0]                  queue_empty;
  queue_item_t [NumSubch-1:0]                  queue_head;

  // Write data at admission
  line_data_t  [NumSubch-1:0]                  beat_data;
  line_mask_t  [NumSubch-1:0]                  beat_mask;
  logic        [NumSubch-1:0]                  coh_alloc;
  logic        [NumSubch-1:0]                  coh_alloc_write;
  logic        [NumSubch-1:0][PoolEntries-1:0] write_entry;
  logic        [NumSubch-1:0]                  merge_freed;
  logic        [NumSubch-1:0]                  pick_freed;
  logic        [NumSubch-1:0][            1:0] entries_freed;

  // Responses and credits
  logic        [TagCount-1:0]                  read_subch;
  logic                                        error_valid;
  logic        [NumSubch-1:0]                  ack_valid;
  tag_t        [NumSubch-1:0]                  ack_tag;
  logic        [NumSubch-1:0]                  released;
  logic        [NumSubch-1:0]                  ack_sent;
  logic                                        rsp_pending;
  logic        [NumSubch-1:0]                  all_held;
  logic        [NumSubch-1:0]                  outstanding;

  // Sample the home node. The request is mapped and checked one cycle later,
  // so the grants seen by the home node are delayed with it to count credits
  // exactly as the home node held them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid  <= 1'b0;
      sample_return <= '0;
      sample_grant  <= '0;
    end else begin
      sample_valid  <= coh_req_valid;
      sample_return <= coh_credit_return;
      sample_grant  <= coh_credit_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (coh_req_valid) begin
      sample_req <= coh_req;
    end
  end

  // Map the line
  lmf_addr_map u_map (
      .clk     (clk),
      .rst_n   (rst_n),
      .map_regs(map_regs),
      .line    (sample_req.line),
      .subch   (map_subch),
      .dram    (map_dram),
      .beyond  (map_beyond)
  );

  assign sample_write = sample_req.op != CohReadLine;

  // Check and count credits per subchannel
  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_credit
    assign subch_request[subch] = sample_valid && (map_subch == subch[0]);

    lmf_coh_credit #(
        .Cfg(Cfg)
    ) u_credit (
        .clk           (clk),
        .rst_n         (rst_n),
        .open          (open),
        .quiesce       (quiesce),
        .request       (subch_request[subch]),
        .credit_return (sample_return[subch]),
        .grant_seen    (sample_grant[subch]),
        .accept        (subch_accept[subch]),
        .protocol_error(subch_error[subch]),
        .grant         (coh_credit_grant[subch]),
        .entries_freed (entries_freed[subch]),
        .ack_sent      (ack_sent[subch]),
        .released      (released[subch]),
        .all_held      (all_held[subch]),
        .outstanding   (outstanding[subch])
    );
  end

  assign accepted = subch_accept != '0;

  // Build the line request
  always_comb begin
    item             = '0;
    item.req.line    = sample_req.line;
    item.req.dram    = map_dram;
    item.req.write   = sample_write;
    item.req.cls     = ClassCoh;
    item.req.source  = SourceCoh;
    item.req.id      = sample_req.tag;
    item.req.partial = sample_req.op == CohWritePartial;
    item.data        = sample_req.data;
    item.mask        = (sample_req.op == CohWriteFull) ? '1 : sample_req.mask;
  end

  // Queue requests within capacity toward admission
  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_queue
    assign queue_push[subch] = subch_accept[subch] && !map_beyond;

    lmf_fifo #(
        .Depth (QueueDepth),
        .data_t(queue_item_t)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (queue_push[subch]),
        .push_data(item),
        .full     (queue_full[subch]),
        .pop      (req_pop[subch]),
        .pop_data (queue_head[subch]),
        .empty    (queue_empty[subch]),
        // The fill count is not needed.
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign req_valid[subch] = !queue_empty[subch];
    assign req[subch]       = queue_head[subch].req;
  end

  // Keep the read's subchannel for its data
  always_ff @(posedge clk) begin
    if (accepted && !sample_write && !map_beyond) begin
      read_subch[sample_req.tag] <= map_subch;
    end
  end

  // Hold a write's data from admission until its allocation
  always_ff @(posedge clk) begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (req_pop[subch] && queue_head[subch].req.write) begin
        beat_data[subch] <= queue_head[subch].data;
        beat_mask[subch] <= queue_head[subch].mask;
      end
    end
  end

  // Write the data at allocation, into the merge target for a merged write
  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      coh_alloc[subch] = alloc[subch].valid && (alloc[subch].req.source == SourceCoh);
      coh_alloc_write[subch] = coh_alloc[subch] && alloc[subch].req.write;
      wbuf_wr_valid[subch] = coh_alloc_write[subch];
      wbuf_wr[subch] = '0;
      wbuf_wr[subch].entry = alloc[subch].merged ? alloc[subch].target : alloc[subch].entry;
      wbuf_wr[subch].data = beat_data[subch];
      wbuf_wr[subch].strb = beat_mask[subch];
      wbuf_wr[subch].last = 1'b1;
    end
  end

  // Track the entries that hold coherent writes
  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      merge_freed[subch] = coh_alloc_write[subch] && alloc[subch].merged;
      pick_freed[subch] = pick[subch].valid && write_entry[subch][pick[subch].entry];
      entries_freed[subch] = 2'(merge_freed[subch]) + 2'(pick_freed[subch]);
      ack_valid[subch] = coh_alloc_write[subch];
      ack_tag[subch] = tag_t'(alloc[subch].req.id);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_entry <= '0;
    end else begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        if (pick_freed[subch]) begin
          write_entry[subch][pick[subch].entry] <= 1'b0;
        end
        if (coh_alloc_write[subch] && !alloc[subch].merged) begin
          write_entry[subch][alloc[subch].entry] <= 1'b1;
        end
      end
    end
  end

  // Answer requests beyond capacity at once
  assign error_valid = accepted && map_beyond;

  lmf_coh_rsp #(
      .Cfg(Cfg),
      .coh_rsp_t(coh_rsp_t)
  ) u_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .line_valid   (line_valid),
      .line_tag     (line_tag),
      .line_data    (line_data),
      .line_error   (line_error),
      .line_subch   (read_subch[line_tag]),
      .line_hold    (line_hold),
      .error_valid  (error_valid),
      .error_write  (sample_write),
      .error_tag    (sample_req.tag),
      .error_subch  (map_subch),
      .ack_valid    (ack_valid),
      .ack_tag      (ack_tag),
      .coh_rsp_valid(coh_rsp_valid),
      .coh_rsp      (coh_rsp),
      .released     (released),
      .ack_sent     (ack_sent),
      .pending      (rsp_pending)
  );

  // Report errors with the request's line, zero for a bad credit return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_error <= 1'b0;
      credit_error_line <= '0;
      decode_error <= 1'b0;
      decode_error_line <= '0;
    end else begin
      credit_error <= subch_error != '0;
      credit_error_line <= (subch_request & ~subch_accept) != '0 ? sample_req.line : '0;
      decode_error <= error_valid;
      decode_error_line <= sample_req.line;
    end
  end

  assign coh_quiesce_req = quiesce;
  assign credits_home    = &all_held;
  assign busy            = sample_valid || (outstanding != '0) || rsp_pending;

  // Assertions
`ifndef SYNTHESIS
  logic [TagCount-1:0] tag_open;
  logic [TagCount-1:0] tag_write;
  logic [NumSubch-1:0] popped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_open  <= '0;
      tag_write <= '0;
      popped    <= '0;
    end else begin
      popped <= req_pop;
      if (coh_rsp_valid) begin
        tag_open[coh_rsp.tag] <= 1'b0;
      end
      if (accepted) begin
        tag_open[sample_req.tag]  <= 1'b1;
        tag_write[sample_req.tag] <= sample_write;
      end
    end
  end

  a_legal_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_req_valid |-> coh_req.op inside {CohReadLine, CohWriteFull, CohWritePartial})
  else $error("lmf_coh_port: request with op %0d", coh_req.op);

  a_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> !tag_open[sample_req.tag])
  else $error("lmf_coh_port: tag %0h arrived while outstanding", sample_req.tag);

  a_response_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) coh_rsp_valid |-> tag_open[coh_rsp.tag])
  else $error("lmf_coh_port: response for tag %0h that is not outstanding", coh_rsp.tag);

  a_response_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_rsp_valid |-> (coh_rsp.op == CohWriteAck) == tag_write[coh_rsp.tag])
  else $error("lmf_coh_port: wrong response kind for tag %0h", coh_rsp.tag);

  a_line_outstanding_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_valid |-> tag_open[line_tag] && !tag_write[line_tag])
  else $error("lmf_coh_port: ROB data for tag %0h that is no outstanding read", line_tag);

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_check
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) queue_push[subch] |-> !queue_full[subch])
    else $error("lmf_coh_port: queue of subchannel %0d overflows", subch);

    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) req_pop[subch] |-> req_valid[subch])
    else $error("lmf_coh_port: subchannel %0d popped an empty queue", subch);

    a_alloc_after_pop :
    assert property (@(posedge clk) disable iff (!rst_n) coh_alloc[subch] == popped[subch])
    else $error("lmf_coh_port: subchannel %0d allocation does not follow its pop", subch);

    a_wbuf_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        wbuf_wr_valid[subch] |-> wbuf_wr_ready[subch])
    else $error("lmf_coh_port: subchannel %0d write buffer refused coherent data", subch);

    a_fresh_write_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        coh_alloc_write[subch] && !alloc[subch].merged |-> !write_entry[subch][alloc[subch].entry])
    else
      $error("lmf_coh_port: subchannel %0d entry %0d allocated twice", subch, alloc[subch].entry);

    a_write_picked_as_write :
    assert property (@(posedge clk) disable iff (!rst_n) pick_freed[subch] |-> pick[subch].write)
    else $error("lmf_coh_port: subchannel %0d coherent write entry picked as a read", subch);
  end
`endif

endmodule
