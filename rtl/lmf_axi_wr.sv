// AXI write side

module lmf_axi_wr
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter int unsigned Port = 0,
    parameter type axi_ax_t = lmf_pkg::axi_ax_t,
    parameter type axi_w_t = lmf_pkg::axi_w_t,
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

    // Control
    input logic      open,
    input logic      quiesce,
    input map_regs_t map_regs,

    // AXI4 write channels
    input  axi_ax_t aw,
    input  logic    awvalid,
    output logic    awready,
    input  axi_w_t  w,
    input  logic    wvalid,
    output logic    wready,
    output axi_b_t  b,
    output logic    bvalid,
    input  logic    bready,

    // Write line queue
    output logic      [NumSubch-1:0] wr_req_valid,
    output line_req_t                wr_req,
    input  logic      [NumSubch-1:0] wr_req_pop,

    // Admission results
    input alloc_t [NumSubch-1:0] alloc,

    // W beats to the write buffers
    output logic     [NumSubch-1:0] wbuf_wr_valid,
    output wbuf_wr_t [NumSubch-1:0] wbuf_wr,
    input  logic     [NumSubch-1:0] wbuf_wr_ready,

    // Status
    output logic                   busy,
    output logic                   split_error_valid,
    output error_e                 split_error_code,
    output logic   [AddrWidth-1:0] split_error_addr,
    output logic                   wlast_error,
    output logic   [AddrWidth-1:0] wlast_error_addr
);

  localparam int unsigned MaxBursts = int'(Cfg.burst_table_entries);
  localparam int unsigned OutstandingWidth = $clog2(MaxBursts + 1);
  localparam int unsigned BurstQueueDepth = 4;
  localparam int unsigned QueueDepth = int'(Cfg.write_queue_depth);
  localparam int unsigned LineListDepth = 2 * Cfg.write_queue_depth;
  localparam int unsigned BeatBufferDepth = int'(Cfg.w_buffer_beats);
  localparam int unsigned ResponseDepth = 8;
  localparam int unsigned LenWidth = 8;
  localparam int unsigned ListCountWidth = $clog2(LineListDepth + 1);
  localparam int unsigned SizeWidth = 3;

  typedef struct packed {
    logic    page_cross;
    axi_ax_t ax;
  } queued_burst_t;

  typedef struct packed {
    logic      subch;
    line_req_t req;
  } queued_line_t;

  // One entry per run in split order; the burst's last run carries its B
  typedef struct packed {
    logic                       drop;
    logic [BeatCountWidth-1:0]  beats;
    logic                       burst_last;
    logic [AxiIdWidth-1:0]      id;
    logic [1:0]                 resp;
    line_addr_t                 line;
    logic [LineOffsetWidth-1:0] offset;
    logic [SizeWidth-1:0]       size;
    logic [LineOffsetWidth-1:0] wrap_mask;
  } line_info_t;

  typedef struct packed {
    logic   subch;
    entry_t entry;
  } admitted_t;

  typedef struct packed {
    line_data_t data;
    line_mask_t strb;
    logic       last;
  } beat_t;

  logic          [OutstandingWidth-1:0] outstanding;
  logic                                 aw_fire;
  logic                                 b_fire;

  logic                                 burst_full;
  logic                                 burst_empty;
  axi_ax_t                              burst;
  queued_burst_t                        burst_in;
  queued_burst_t                        burst_head;
  logic                                 burst_done;

  line_addr_t                           run_line;
  logic          [ LineOffsetWidth-1:0] run_offset;
  logic          [  BeatCountWidth-1:0] run_beats;
  logic                                 run_last;
  logic                                 run_error;
  logic                                 run_partial;
  logic          [ LineOffsetWidth-1:0] run_wrap_mask;
  logic                                 advance;
  logic                                 run_subch;
  dram_addr_t                           run_dram;
  logic                                 run_beyond;
  logic                                 run_memory;
  logic                                 decode_seen;

  queued_line_t                         queued;
  queued_line_t                         queue_head;
  logic                                 queue_full;
  logic                                 queue_empty;

  line_info_t                           info;
  line_info_t                           info_head;
  logic                                 list_full;
  logic                                 list_empty;

  logic                                 len_full;
  logic                                 len_empty;
  logic          [        LenWidth-1:0] len_head;
  logic          [        LenWidth-1:0] w_len;
  logic          [        LenWidth-1:0] w_count;
  logic                                 w_fire;
  logic                                 w_burst_done;

  logic                                 beat_full;
  logic                                 beat_empty;
  beat_t                                beat_in;
  beat_t                                beat_head;

  logic          [        NumSubch-1:0] alloc_hit;
  admitted_t                            alloc_line;
  admitted_t                            admitted_head;
  admitted_t                            target;
  logic                                 admitted_empty;
  logic                                 admitted_full;
  logic          [  ListCountWidth-1:0] admitted_count;
  logic                                 admitted_push;
  logic                                 admitted_pop;
  logic                                 target_valid;

  logic          [  BeatCountWidth-1:0] steer_beat;
  logic          [ LineOffsetWidth-1:0] steer_offset_q;
  logic          [ LineOffsetWidth-1:0] steer_offset;
  logic          [ LineOffsetWidth-1:0] steer_size_mask;
  logic          [ LineOffsetWidth-1:0] steer_next_offset;
  line_mask_t                           steer_lanes;
  logic                                 wlast_reported;
  logic                                 line_end;
  logic                                 burst_end;
  logic                                 offer;
  logic                                 drop_go;
  logic                                 write_valid;
  logic                                 write_go;
  logic                                 beat_go;

  axi_b_t                               response;
  logic                                 response_full;
  logic                                 response_empty;

  // Accept AW
  assign awready = open && !quiesce && outstanding < OutstandingWidth'(MaxBursts) && !burst_full
      && !len_full;
  assign aw_fire = awvalid && awready;
  assign b_fire = bvalid && bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (aw_fire && !b_fire) begin
      outstanding <= outstanding + 1'b1;
    end else if (!aw_fire && b_fire) begin
      outstanding <= outstanding - 1'b1;
    end
  end

  // Check the page crossing as the burst is queued, off the split path
  assign burst_in.page_cross = crosses_page(aw.addr, aw.len, aw.size);
  assign burst_in.ax = aw;

  // Hold the head burst in a register, as it feeds the splitter and the map
  lmf_fifo_head #(
      .Depth (BurstQueueDepth),
      .data_t(queued_burst_t)
  ) u_burst_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_fire),
      .push_data(burst_in),
      .full     (burst_full),
      .pop      (burst_done),
      .pop_data (burst_head),
      .empty    (burst_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign burst = burst_head.ax;

  // Split and map the head burst
  lmf_axi_split #(
      .axi_ax_t(axi_ax_t)
  ) u_split (
      .clk             (clk),
      .rst_n           (rst_n),
      .burst_valid     (!burst_empty),
      .burst           (burst),
      .burst_page_cross(burst_head.page_cross),
      .run_line        (run_line),
      .run_offset      (run_offset),
      .run_beats       (run_beats),
      .run_last        (run_last),
      .run_error       (run_error),
      .run_partial     (run_partial),
      .run_wrap_mask   (run_wrap_mask),
      .advance         (advance)
  );

  lmf_addr_map u_addr_map (
      .clk     (clk),
      .rst_n   (rst_n),
      .map_regs(map_regs),
      .line    (run_line),
      .subch   (run_subch),
      .dram    (run_dram),
      .beyond  (run_beyond)
  );

  assign run_memory = !run_error && !run_beyond;
  // Stall on a full queue even when admission pops it this cycle, so that the
  // admission decision stays off the split path.
  assign advance = !burst_empty && !list_full && !(run_memory && queue_full);
  assign burst_done = advance && run_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_seen <= 1'b0;
    end else if (advance) begin
      decode_seen <= !run_last && (decode_seen || (run_beyond && !run_error));
    end
  end

  assign split_error_valid = advance && (run_error || (run_beyond && !decode_seen));
  assign split_error_code  = run_error ? ErrBurst : ErrDecode;
  assign split_error_addr  = run_error ? burst.addr : {run_line, run_offset};

  // Queue the line request
  always_comb begin
    queued = '0;
    queued.subch = run_subch;
    queued.req.line = run_line;
    queued.req.dram = run_dram;
    queued.req.write = 1'b1;
    queued.req.cls = ClassWr;
    queued.req.source = source_t'(Port);
    queued.req.id = burst.id;
    queued.req.slot = '0;
    queued.req.nonmod = !burst.cache[1];
    queued.req.partial = run_partial;
  end

  lmf_fifo #(
      .Depth (QueueDepth),
      .data_t(queued_line_t)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (advance && run_memory),
      .push_data(queued),
      .full     (queue_full),
      .pop      (|wr_req_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_head
    assign wr_req_valid[subch] = !queue_empty && queue_head.subch == subch;
  end

  assign wr_req = queue_head.req;

  // List every run for W steering, dropped runs included
  always_comb begin
    info.drop = !run_memory;
    info.beats = run_beats;
    info.burst_last = run_last;
    info.id = burst.id;
    info.line = run_line;
    info.offset = run_offset;
    info.size = burst.size;
    info.wrap_mask = run_wrap_mask;
    if (run_error) begin
      info.resp = RespSlvErr;
    end else if (decode_seen || run_beyond) begin
      info.resp = RespDecErr;
    end else begin
      info.resp = RespOkay;
    end
  end

  lmf_fifo #(
      .Depth (LineListDepth),
      .data_t(line_info_t)
  ) u_line_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (advance),
      .push_data(info),
      .full     (list_full),
      .pop      (beat_go && line_end),
      .pop_data (info_head),
      .empty    (list_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Accept W beats of accepted AWs in AW order
  lmf_fifo #(
      .Depth (MaxBursts),
      .data_t(logic [LenWidth-1:0])
  ) u_len_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_fire && !(len_empty && w_burst_done)),
      .push_data(aw.len),
      .full     (len_full),
      .pop      (w_burst_done && !len_empty),
      .pop_data (len_head),
      .empty    (len_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign w_len = len_empty ? aw.len : len_head;
  assign wready = (!len_empty || aw_fire) && !beat_full;
  assign w_fire = wvalid && wready;
  assign w_burst_done = w_fire && w_count == w_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_count <= '0;
    end else if (w_fire) begin
      w_count <= w_burst_done ? '0 : w_count + 1'b1;
    end
  end

  assign beat_in.data = w.data;
  assign beat_in.strb = w.strb;
  assign beat_in.last = w.last;

  lmf_fifo #(
      .Depth (BeatBufferDepth),
      .data_t(beat_t)
  ) u_beat_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (w_fire),
      .push_data(beat_in),
      .full     (beat_full),
      .pop      (beat_go),
      .pop_data (beat_head),
      .empty    (beat_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Keep admitted lines in order; the newest admission bypasses the list
  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_alloc
    assign alloc_hit[subch] = alloc[subch].valid && alloc[subch].req.write
        && alloc[subch].req.source == source_t'(Port);
  end

  always_comb begin
    alloc_line = '0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (alloc_hit[subch]) begin
        alloc_line.subch = subch[0];
        alloc_line.entry = alloc[subch].merged ? alloc[subch].target : alloc[subch].entry;
      end
    end
  end

  assign target_valid = !admitted_empty || (|alloc_hit);
  assign target = admitted_empty ? alloc_line : admitted_head;
  assign admitted_push = (|alloc_hit) && !(admitted_empty && write_go && line_end);
  assign admitted_pop = write_go && line_end && !admitted_empty;

  lmf_fifo #(
      .Depth (LineListDepth),
      .data_t(admitted_t)
  ) u_admitted (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (admitted_push),
      .push_data(alloc_line),
      .full     (admitted_full),
      .pop      (admitted_pop),
      .pop_data (admitted_head),
      .empty    (admitted_empty),
      .count    (admitted_count)
  );

  // Steer or drop the head beat
  assign line_end = steer_beat == info_head.beats - 1'b1;
  assign burst_end = line_end && info_head.burst_last;
  assign offer = !list_empty && !beat_empty && !(burst_end && response_full);
  assign drop_go = offer && info_head.drop;
  assign write_valid = offer && !info_head.drop && target_valid;
  assign write_go = write_valid && wbuf_wr_ready[target.subch];
  assign beat_go = drop_go || write_go;

  // Find the byte lanes of the head beat
  assign steer_offset = (steer_beat == '0) ? info_head.offset : steer_offset_q;
  assign steer_size_mask = LineOffsetWidth'((1 << info_head.size) - 1);
  assign steer_next_offset = (steer_offset & ~steer_size_mask) + (steer_size_mask + 1'b1);

  always_comb begin
    for (int lane = 0; lane < StrbWidth; lane++) begin
      steer_lanes[lane] = LineOffsetWidth'(lane) >= steer_offset &&
          LineOffsetWidth'(lane) <= (steer_offset | steer_size_mask);
    end
  end

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_steer
    assign wbuf_wr_valid[subch] = write_valid && target.subch == subch;

    always_comb begin
      wbuf_wr[subch] = '0;
      wbuf_wr[subch].entry = target.entry;
      wbuf_wr[subch].data = beat_head.data;
      wbuf_wr[subch].strb = beat_head.strb & steer_lanes;
      wbuf_wr[subch].last = line_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steer_beat <= '0;
      steer_offset_q <= '0;
    end else if (beat_go) begin
      steer_beat <= line_end ? '0 : steer_beat + 1'b1;
      steer_offset_q <= (steer_offset & ~info_head.wrap_mask) |
          (steer_next_offset & info_head.wrap_mask);
    end
  end

  // Check WLAST as the beat leaves, once per burst
  assign wlast_error = beat_go && !wlast_reported && (beat_head.last != burst_end);
  assign wlast_error_addr = {info_head.line, info_head.offset};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlast_reported <= 1'b0;
    end else if (beat_go) begin
      wlast_reported <= !burst_end && (wlast_reported || wlast_error);
    end
  end

  // Post B in AW order
  always_comb begin
    response = '0;
    response.id = info_head.id;
    response.resp = info_head.resp;
  end

  lmf_fifo #(
      .Depth (ResponseDepth),
      .data_t(axi_b_t)
  ) u_response_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (beat_go && burst_end),
      .push_data(response),
      .full     (response_full),
      .pop      (b_fire),
      .pop_data (b),
      .empty    (response_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign bvalid = !response_empty;

  assign busy   = outstanding != '0 || !burst_empty || !queue_empty || !list_empty || !beat_empty;

  // Assertions
`ifndef SYNTHESIS
  logic [ListCountWidth-1:0] memory_lines;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_lines <= '0;
    end else if (advance && run_memory && !(write_go && line_end)) begin
      memory_lines <= memory_lines + 1'b1;
    end else if (!(advance && run_memory) && write_go && line_end) begin
      memory_lines <= memory_lines - 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      aw
  ))
  else $error("lmf_axi_wr: AW changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(w))
  else $error("lmf_axi_wr: W changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(b))
  else $error("lmf_axi_wr: B changed while stalled");

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_wbuf_check
    assert property (@(posedge clk) disable iff (!rst_n)
        wbuf_wr_valid[subch] && !wbuf_wr_ready[subch]
        |=> wbuf_wr_valid[subch] && $stable(
        wbuf_wr[subch]
    ))
    else $error("lmf_axi_wr: write-buffer beat changed while stalled");

    assert property (@(posedge clk) disable iff (!rst_n)
        wbuf_wr_valid[subch] |-> (!admitted_empty && admitted_head.subch == subch)
        || (admitted_empty && alloc_hit[subch]))
    else $error("lmf_axi_wr: beat offered before its line was admitted");
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_hit))
  else $error("lmf_axi_wr: two write admissions of one port in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      |wr_req_pop |-> !queue_empty && (wr_req_pop & ~wr_req_valid) == '0)
  else $error("lmf_axi_wr: write queue popped from the wrong subchannel");

  assert property (@(posedge clk) disable iff (!rst_n) admitted_push |-> !admitted_full)
  else $error("lmf_axi_wr: admitted list overflow");

  assert property (@(posedge clk) disable iff (!rst_n) admitted_count <= memory_lines)
  else $error("lmf_axi_wr: more admitted lines than split lines awaiting data");

  assert property (@(posedge clk) disable iff (!rst_n) !list_empty |-> steer_beat < info_head.beats)
  else $error("lmf_axi_wr: beat count past its line");

  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OutstandingWidth'(MaxBursts))
  else $error("lmf_axi_wr: more than %0d bursts outstanding", MaxBursts);

  assert property (@(posedge clk) disable iff (!rst_n) !open |-> !awready)
  else $error("lmf_axi_wr: AW ready while closed");
`endif

endmodule
