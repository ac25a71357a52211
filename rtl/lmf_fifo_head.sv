// Flop FIFO with a registered head

module lmf_fifo_head #(
    parameter int unsigned Depth = 4,
    parameter type data_t = logic,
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

  // Round the tail up to a power of two so that its pointers cannot pass the
  // end of its storage
  localparam int unsigned TailDepth = 2 ** $clog2(Depth - 1);
  localparam int unsigned PtrWidth = $clog2(TailDepth);
  localparam int unsigned TailCountWidth = $clog2(TailDepth + 1);

  data_t                      storage    [TailDepth];
  logic  [      PtrWidth-1:0] write_ptr;
  logic  [      PtrWidth-1:0] read_ptr;
  logic  [TailCountWidth-1:0] tail_count;
  logic                       tail_empty;

  logic                       head_valid;
  data_t                      head;

  logic                       head_load;
  logic                       tail_push;
  logic                       tail_pop;

  // Fill the head straight from the input when nothing is queued behind it,
  // so that an entry reaches the head one cycle after its push
  assign tail_empty = tail_count == '0;
  assign tail_pop   = pop && !tail_empty;
  assign head_load  = push && (!head_valid || (pop && tail_empty));
  assign tail_push  = push && !head_load;

  // Move the tail pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      tail_count <= '0;
    end else begin
      if (tail_push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (tail_pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (tail_push && !tail_pop) begin
        tail_count <= tail_count + 1'b1;
      end else if (tail_pop && !tail_push) begin
        tail_count <= tail_count - 1'b1;
      end
    end
  end

  // Write the free slot on every push. The slot at the write pointer is free
  // whenever a push is allowed, so the write need not wait for the pop that
  // decides whether the entry goes to the head instead.
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr] <= push_data;
    end
  end

  // Advance the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_load) begin
      head_valid <= 1'b1;
    end else if (pop) begin
      head_valid <= !tail_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head <= push_data;
    end else if (tail_pop) begin
      head <= storage[read_ptr];
    end
  end

  assign pop_data = head;
  assign empty    = !head_valid;
  assign count    = CountWidth'(head_valid) + CountWidth'(tail_count);
  assign full     = count == CountWidth'(Depth);

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $error("lmf_fifo_head: Depth must be at least 2");
  end

  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("lmf_fifo_head: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("lmf_fifo_head: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) !tail_empty |-> head_valid)
  else $error("lmf_fifo_head: entries queued behind an empty head");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> tail_count < TailCountWidth'(TailDepth))
  else $error("lmf_fifo_head: push onto a slot in use");
`endif

endmodule
