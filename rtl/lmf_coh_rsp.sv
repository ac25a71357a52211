// Coherent responses

module lmf_coh_rsp
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter type coh_rsp_t = lmf_pkg::coh_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Read data from the ROB, taken in its cycle, and a hold for the next line
    input  logic                         line_valid,
    input  logic       [CohTagWidth-1:0] line_tag,
    input  line_data_t                   line_data,
    input  logic                         line_error,
    input  logic                         line_subch,
    output logic                         line_hold,

    // Answers without memory access
    input logic                   error_valid,
    input logic                   error_write,
    input logic [CohTagWidth-1:0] error_tag,
    input logic                   error_subch,

    // Acknowledgements of admitted writes, with the entry taken
    input logic   [NumSubch-1:0]                  ack_valid,
    input logic   [NumSubch-1:0][CohTagWidth-1:0] ack_tag,
    input entry_t [NumSubch-1:0]                  ack_entry,
    input logic   [NumSubch-1:0]                  ack_merged,

    // Response channel
    output logic     coh_rsp_valid,
    output coh_rsp_t coh_rsp,

    // Credit events
    output logic   [NumSubch-1:0]                  released,
    output logic   [NumSubch-1:0]                  ack_sent,
    output logic   [NumSubch-1:0][CohTagWidth-1:0] ack_sent_tag,
    output entry_t [NumSubch-1:0]                  ack_sent_entry,
    output logic   [NumSubch-1:0]                  ack_sent_merged,
    output logic                                   pending
);

  localparam int unsigned Credits = int'(Cfg.coh_credits);
  localparam int unsigned AllCredits = NumSubch * Credits;
  localparam int unsigned AckSources = NumSubch + 1;
  localparam int unsigned ErrorAckSource = NumSubch;
  localparam int unsigned SourceIndexWidth = $clog2(AckSources);
  localparam int unsigned AckWaitLimit = 8;
  localparam int unsigned AckWaitWidth = $clog2(AckWaitLimit + 1);

  typedef logic [CohTagWidth-1:0] tag_t;
  typedef logic [SourceIndexWidth-1:0] source_index_t;

  typedef struct packed {
    tag_t tag;
    logic subch;
  } answer_t;

  typedef struct packed {
    tag_t   tag;
    entry_t entry;
    logic   merged;
  } ack_item_t;

  answer_t                          error_item;
  logic                             error_read_push;
  logic                             error_read_pop;
  logic                             error_read_empty;
  logic                             error_read_full;
  answer_t                          error_read_head;
  logic                             error_ack_push;
  logic                             error_ack_pop;
  logic                             error_ack_empty;
  logic                             error_ack_full;
  answer_t                          error_ack_head;
  logic          [    NumSubch-1:0] ack_pop;
  logic          [    NumSubch-1:0] ack_empty;
  logic          [    NumSubch-1:0] ack_full;
  ack_item_t     [    NumSubch-1:0] ack_item;
  ack_item_t     [    NumSubch-1:0] ack_head;

  logic          [  AckSources-1:0] ack_ready;
  tag_t          [  AckSources-1:0] ack_source_tag;
  source_index_t                    ack_next;
  logic          [  AckSources-1:0] ack_grant;
  tag_t                             ack_grant_tag;
  logic          [AckWaitWidth-1:0] ack_wait;
  logic                             ack_urgent;
  logic                             send_line;
  logic                             send_error_read;
  logic                             send_ack;
  logic                             send_any;

  logic                             rsp_valid;
  coh_rsp_op_e                      rsp_op;
  tag_t                             rsp_tag;
  logic                             rsp_error;
  line_data_t                       rsp_data;

  function automatic source_index_t source_after(source_index_t base, int unsigned step);
    int unsigned source;
    source = int'(base) + step;
    if (source >= AckSources) begin
      source = source - AckSources;
    end
    return source_index_t'(source);
  endfunction

  // Queue answers without memory access, reads apart from writes
  assign error_item.tag   = error_tag;
  assign error_item.subch = error_subch;
  assign error_read_push  = error_valid && !error_write;
  assign error_ack_push   = error_valid && error_write;

  lmf_fifo #(
      .Depth (AllCredits),
      .data_t(answer_t)
  ) u_error_read (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (error_read_push),
      .push_data(error_item),
      .full     (error_read_full),
      .pop      (error_read_pop),
      .pop_data (error_read_head),
      .empty    (error_read_empty),
      // The fill count is not needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lmf_fifo #(
      .Depth (AllCredits),
      .data_t(answer_t)
  ) u_error_ack (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (error_ack_push),
      .push_data(error_item),
      .full     (error_ack_full),
      .pop      (error_ack_pop),
      .pop_data (error_ack_head),
      .empty    (error_ack_empty),
      // The fill count is not needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Queue acknowledgements per subchannel
  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_ack
    assign ack_item[subch].tag    = ack_tag[subch];
    assign ack_item[subch].entry  = ack_entry[subch];
    assign ack_item[subch].merged = ack_merged[subch];

    lmf_fifo #(
        .Depth (Credits),
        .data_t(ack_item_t)
    ) u_ack (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (ack_valid[subch]),
        .push_data(ack_item[subch]),
        .full     (ack_full[subch]),
        .pop      (ack_pop[subch]),
        .pop_data (ack_head[subch]),
        .empty    (ack_empty[subch]),
        // The fill count is not needed.
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // Acknowledgement sources take turns
  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      ack_ready[subch]      = !ack_empty[subch];
      ack_source_tag[subch] = ack_head[subch].tag;
    end
    ack_ready[ErrorAckSource]      = !error_ack_empty;
    ack_source_tag[ErrorAckSource] = error_ack_head.tag;
  end

  always_comb begin
    ack_grant = '0;
    for (int step = AckSources - 1; step >= 0; step--) begin
      for (int source = 0; source < AckSources; source++) begin
        if (source == int'(source_after(ack_next, step)) && ack_ready[source]) begin
          ack_grant = '0;
          ack_grant[source] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    ack_grant_tag = '0;
    for (int source = 0; source < AckSources; source++) begin
      if (ack_grant[source]) begin
        ack_grant_tag = ack_source_tag[source];
      end
    end
  end

  // Send ROB data first, except that an acknowledgement which has waited
  // AckWaitLimit cycles goes ahead of everything. The ROB line already on its
  // way cannot be refused, so the hold stops the line after it and the
  // acknowledgement takes that slot.
  assign ack_urgent      = ack_wait == AckWaitWidth'(AckWaitLimit);
  assign line_hold       = ack_urgent && line_valid;

  assign send_line       = line_valid;
  assign send_ack        = !line_valid && (ack_ready != '0) && (ack_urgent || error_read_empty);
  assign send_error_read = !line_valid && !error_read_empty && !send_ack;
  assign send_any        = send_line || send_error_read || send_ack;

  // Count the cycles an acknowledgement waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_wait <= '0;
    end else if (send_ack || ack_ready == '0) begin
      ack_wait <= '0;
    end else if (!ack_urgent) begin
      ack_wait <= ack_wait + 1'b1;
    end
  end

  assign error_read_pop = send_error_read;
  assign error_ack_pop  = send_ack && ack_grant[ErrorAckSource];

  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      ack_pop[subch] = send_ack && ack_grant[subch];
    end
  end

  // Advance the acknowledgement turn past the one sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_next <= '0;
    end else begin
      for (int source = 0; source < AckSources; source++) begin
        if (send_ack && ack_grant[source]) begin
          ack_next <= source_after(source_index_t'(source), 1);
        end
      end
    end
  end

  // Register the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_op    <= CohReadData;
      rsp_tag   <= '0;
      rsp_error <= 1'b0;
    end else begin
      rsp_valid <= send_any;
      if (send_line) begin
        rsp_op    <= CohReadData;
        rsp_tag   <= line_tag;
        rsp_error <= line_error;
      end else if (send_error_read) begin
        rsp_op    <= CohReadData;
        rsp_tag   <= error_read_head.tag;
        rsp_error <= 1'b1;
      end else if (send_ack) begin
        rsp_op    <= CohWriteAck;
        rsp_tag   <= ack_grant_tag;
        rsp_error <= ack_grant[ErrorAckSource];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_any) begin
      rsp_data <= send_line ? line_data : '0;
    end
  end

  always_comb begin
    coh_rsp       = '0;
    coh_rsp.op    = rsp_op;
    coh_rsp.tag   = rsp_tag;
    coh_rsp.data  = rsp_data;
    coh_rsp.error = rsp_error;
  end

  assign coh_rsp_valid = rsp_valid;

  // Report the credits this response frees
  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      released[subch] = (send_line && (line_subch == subch[0])) ||
          (send_error_read && (error_read_head.subch == subch[0])) ||
          (error_ack_pop && (error_ack_head.subch == subch[0]));
      ack_sent[subch] = ack_pop[subch];
      ack_sent_tag[subch] = ack_head[subch].tag;
      ack_sent_entry[subch] = ack_head[subch].entry;
      ack_sent_merged[subch] = ack_head[subch].merged;
    end
  end

  assign pending = !error_read_empty || !error_ack_empty || (ack_empty != '1) || rsp_valid;

  // Assertions
`ifndef SYNTHESIS
  a_error_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) error_read_push |-> !error_read_full)
  else $error("lmf_coh_rsp: error read queue overflow");

  a_error_ack_room :
  assert property (@(posedge clk) disable iff (!rst_n) error_ack_push |-> !error_ack_full)
  else $error("lmf_coh_rsp: error acknowledgement queue overflow");

  a_hold_stops_line :
  assert property (@(posedge clk) disable iff (!rst_n) line_hold |=> !line_valid)
  else $error("lmf_coh_rsp: ROB sent a line while held");

  a_line_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_valid |=> coh_rsp_valid && coh_rsp.op == CohReadData)
  else $error("lmf_coh_rsp: ROB line not sent in the next cycle");

  a_urgent_ack_sent :
  assert property (@(posedge clk) disable iff (!rst_n) ack_urgent && !line_valid |-> send_ack)
  else $error("lmf_coh_rsp: urgent acknowledgement not sent");

  a_ack_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ack_urgent |-> ##2 !ack_urgent)
  else $error("lmf_coh_rsp: acknowledgement held back past its bound");

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_ack_check
    a_ack_room :
    assert property (@(posedge clk) disable iff (!rst_n) ack_valid[subch] |-> !ack_full[subch])
    else $error("lmf_coh_rsp: acknowledgement queue %0d overflow", subch);
  end
`endif

endmodule
