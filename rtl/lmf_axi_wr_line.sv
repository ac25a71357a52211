// AXI write line buffers

module lmf_axi_wr_line
  import lmf_pkg::*;
#(
    parameter int unsigned Port = 0,
    parameter type axi_b_t = lmf_pkg::axi_b_t,
    parameter type line_req_t = lmf_pkg::line_req_t,
    parameter type alloc_t = lmf_pkg::alloc_t,
    parameter type wbuf_wr_t = lmf_pkg::wbuf_wr_t
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Oldest run that still takes beats, and where its next beat falls
    input logic                            run_valid,
    input logic                            run_subch,
    input line_req_t                       run_req,
    input logic                            run_drop,
    input logic                            run_burst_last,
    input logic      [                1:0] run_resp,
    input logic      [LineOffsetWidth-1:0] run_offset,
    input logic      [                2:0] run_size,
    input logic      [LineOffsetWidth-1:0] run_wrap_mask,
    input logic                            run_first,
    input logic                            run_end,

    // Oldest W beat
    input  logic       beat_valid,
    input  line_data_t beat_data,
    input  line_mask_t beat_strb,
    input  logic       beat_last,
    output logic       beat_take,

    // Complete lines toward admission
    output logic      [NumSubch-1:0] wr_req_valid,
    output line_req_t                wr_req,
    input  logic      [NumSubch-1:0] wr_req_pop,

    // Admission results
    input alloc_t [NumSubch-1:0] alloc,

    // Admitted lines to the write buffers
    output logic     [NumSubch-1:0] wbuf_wr_valid,
    output wbuf_wr_t [NumSubch-1:0] wbuf_wr,
    input  logic     [NumSubch-1:0] wbuf_wr_ready,

    // AXI4 write response
    output axi_b_t b,
    output logic   bvalid,
    input  logic   bready,

    // Status
    output logic                 busy,
    output logic                 wlast_error,
    output logic [AddrWidth-1:0] wlast_error_addr
);

  localparam int unsigned NumLines = 2;
  localparam int unsigned ResponseDepth = 8;
  localparam int unsigned ResponseCountWidth = $clog2(ResponseDepth + 1);
  localparam int unsigned ByteWidth = 8;

  typedef logic [$clog2(NumLines)-1:0] line_index_t;

  typedef struct packed {
    logic       subch;
    line_req_t  req;
    logic       drop;
    logic       burst_last;
    logic [1:0] resp;
  } line_info_t;

  line_info_t  [          NumLines-1:0] line_info;
  line_data_t  [          NumLines-1:0] line_data;
  line_mask_t  [          NumLines-1:0] line_mask;
  logic        [          NumLines-1:0] line_complete;
  line_index_t                          fill_index;
  line_index_t                          head_index;
  line_index_t                          written_index;
  line_info_t                           head_line;
  line_info_t                           written_line;

  logic        [   LineOffsetWidth-1:0] lane_offset_q;
  logic        [   LineOffsetWidth-1:0] lane_offset;
  logic        [   LineOffsetWidth-1:0] size_mask;
  logic        [   LineOffsetWidth-1:0] next_offset;
  line_mask_t                           lanes;
  line_mask_t                           beat_mask;
  logic                                 line_done;
  logic                                 burst_end;
  logic                                 collect;
  logic                                 wlast_reported;

  logic        [          NumSubch-1:0] alloc_hit;
  logic                                 offer;
  logic                                 popped;
  logic                                 drop_go;
  logic                                 line_leave;

  axi_b_t                               response;
  logic                                 response_push;
  logic                                 write_response;
  logic                                 response_room;
  logic                                 response_full;
  logic                                 response_empty;
  logic        [ResponseCountWidth-1:0] response_count;

  // Find the byte lanes of the head beat
  assign lane_offset = run_first ? run_offset : lane_offset_q;
  assign size_mask   = LineOffsetWidth'((1 << run_size) - 1);
  assign next_offset = (lane_offset & ~size_mask) + (size_mask + 1'b1);

  always_comb begin
    for (int lane = 0; lane < StrbWidth; lane++) begin
      lanes[lane] = LineOffsetWidth'(lane) >= lane_offset &&
          LineOffsetWidth'(lane) <= (lane_offset | size_mask);
    end
  end

  assign beat_mask = beat_strb & lanes;

  // Collect the head beat into the line being filled
  assign burst_end = run_end && run_burst_last;
  assign collect   = run_valid && beat_valid && !line_complete[fill_index];
  assign beat_take = collect;
  assign line_done = collect && run_end;

  always_ff @(posedge clk) begin
    if (collect) begin
      line_info[fill_index].subch <= run_subch;
      line_info[fill_index].req <= run_req;
      line_info[fill_index].drop <= run_drop;
      line_info[fill_index].burst_last <= run_burst_last;
      line_info[fill_index].resp <= run_resp;
      line_mask[fill_index] <= run_first ? beat_mask : line_mask[fill_index] | beat_mask;
      for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
        if (beat_mask[byte_index]) begin
          line_data[fill_index][byte_index*ByteWidth+:ByteWidth] <=
              beat_data[byte_index*ByteWidth+:ByteWidth];
        end
      end
    end
  end

  // Check WLAST as the beat is collected, once per burst
  assign wlast_error = collect && !wlast_reported && (beat_last != burst_end);
  assign wlast_error_addr = {run_req.line, run_offset};

  // Offer the oldest complete line, or let a dropped run leave. The last line
  // of a burst waits for room in the response queue, counting the response
  // of the line written in this cycle.
  assign head_line = line_info[head_index];
  assign response_room = response_count + ResponseCountWidth'(write_response)
      < ResponseCountWidth'(ResponseDepth);
  assign offer = line_complete[head_index] && !head_line.drop
      && (!head_line.burst_last || response_room);
  assign drop_go = line_complete[head_index] && head_line.drop
      && (!head_line.burst_last || (response_room && !write_response));

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_offer
    assign wr_req_valid[subch] = offer && head_line.subch == subch;
  end

  assign wr_req = head_line.req;
  assign popped = |wr_req_pop;
  assign line_leave = popped || drop_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_complete <= '0;
      fill_index <= '0;
      head_index <= '0;
      lane_offset_q <= '0;
      wlast_reported <= 1'b0;
    end else begin
      if (line_leave) begin
        line_complete[head_index] <= 1'b0;
        head_index <= head_index + 1'b1;
      end
      if (line_done) begin
        line_complete[fill_index] <= 1'b1;
        fill_index <= fill_index + 1'b1;
      end
      if (collect) begin
        lane_offset_q  <= (lane_offset & ~run_wrap_mask) | (next_offset & run_wrap_mask);
        wlast_reported <= !burst_end && (wlast_reported || wlast_error);
      end
    end
  end

  // Write the popped line in its alloc cycle. The pop advanced the head, so
  // the popped line is the one just behind it, and no beat is collected into
  // it before the edge that ends this cycle.
  assign written_index = head_index - 1'b1;
  assign written_line  = line_info[written_index];

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_write
    assign alloc_hit[subch] = alloc[subch].valid && alloc[subch].req.write
        && alloc[subch].req.source == source_t'(Port);
    assign wbuf_wr_valid[subch] = alloc_hit[subch];

    always_comb begin
      wbuf_wr[subch] = '0;
      wbuf_wr[subch].entry = alloc[subch].merged ? alloc[subch].target : alloc[subch].entry;
      wbuf_wr[subch].data = line_data[written_index];
      wbuf_wr[subch].strb = line_mask[written_index];
      wbuf_wr[subch].last = 1'b1;
    end
  end

  // Post B as a burst's last line is written or its last dropped run leaves
  assign write_response = (|alloc_hit) && written_line.burst_last;
  assign response_push  = write_response || (drop_go && head_line.burst_last);

  always_comb begin
    response = '0;
    if (write_response) begin
      response.id   = written_line.req.id;
      response.resp = written_line.resp;
    end else begin
      response.id   = head_line.req.id;
      response.resp = head_line.resp;
    end
  end

  lmf_fifo #(
      .Depth (ResponseDepth),
      .data_t(axi_b_t)
  ) u_response_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (response_push),
      .push_data(response),
      .full     (response_full),
      .pop      (bvalid && bready),
      .pop_data (b),
      .empty    (response_empty),
      .count    (response_count)
  );

  assign bvalid = !response_empty;
  assign busy   = (|line_complete) || (|alloc_hit) || !response_empty;

  // Assertions
`ifndef SYNTHESIS
  logic [NumSubch-1:0] popped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q <= '0;
    end else begin
      popped_q <= wr_req_pop;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(b))
  else $error("lmf_axi_wr_line: B changed while stalled");

  for (genvar line = 0; line < NumLines; line++) begin : g_line_check
    assert property (@(posedge clk) disable iff (!rst_n) line_complete[line] |=> $stable(
        line_data[line]
    ) && $stable(
        line_mask[line]
    ) && $stable(
        line_info[line]
    ))
    else $error("lmf_axi_wr_line: line %0d changed while held", line);
  end

  assert property (@(posedge clk) disable iff (!rst_n) offer && !popped |=> offer && $stable(
      wr_req_valid
  ) && $stable(
      wr_req
  ))
  else $error("lmf_axi_wr_line: offered line withdrawn before its pop");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      wr_req_pop
  ) && (wr_req_pop & ~wr_req_valid) == '0)
  else $error("lmf_axi_wr_line: pop of a line that was not offered");

  assert property (@(posedge clk) disable iff (!rst_n) wbuf_wr_valid == popped_q)
  else $error("lmf_axi_wr_line: line written outside the alloc cycle of its pop");

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_write_check
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_hit[subch] |-> written_line.subch == subch && !written_line.drop
        && alloc[subch].req.line == written_line.req.line
        && alloc[subch].req.id == written_line.req.id)
    else $error("lmf_axi_wr_line: alloc names another line than the one popped");
  end

  assert property (@(posedge clk) disable iff (!rst_n) (wbuf_wr_valid & ~wbuf_wr_ready) == '0)
  else $error("lmf_axi_wr_line: write buffer refused an admitted line");

  assert property (@(posedge clk) disable iff (!rst_n) popped && head_line.burst_last |=> write_response)
  else $error("lmf_axi_wr_line: last line of a burst written without its B");

  assert property (@(posedge clk) disable iff (!rst_n) response_push |-> !response_full)
  else $error("lmf_axi_wr_line: B lost on a full response queue");
`endif

endmodule
