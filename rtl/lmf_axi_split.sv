// AXI burst to line splitter

module lmf_axi_split
  import lmf_pkg::*;
#(
    parameter type axi_ax_t = lmf_pkg::axi_ax_t
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Burst at the head of the burst queue, held until its last run is taken
    input logic    burst_valid,
    input axi_ax_t burst,
    input logic    burst_page_cross,

    // Current run of beats in one line
    output line_addr_t                       run_line,
    output logic       [LineOffsetWidth-1:0] run_offset,
    output logic       [ BeatCountWidth-1:0] run_beats,
    output logic                             run_last,
    output logic                             run_error,
    output logic                             run_partial,
    output logic       [LineOffsetWidth-1:0] run_wrap_mask,
    input  logic                             advance
);

  localparam int unsigned SizeWidth = 3;
  localparam int unsigned LineBytesWidth = LineOffsetWidth + 1;
  localparam int unsigned WrapLinesWidth = 4;
  localparam logic [SizeWidth-1:0] LineSize = SizeWidth'(LineOffsetWidth);
  localparam logic [LineBytesWidth-1:0] LineBytes = LineBytesWidth'(1 << LineOffsetWidth);

  logic                             in_burst;
  line_addr_t                       line_q;
  logic       [ BeatCountWidth-1:0] remaining_q;

  logic       [ BeatCountWidth-1:0] burst_beats;
  logic       [LineOffsetWidth-1:0] size_mask;
  logic       [LineOffsetWidth-1:0] aligned_offset;
  logic                             size_error;
  logic                             wrap_error;
  logic                             incr_error;
  logic       [                2:0] wrap_beats_log;
  logic       [                3:0] wrap_bytes_log;
  logic                             small_wrap;
  logic       [ WrapLinesWidth-1:0] wrap_line_mask;

  line_addr_t                       current_line;
  logic       [LineOffsetWidth-1:0] current_offset;
  logic       [ BeatCountWidth-1:0] remaining;
  logic       [ LineBytesWidth-1:0] beats_to_line_end;
  line_addr_t                       next_line;
  logic       [ LineBytesWidth+7:0] run_bytes;

  // Decode the burst
  assign burst_beats = BeatCountWidth'(burst.len) + 1'b1;
  assign size_error = burst.size > LineSize;
  assign size_mask = LineOffsetWidth'((1 << burst.size) - 1);
  assign aligned_offset = burst.addr[LineOffsetWidth-1:0] & ~size_mask;

  always_comb begin
    case (burst.len)
      8'd1: wrap_beats_log = 3'd1;
      8'd3: wrap_beats_log = 3'd2;
      8'd7: wrap_beats_log = 3'd3;
      8'd15: wrap_beats_log = 3'd4;
      default: wrap_beats_log = 3'd0;
    endcase
  end

  assign wrap_bytes_log = 4'(wrap_beats_log) + 4'(burst.size);
  assign wrap_error = burst.burst == BurstWrap
      && (wrap_beats_log == 3'd0 || (burst.addr[LineOffsetWidth-1:0] & size_mask) != '0);
  assign incr_error = burst.burst == BurstIncr && burst_page_cross;
  assign small_wrap = burst.burst == BurstWrap && wrap_bytes_log <= 4'(LineOffsetWidth);
  assign wrap_line_mask = (burst.burst == BurstWrap && !small_wrap)
      ? WrapLinesWidth'((1 << (wrap_bytes_log - 4'(LineOffsetWidth))) - 1) : '0;

  // The reserved burst type is answered like FIXED
  assign run_error = burst.burst == BurstFixed || burst.burst == 2'b11 || size_error
      || wrap_error || incr_error;

  // Cut the current run at the line end
  assign current_line = in_burst ? line_q : burst.addr[AddrWidth-1:LineOffsetWidth];
  assign current_offset = in_burst ? '0 : aligned_offset;
  assign remaining = in_burst ? remaining_q : burst_beats;
  assign beats_to_line_end = (LineBytes - LineBytesWidth'(current_offset)) >> burst.size;

  always_comb begin
    if (run_error || small_wrap) begin
      run_beats = remaining;
    end else if (BeatCountWidth'(beats_to_line_end) < remaining) begin
      run_beats = BeatCountWidth'(beats_to_line_end);
    end else begin
      run_beats = remaining;
    end
  end

  assign run_line = current_line;
  assign run_offset = in_burst ? '0 : burst.addr[LineOffsetWidth-1:0];
  // Decide the last run from the line-end compare rather than from run_beats,
  // which keeps the select of run_beats off the path to the burst queue pop
  assign run_last = run_error || small_wrap || BeatCountWidth'(beats_to_line_end) >= remaining;

  // Beat offsets of a wrap inside one line stay within its container
  assign run_wrap_mask = small_wrap ? LineOffsetWidth'((1 << wrap_bytes_log) - 1) : '1;

  // Flag a run that leaves bytes of its line untouched
  assign run_bytes = (LineBytesWidth + 8)'(run_beats) << burst.size;
  assign run_partial = small_wrap ? wrap_bytes_log != 4'(LineOffsetWidth)
      : (run_offset != '0 || run_bytes != (LineBytesWidth + 8)'(LineBytes));

  // Step to the next line, wrapping inside the wrap container. A legal INCR
  // burst stays inside its 4 KB page, so only the low six line bits can change.
  always_comb begin
    next_line = current_line;
    if (wrap_line_mask != '0) begin
      next_line[WrapLinesWidth-1:0] = (current_line[WrapLinesWidth-1:0] & ~wrap_line_mask)
          | ((current_line[WrapLinesWidth-1:0] + 1'b1) & wrap_line_mask);
    end else begin
      next_line[LineOffsetWidth-1:0] = current_line[LineOffsetWidth-1:0] + 1'b1;
    end
  end

  // Hold progress through the burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_burst <= 1'b0;
      line_q <= '0;
      remaining_q <= '0;
    end else if (advance) begin
      in_burst <= !run_last;
      line_q <= next_line;
      remaining_q <= remaining - run_beats;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> burst_valid)
  else $error("lmf_axi_split: advance without a burst");

  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid |-> run_beats != '0 && run_beats <= remaining)
  else $error("lmf_axi_split: run of %0d beats with %0d left", run_beats, remaining);

  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid && !run_error && !small_wrap |-> (run_bytes + (LineBytesWidth + 8)'(current_offset))
      <= (LineBytesWidth + 8)'(LineBytes))
  else $error("lmf_axi_split: run leaves its line");

  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid |-> run_last == (run_beats == remaining))
  else $error("lmf_axi_split: last run flag differs from the beats left");

  assert property (@(posedge clk) disable iff (!rst_n) in_burst |-> burst_valid)
  else $error("lmf_axi_split: burst left the queue before its last run");

  assert property (@(posedge clk) disable iff (!rst_n) burst_valid && !advance |=> $stable(
      burst
  ) && $stable(
      in_burst
  ))
  else $error("lmf_axi_split: stalled burst changed");
`endif

endmodule
