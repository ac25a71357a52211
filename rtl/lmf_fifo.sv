// Flop FIFO

module lmf_fifo #(
    parameter int unsigned Depth = 4,
    parameter type data_t = logic,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic  push,
    input  data_t push_data,
    output logic  full,

    input  logic  pop,
    output data_t pop_data,
    output logic  empty,

    output logic [CountWidth-1:0] count
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  data_t                storage   [Depth];
  logic  [PtrWidth-1:0] write_ptr;
  logic  [PtrWidth-1:0] read_ptr;

  // Move pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == LastPtr) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == LastPtr) ? '0 : read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Store data
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr] <= push_data;
    end
  end

  assign pop_data = storage[read_ptr];
  assign full     = count == CountWidth'(Depth);
  assign empty    = count == '0;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 1)
    else $error("lmf_fifo: Depth must be at least 1");
  end

  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("lmf_fifo: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("lmf_fifo: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth))
  else $error("lmf_fifo: count above depth");
`endif

endmodule
