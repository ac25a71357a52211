// ROB forward buffer

module lmf_rob_fwd
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic       push,
    input rob_line_t  push_line,
    input line_data_t push_data,

    input  logic       pop,
    output logic       head_valid,
    output rob_line_t  head_line,
    output line_data_t head_data,

    output logic empty
);

  localparam int unsigned Depth = int'(Cfg.fwd_buffer_lines);
  localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;

  rob_line_t  entry_line  [Depth];
  line_data_t entry_data  [Depth];
  index_t     read_index;
  index_t     write_index;
  count_t     count;

  function automatic index_t advance(index_t index);
    return (int'(index) == Depth - 1) ? '0 : index + 1'b1;
  endfunction

  assign head_valid = count != '0;
  assign head_line  = entry_line[read_index];
  assign head_data  = entry_data[read_index];
  assign empty      = !head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index  <= '0;
      write_index <= '0;
      count       <= '0;
    end else begin
      if (push) begin
        write_index <= advance(write_index);
      end
      if (pop) begin
        read_index <= advance(read_index);
      end
      count <= count + count_t'(push) - count_t'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_line[write_index] <= push_line;
      entry_data[write_index] <= push_data;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> int'(count) < Depth);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);
`endif

endmodule
