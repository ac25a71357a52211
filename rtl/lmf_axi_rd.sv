// AXI read side

module lmf_axi_rd
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter int unsigned Port = 0,
    parameter type axi_ax_t = lmf_pkg::axi_ax_t,
    parameter type axi_r_t = lmf_pkg::axi_r_t,
    parameter type line_req_t = lmf_pkg::line_req_t,
    parameter type ring_slot_t = lmf_pkg::ring_slot_t,
    parameter type rob_line_out_t = lmf_pkg::rob_line_out_t
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Control
    input logic            open,
    input logic            quiesce,
    input map_regs_t       map_regs,
    input logic      [3:0] rt_qos_level,

    // AXI4 read channels
    input  axi_ax_t ar,
    input  logic    arvalid,
    output logic    arready,
    output axi_r_t  r,
    output logic    rvalid,
    input  logic    rready,

    // Read line queues, one per subchannel
    output logic      [NumSubch-1:0] rd_req_valid,
    output line_req_t [NumSubch-1:0] rd_req,
    input  logic      [NumSubch-1:0] rd_req_pop,

    // Read order ring
    output logic       ring_push,
    output ring_slot_t ring_slot,
    input  slot_t      ring_next_slot,
    input  logic       ring_full,

    // Lines released by the ROB
    input  logic          rline_valid,
    input  rob_line_out_t rline,
    output logic          rline_credit,

    // Status
    output logic                   busy,
    output logic                   error_valid,
    output error_e                 error_code,
    output logic   [AddrWidth-1:0] error_addr
);

  localparam int unsigned MaxBursts = int'(Cfg.burst_table_entries);
  localparam int unsigned OutstandingWidth = $clog2(MaxBursts + 1);
  localparam int unsigned BurstQueueDepth = 4;
  localparam int unsigned QueueDepth = int'(Cfg.read_queue_depth);
  localparam int unsigned LineBufferDepth = int'(Cfg.r_buffer_lines);

  typedef struct packed {
    logic    page_cross;
    axi_ax_t ax;
  } queued_burst_t;

  logic          [OutstandingWidth-1:0] outstanding;
  logic                                 ar_fire;
  logic                                 r_fire;
  logic                                 burst_done;

  logic                                 burst_full;
  logic                                 burst_empty;
  axi_ax_t                              burst;
  queued_burst_t                        burst_in;
  queued_burst_t                        burst_head;

  line_addr_t                           run_line;
  logic          [ LineOffsetWidth-1:0] run_offset;
  logic          [  BeatCountWidth-1:0] run_beats;
  logic                                 run_last;
  logic                                 run_error;
  // Reads always fetch the whole line
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 run_partial;
  logic          [ LineOffsetWidth-1:0] run_wrap_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 advance;

  logic                                 run_subch;
  dram_addr_t                           run_dram;
  logic                                 run_beyond;
  logic                                 run_memory;
  logic                                 decode_reported;

  line_req_t                            request;
  logic          [        NumSubch-1:0] queue_push;
  logic          [        NumSubch-1:0] queue_full;
  logic          [        NumSubch-1:0] queue_empty;

  logic                                 line_full;
  logic                                 line_empty;
  rob_line_out_t                        line_head;
  logic          [  BeatCountWidth-1:0] beat;
  logic                                 beat_last;
  logic                                 line_done;

  // Accept AR
  assign arready = open && !quiesce && outstanding < OutstandingWidth'(MaxBursts) && !burst_full;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (ar_fire && !(r_fire && r.last)) begin
      outstanding <= outstanding + 1'b1;
    end else if (!ar_fire && r_fire && r.last) begin
      outstanding <= outstanding - 1'b1;
    end
  end

  // Check the page crossing as the burst is queued, off the split path
  assign burst_in.page_cross = crosses_page(ar.addr, ar.len, ar.size);
  assign burst_in.ax = ar;

  // Hold the head burst in a register, as it feeds the splitter and the map
  lmf_fifo_head #(
      .Depth (BurstQueueDepth),
      .data_t(queued_burst_t)
  ) u_burst_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_fire),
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
  // Every queued line holds a ring slot until after it leaves its queue, so a
  // queue as deep as the ring cannot be full while a slot is free. The
  // splitter waits only for the ring, and one subchannel's lines never hold
  // up the other's.
  assign advance = !burst_empty && !ring_full;
  assign burst_done = advance && run_last;

  // Build the line request
  always_comb begin
    request = '0;
    request.line = run_line;
    request.dram = run_dram;
    request.write = 1'b0;
    request.cls = (Cfg.qos_en && burst.qos >= rt_qos_level) ? ClassRt : ClassBe;
    request.source = source_t'(Port);
    request.id = burst.id;
    request.slot = ring_next_slot;
    request.nonmod = !burst.cache[1];
    request.partial = 1'b0;
  end

  // Take a ring slot for every run
  assign ring_push = advance;

  always_comb begin
    ring_slot = '0;
    ring_slot.id = burst.id;
    ring_slot.beats = run_beats;
    ring_slot.last = run_last;
    ring_slot.resp = run_error ? RespSlvErr : run_beyond ? RespDecErr : RespOkay;
    ring_slot.no_line = !run_memory;
  end

  // Refuse a read queue shallower than the ring
  if (QueueDepth < RingSlots) begin : g_queue_too_small
    $error("lmf_axi_rd: read queue of %0d lines is below %0d ring slots", QueueDepth, RingSlots);
  end

  // Queue lines per subchannel
  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_queue
    assign queue_push[subch] = advance && run_memory && run_subch == subch;

    // Register the head, because admission reads it on its longest path
    lmf_fifo_ram #(
        .Depth (QueueDepth),
        .data_t(line_req_t)
    ) u_read_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (queue_push[subch]),
        .push_data(request),
        .full     (queue_full[subch]),
        .pop      (rd_req_pop[subch]),
        .pop_data (rd_req[subch]),
        .empty    (queue_empty[subch]),
        /* verilator lint_off PINCONNECTEMPTY */
        // Occupancy is not needed here
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign rd_req_valid[subch] = !queue_empty[subch];
  end

  // Report a burst error, or the first line beyond capacity of a burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_reported <= 1'b0;
    end else if (advance) begin
      decode_reported <= !run_last && (decode_reported || (run_beyond && !run_error));
    end
  end

  assign error_valid = advance && (run_error || (run_beyond && !decode_reported));
  assign error_code  = run_error ? ErrBurst : ErrDecode;
  assign error_addr  = run_error ? burst.addr : {run_line, run_offset};

  // Buffer released lines
  lmf_fifo #(
      .Depth (LineBufferDepth),
      .data_t(rob_line_out_t)
  ) u_line_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rline_valid),
      .push_data(rline),
      .full     (line_full),
      .pop      (line_done),
      .pop_data (line_head),
      .empty    (line_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Send the head line beat by beat
  assign beat_last = beat == line_head.beats - 1'b1;
  assign line_done = r_fire && beat_last;
  assign rvalid = !line_empty;

  always_comb begin
    r = '0;
    r.id = line_head.id;
    r.data = line_head.data;
    r.resp = line_head.resp;
    r.last = beat_last && line_head.last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
      rline_credit <= 1'b0;
    end else begin
      rline_credit <= line_done;
      if (line_done) begin
        beat <= '0;
      end else if (r_fire) begin
        beat <= beat + 1'b1;
      end
    end
  end

  assign busy = outstanding != '0 || !burst_empty || !(&queue_empty) || !line_empty;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      ar
  ))
  else $error("lmf_axi_rd: AR changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(r))
  else $error("lmf_axi_rd: R changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) ring_push |-> !ring_full)
  else $error("lmf_axi_rd: ring push while full");

  assert property (@(posedge clk) disable iff (!rst_n) (queue_push & queue_full) == '0)
  else $error("lmf_axi_rd: read queue full while the ring had a free slot");

  assert property (@(posedge clk) disable iff (!rst_n) rline_valid |-> !line_full)
  else $error("lmf_axi_rd: ROB sent a line without a credit");

  assert property (@(posedge clk) disable iff (!rst_n) rline_valid |-> rline.beats != '0)
  else $error("lmf_axi_rd: line with no beats");

  assert property (@(posedge clk) disable iff (!rst_n)
      ring_push |-> ring_slot.beats != '0 && ring_slot.beats <= BeatCountWidth'(256))
  else $error("lmf_axi_rd: ring slot beat count out of range");

  assert property (@(posedge clk) disable iff (!rst_n) !line_empty |-> beat < line_head.beats)
  else $error("lmf_axi_rd: beat count past its line");

  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OutstandingWidth'(MaxBursts))
  else $error("lmf_axi_rd: more than %0d bursts outstanding", MaxBursts);

  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && r.last |-> outstanding != '0 || ar_fire)
  else $error("lmf_axi_rd: RLAST without an outstanding burst");

  assert property (@(posedge clk) disable iff (!rst_n) !open |-> !arready)
  else $error("lmf_axi_rd: AR ready while closed");
`endif

endmodule
