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

    // Complete write lines toward admission
    output logic      [NumSubch-1:0] wr_req_valid,
    output line_req_t                wr_req,
    input  logic      [NumSubch-1:0] wr_req_pop,

    // Admission results
    input alloc_t [NumSubch-1:0] alloc,

    // Admitted lines to the write buffers
    output logic     [NumSubch-1:0] wbuf_wr_valid,
    output wbuf_wr_t [NumSubch-1:0] wbuf_wr,
    input  logic     [NumSubch-1:0] wbuf_wr_ready,

    // Status
    output logic                   busy,
    output logic                   wdata_pending,
    output logic                   split_error_valid,
    output error_e                 split_error_code,
    output logic   [AddrWidth-1:0] split_error_addr,
    output logic                   wlast_error,
    output logic   [AddrWidth-1:0] wlast_error_addr
);

  localparam int unsigned MaxBursts = int'(Cfg.burst_table_entries);
  localparam int unsigned OutstandingWidth = $clog2(MaxBursts + 1);
  localparam int unsigned BurstQueueDepth = 4;
  localparam int unsigned RunListDepth = 2 * Cfg.write_queue_depth;
  localparam int unsigned BeatBufferDepth = int'(Cfg.w_buffer_beats);
  localparam int unsigned LenWidth = 8;
  localparam int unsigned SizeWidth = 3;

  typedef struct packed {
    logic    page_cross;
    axi_ax_t ax;
  } queued_burst_t;

  // One entry per run in split order, dropped runs included
  typedef struct packed {
    logic                       subch;
    line_req_t                  req;
    logic                       drop;
    logic [BeatCountWidth-1:0]  beats;
    logic                       burst_last;
    logic [1:0]                 resp;
    logic [LineOffsetWidth-1:0] offset;
    logic [SizeWidth-1:0]       size;
    logic [LineOffsetWidth-1:0] wrap_mask;
  } run_t;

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

  run_t                                 run_in;
  run_t                                 run_head;
  logic                                 run_head_valid;
  run_t                                 tail_head;
  logic                                 tail_full;
  logic                                 tail_empty;
  logic                                 head_open;
  logic                                 head_end;
  logic                                 head_done;
  logic                                 bypass_done;
  run_t                                 collect_run;
  logic                                 collect_run_valid;
  logic          [  BeatCountWidth-1:0] beat_count;
  logic                                 run_first;
  logic                                 run_end;

  logic                                 len_full;
  logic                                 len_empty;
  logic          [        LenWidth-1:0] len_head;
  logic          [        LenWidth-1:0] w_len;
  logic          [        LenWidth-1:0] w_count;
  logic                                 w_fire;
  logic                                 w_burst_done;

  logic                                 beat_full;
  logic                                 beat_empty;
  logic                                 beat_take;
  beat_t                                beat_in;
  beat_t                                beat_head;
  logic                                 line_busy;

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
  assign advance = !burst_empty && !tail_full;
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

  // Describe the run
  always_comb begin
    run_in = '0;
    run_in.subch = run_subch;
    run_in.req.line = run_line;
    run_in.req.dram = run_dram;
    run_in.req.write = 1'b1;
    run_in.req.cls = ClassWr;
    run_in.req.source = source_t'(Port);
    run_in.req.id = burst.id;
    run_in.req.nonmod = !burst.cache[1];
    run_in.req.partial = run_partial;
    run_in.drop = !run_memory;
    run_in.beats = run_beats;
    run_in.burst_last = run_last;
    run_in.offset = run_offset;
    run_in.size = burst.size;
    run_in.wrap_mask = run_wrap_mask;
    if (run_error) begin
      run_in.resp = RespSlvErr;
    end else if (decode_seen || run_beyond) begin
      run_in.resp = RespDecErr;
    end else begin
      run_in.resp = RespOkay;
    end
  end

  // List the runs that still wait for beats, the oldest in a register
  lmf_fifo #(
      .Depth (RunListDepth),
      .data_t(run_t)
  ) u_run_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (advance && !(head_open && tail_empty)),
      .push_data(run_in),
      .full     (tail_full),
      .pop      (head_done && !tail_empty),
      .pop_data (tail_head),
      .empty    (tail_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Collect from the run being split while the list is empty, so that the
  // only beat of a write that comes with its AW completes its line in the
  // split cycle. The head register is loaded on every advance into an empty
  // list, and only its valid bit waits for the late end-of-run decision.
  assign collect_run_valid = run_head_valid || advance;
  assign collect_run = run_head_valid ? run_head : run_in;
  assign run_first = beat_count == '0;
  assign head_end = beat_count == run_head.beats - 1'b1;
  assign run_end = run_head_valid ? head_end : run_in.beats == BeatCountWidth'(1);
  assign head_done = run_head_valid && beat_take && head_end;
  assign bypass_done = !run_head_valid && beat_take && run_end;
  assign head_open = !run_head_valid || head_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_head_valid <= 1'b0;
      beat_count <= '0;
    end else begin
      if (head_open) begin
        run_head_valid <= !tail_empty || (advance && !bypass_done);
      end
      if (beat_take) begin
        beat_count <= run_end ? '0 : beat_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_open && !tail_empty) begin
      run_head <= tail_head;
    end else if (head_open && advance) begin
      run_head <= run_in;
    end
  end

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

  // Flag an accepted AW whose W beats have not all arrived
  assign wdata_pending = !len_empty;

  assign beat_in.data  = w.data;
  assign beat_in.strb  = w.strb;
  assign beat_in.last  = w.last;

  lmf_fifo #(
      .Depth (BeatBufferDepth),
      .data_t(beat_t)
  ) u_beat_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (w_fire),
      .push_data(beat_in),
      .full     (beat_full),
      .pop      (beat_take),
      .pop_data (beat_head),
      .empty    (beat_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Collect the beats into lines, offer them and answer B
  lmf_axi_wr_line #(
      .Port      (Port),
      .axi_b_t   (axi_b_t),
      .line_req_t(line_req_t),
      .alloc_t   (alloc_t),
      .wbuf_wr_t (wbuf_wr_t)
  ) u_line (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_valid       (collect_run_valid),
      .run_subch       (collect_run.subch),
      .run_req         (collect_run.req),
      .run_drop        (collect_run.drop),
      .run_burst_last  (collect_run.burst_last),
      .run_resp        (collect_run.resp),
      .run_offset      (collect_run.offset),
      .run_size        (collect_run.size),
      .run_wrap_mask   (collect_run.wrap_mask),
      .run_first       (run_first),
      .run_end         (run_end),
      .beat_valid      (!beat_empty),
      .beat_data       (beat_head.data),
      .beat_strb       (beat_head.strb),
      .beat_last       (beat_head.last),
      .beat_take       (beat_take),
      .wr_req_valid    (wr_req_valid),
      .wr_req          (wr_req),
      .wr_req_pop      (wr_req_pop),
      .alloc           (alloc),
      .wbuf_wr_valid   (wbuf_wr_valid),
      .wbuf_wr         (wbuf_wr),
      .wbuf_wr_ready   (wbuf_wr_ready),
      .b               (b),
      .bvalid          (bvalid),
      .bready          (bready),
      .busy            (line_busy),
      .wlast_error     (wlast_error),
      .wlast_error_addr(wlast_error_addr)
  );

  assign busy = outstanding != '0 || !burst_empty || run_head_valid || !beat_empty || line_busy;

  // Assertions
`ifndef SYNTHESIS
  logic [AxiIdWidth-1:0] aw_ids[MaxBursts];
  int unsigned aw_index;
  int unsigned b_index;

  // Keep the ID of every outstanding AW to check the order of B
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_index <= 0;
      b_index  <= 0;
    end else begin
      if (aw_fire) begin
        aw_ids[aw_index] <= aw.id;
        aw_index <= (aw_index + 1) % MaxBursts;
      end
      if (b_fire) begin
        b_index <= (b_index + 1) % MaxBursts;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      aw
  ))
  else $error("lmf_axi_wr: AW changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(w))
  else $error("lmf_axi_wr: W changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> outstanding != '0)
  else $error("lmf_axi_wr: B without an outstanding write");

  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b.id == aw_ids[b_index])
  else $error("lmf_axi_wr: B for ID %0h out of AW order", b.id);

  assert property (@(posedge clk) disable iff (!rst_n) !tail_empty |-> run_head_valid)
  else $error("lmf_axi_wr: runs listed behind an empty head");

  assert property (@(posedge clk) disable iff (!rst_n)
      collect_run_valid |-> beat_count < collect_run.beats)
  else $error("lmf_axi_wr: beat count past its run");

  assert property (@(posedge clk) disable iff (!rst_n) !run_head_valid |-> beat_count == '0)
  else $error("lmf_axi_wr: run started without being listed");

  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OutstandingWidth'(MaxBursts))
  else $error("lmf_axi_wr: more than %0d bursts outstanding", MaxBursts);

  assert property (@(posedge clk) disable iff (!rst_n) !open || quiesce |-> !awready)
  else $error("lmf_axi_wr: AW ready while closed or quiesced");

  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !wdata_pending && !bvalid)
  else $error("lmf_axi_wr: idle while a write is outstanding");
`endif

endmodule
