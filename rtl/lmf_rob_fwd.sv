// ROB forward buffer

module lmf_rob_fwd
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    localparam int unsigned Depth = int'(Cfg.fwd_buffer_lines),
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                        push,
    input  rob_line_t                   push_line,
    input  line_data_t                  push_data,
    input  logic                        push_coh,
    output logic       [IndexWidth-1:0] push_index,

    input  logic       pop,
    output logic       head_valid,
    output rob_line_t  head_line,
    output line_data_t head_data,
    output logic       head_coh,
    output logic       head_taken,

    // Coherent lines are read in place and popped once taken
    input  logic                        take,
    input  logic       [IndexWidth-1:0] take_index,
    input  logic       [IndexWidth-1:0] read_index,
    output line_data_t                  read_data,

    output logic empty
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [IndexWidth-1:0] fwd_index_t;
  typedef logic [CountWidth-1:0] count_t;

  rob_line_t              entry_line  [Depth];
  line_data_t             entry_data  [Depth];
  logic       [Depth-1:0] entry_coh;
  logic       [Depth-1:0] entry_taken;
  fwd_index_t             head_index;
  fwd_index_t             write_index;
  count_t                 count;

  function automatic fwd_index_t advance(fwd_index_t index);
    return (int'(index) == Depth - 1) ? '0 : index + 1'b1;
  endfunction

  assign head_valid = count != '0;
  assign head_line  = entry_line[head_index];
  assign head_data  = entry_data[head_index];
  assign head_coh   = entry_coh[head_index];
  assign head_taken = entry_taken[head_index];
  assign push_index = write_index;
  assign read_data  = entry_data[read_index];
  assign empty      = !head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_index  <= '0;
      write_index <= '0;
      count       <= '0;
      entry_coh   <= '0;
      entry_taken <= '0;
    end else begin
      if (push) begin
        write_index              <= advance(write_index);
        entry_coh[write_index]   <= push_coh;
        entry_taken[write_index] <= 1'b0;
      end
      if (take) begin
        entry_taken[take_index] <= 1'b1;
      end
      if (pop) begin
        head_index <= advance(head_index);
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

  coherent_popped_once_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pop && head_coh |-> head_taken);

  take_waiting_coherent :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> entry_coh[take_index] && !entry_taken[take_index]);
`endif

endmodule
