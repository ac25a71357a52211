// RAM FIFO with a registered head

module lmf_fifo_ram #(
    parameter int unsigned Depth = 64,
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

  localparam int unsigned DataBits = $bits(data_t);
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned RamWidth = (DataBits + MacroWidth - 1) / MacroWidth * MacroWidth;
  localparam int unsigned PtrWidth = $clog2(Depth);
  // Two entries cover the RAM's read cycle, so the head can be refilled at
  // every pop
  localparam int unsigned PrefetchDepth = 2;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);

  logic  [          PtrWidth-1:0] write_ptr;
  logic  [          PtrWidth-1:0] read_ptr;
  logic  [        CountWidth-1:0] ram_count;
  logic                           read_pending;
  logic                           ram_write;
  logic                           ram_read;
  logic  [          RamWidth-1:0] ram_write_data;
  logic  [          RamWidth-1:0] ram_read_data;
  data_t                          ram_word;

  data_t                          prefetch       [PrefetchDepth];
  logic  [PrefetchCountWidth-1:0] prefetch_count;
  logic  [PrefetchCountWidth-1:0] prefetch_tail;
  logic  [PrefetchCountWidth-1:0] second_index;
  logic  [  PrefetchCountWidth:0] prefetch_next;
  logic                           prefetch_shift;
  logic                           prefetch_first;

  logic                           push_direct;
  logic                           first_valid;
  data_t                          first_data;
  logic                           second_valid;

  logic                           head_valid;
  data_t                          head;
  logic                           head_take;
  logic                           head_fill;

  // Steer the push
  // A push bypasses the RAM while the RAM holds nothing and the prefetch
  // stage has room for it and for a word still being read. Only registered
  // counts decide, so the pop never reaches the RAM's write pins.
  assign push_direct = push && ram_count == '0 &&
      prefetch_count + PrefetchCountWidth'(read_pending) < PrefetchCountWidth'(PrefetchDepth);
  assign ram_write = push && !push_direct;

  // Read ahead while the prefetch stage has room for the word
  assign ram_read = ram_count != '0 &&
      prefetch_count + PrefetchCountWidth'(read_pending) < PrefetchCountWidth'(PrefetchDepth);

  // Pad the word to whole macros
  always_comb begin
    ram_write_data = '0;
    ram_write_data[DataBits-1:0] = push_data;
  end

  lmf_ram_1r1w #(
      .Depth(Depth),
      .Width(RamWidth)
  ) u_ram (
      .clk       (clk),
      .write     (ram_write),
      .write_addr(write_ptr),
      .write_data(ram_write_data),
      .write_mask({RamWidth{1'b1}}),
      .read      (ram_read),
      .read_addr (read_ptr),
      .read_data (ram_read_data)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The padding bits are never read
  logic [RamWidth-1:0] ram_read_word;
  /* verilator lint_on UNUSEDSIGNAL */
  assign ram_read_word = ram_read_data;
  assign ram_word = data_t'(ram_read_word[DataBits-1:0]);

  // Move the RAM pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= ram_read;
      if (ram_write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (ram_read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (ram_write && !ram_read) begin
        ram_count <= ram_count + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count <= ram_count - 1'b1;
      end
    end
  end

  // Order the arriving word ahead of a direct push
  assign first_valid = read_pending || push_direct;
  assign first_data = read_pending ? ram_word : push_data;
  assign second_valid = read_pending && push_direct;

  // Refill the head from the oldest entry behind it
  assign head_take = !head_valid || pop;
  assign prefetch_shift = head_take && prefetch_count != '0;
  assign head_fill = head_take && prefetch_count == '0;
  assign prefetch_first = first_valid && !head_fill;
  assign prefetch_tail = prefetch_count - PrefetchCountWidth'(prefetch_shift);
  assign second_index = prefetch_tail + PrefetchCountWidth'(prefetch_first);
  assign prefetch_next = (PrefetchCountWidth + 1)'(second_index) + (PrefetchCountWidth + 1)'(second_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_count <= '0;
    end else begin
      prefetch_count <= PrefetchCountWidth'(prefetch_next);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < PrefetchDepth; index++) begin
      if (prefetch_first && prefetch_tail == PrefetchCountWidth'(index)) begin
        prefetch[index] <= first_data;
      end else if (second_valid && second_index == PrefetchCountWidth'(index)) begin
        prefetch[index] <= push_data;
      end else if (prefetch_shift && index + 1 < PrefetchDepth) begin
        prefetch[index] <= prefetch[index+1];
      end
    end
  end

  // Advance the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_take) begin
      head_valid <= prefetch_count != '0 || first_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_shift) begin
      head <= prefetch[0];
    end else if (head_fill && first_valid) begin
      head <= first_data;
    end
  end

  assign pop_data = head;
  assign empty = !head_valid;
  assign count = CountWidth'(head_valid) + CountWidth'(prefetch_count) +
      CountWidth'(read_pending) + ram_count;
  assign full = count == CountWidth'(Depth);

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth == 2 ** PtrWidth && Depth >= 2)
    else $error("lmf_fifo_ram: Depth must be a power of two of at least 2");
  end

  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("lmf_fifo_ram: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("lmf_fifo_ram: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) !head_valid |-> count == '0)
  else $error("lmf_fifo_ram: entries queued behind an empty head");

  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_next <= (PrefetchCountWidth + 1)'(PrefetchDepth))
  else $error("lmf_fifo_ram: prefetch stage overrun");

  assert property (@(posedge clk) disable iff (!rst_n) ram_count < CountWidth'(Depth))
  else $error("lmf_fifo_ram: RAM count reached its depth");

  assert property (@(posedge clk) disable iff (!rst_n)
      ram_write && ram_read |-> write_ptr != read_ptr)
  else $error("lmf_fifo_ram: RAM read and write of one address");

  // Check order and data against a queue of the pushed entries
  // The check starts at the first reset, because a random start state can
  // pop before any reset has cleared the queue.
  data_t expected[$];
  // The simulation-only checker starts cleared and is set by the first reset.
  /* verilator lint_off PROCASSINIT */
  bit    reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
      reset_seen <= 1'b1;
    end else if (reset_seen) begin
      if (pop) begin
        assert (expected.size() != 0 && pop_data == expected[0])
        else $error("lmf_fifo_ram: head out of order");
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end
      if (push) begin
        expected.push_back(push_data);
      end
    end
  end
`endif

endmodule
