// Scheduler read and write modes

module lmf_sched_mode
  import lmf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [6:0] write_high,
    input logic [6:0] write_low,
    input logic [6:0] min_batch,
    input logic [9:0] mode_timeout,

    input logic [PoolEntries-1:0] pickable_write,
    input logic                   read_pending,
    input logic                   write_pending,
    input logic [   EntryWidth:0] raw_blocked_reads,
    input logic                   write_picked,
    input logic                   read_picked,

    output mode_e mode
);

  localparam int unsigned CountWidth = EntryWidth + 1;

  logic [CountWidth-1:0]                                  pending_writes;
  logic [  CountWidth:0]                                  drain_demand;
  logic [           6:0]                                  batch_count;
  logic [           9:0]                                  wait_timer;
  logic                                                   timed_out;
  logic                                                   enter_write;
  logic                                                   leave_write;
  logic                                                   switch_mode;
  logic                                                   served;

  // Count the writes that could be picked, in a tree of adders
  logic [  EntryWidth:0][PoolEntries-1:0][CountWidth-1:0] count_tree;

  always_comb begin
    count_tree = '0;
    for (int unsigned entry = 0; entry < PoolEntries; entry++) begin
      count_tree[0][entry] = CountWidth'(pickable_write[entry]);
    end
    for (int unsigned level = 1; level <= EntryWidth; level++) begin
      for (int unsigned node = 0; node < (PoolEntries >> level); node++) begin
        count_tree[level][node] = count_tree[level-1][2*node] + count_tree[level-1][2*node+1];
      end
    end
  end

  assign pending_writes = count_tree[EntryWidth][0];

  assign drain_demand = pending_writes + raw_blocked_reads;

  // Decide the switch
  assign timed_out = wait_timer >= mode_timeout;
  assign enter_write = drain_demand >= (CountWidth + 1)'(write_high) ||
      (write_pending && !read_pending) || (write_pending && timed_out);
  assign leave_write = (batch_count >= min_batch && pending_writes <= CountWidth'(write_low)) ||
      (read_pending && !write_pending) || (read_pending && timed_out);
  assign switch_mode = mode == ModeRead ? enter_write : leave_write;

  // Note whether the other kind was served this cycle
  always_comb begin
    if (mode == ModeRead) begin
      served = !write_pending || write_picked;
    end else begin
      served = !read_pending || read_picked;
    end
  end

  // Update the mode, the batch and the timer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode        <= ModeRead;
      batch_count <= '0;
      wait_timer  <= '0;
    end else begin
      if (switch_mode) begin
        mode        <= mode == ModeRead ? ModeWrite : ModeRead;
        batch_count <= '0;
        wait_timer  <= '0;
      end else begin
        if (mode == ModeWrite && write_picked && batch_count != '1) begin
          batch_count <= batch_count + 1'b1;
        end
        if (served) begin
          wait_timer <= '0;
        end else if (wait_timer != '1) begin
          wait_timer <= wait_timer + 1'b1;
        end
      end
    end
  end

endmodule
