// QoS latency timers of one subchannel pool

module lmf_qos_timer
  import lmf_pkg::*;
#(
    parameter type alloc_t = lmf_pkg::alloc_t,
    parameter type pick_t  = lmf_pkg::pick_t
) (
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                       tick,
    input logic [NumClasses-1:0][7:0] latency_limit,

    // Only the entry, class and merge flag of an admission and the entry of a pick are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input alloc_t alloc,
    input pick_t  pick,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [PoolEntries-1:0] urgent
);

  logic [PoolEntries-1:0]      running;
  logic [PoolEntries-1:0][7:0] remaining;
  logic [PoolEntries-1:0]      start;
  logic [PoolEntries-1:0]      stop;
  logic [            7:0]      limit;

  // Decode the admission and the pick
  assign limit = latency_limit[alloc.req.cls];

  always_comb begin
    for (int entry = 0; entry < PoolEntries; entry++) begin
      start[entry] = alloc.valid && !alloc.merged && alloc.entry == entry_t'(entry);
      stop[entry]  = pick.valid && pick.entry == entry_t'(entry);
    end
  end

  // Run each timer from admission to pick
  // A limit of zero leaves the timer stopped, so the entry never turns urgent from it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= '0;
      urgent  <= '0;
    end else begin
      for (int entry = 0; entry < PoolEntries; entry++) begin
        if (start[entry]) begin
          running[entry] <= limit != 8'd0;
          urgent[entry]  <= 1'b0;
        end else if (stop[entry]) begin
          running[entry] <= 1'b0;
          urgent[entry]  <= 1'b0;
        end else if (tick && running[entry] && remaining[entry] == 8'd1) begin
          running[entry] <= 1'b0;
          urgent[entry]  <= 1'b1;
        end
      end
    end
  end

  // Count down on the tick
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < PoolEntries; entry++) begin
      if (start[entry]) begin
        remaining[entry] <= limit;
      end else if (tick && running[entry]) begin
        remaining[entry] <= remaining[entry] - 8'd1;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [PoolEntries-1:0] occupied;
  logic [PoolEntries-1:0] exhausted;

  always_comb begin
    for (int entry = 0; entry < PoolEntries; entry++) begin
      exhausted[entry] = remaining[entry] == 8'd0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied <= '0;
    end else begin
      for (int entry = 0; entry < PoolEntries; entry++) begin
        if (start[entry]) occupied[entry] <= 1'b1;
        else if (stop[entry]) occupied[entry] <= 1'b0;
      end
    end
  end

  a_free_entry_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ((running | urgent) & ~occupied) == '0)
  else $error("latency timer active on free entries %h", (running | urgent) & ~occupied);

  a_running_or_urgent :
  assert property (@(posedge clk) disable iff (!rst_n) (running & urgent) == '0)
  else $error("latency timer both running and expired");

  a_running_remaining :
  assert property (@(posedge clk) disable iff (!rst_n) (running & exhausted) == '0)
  else $error("latency timer running with nothing left");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc.valid && !alloc.merged |-> !occupied[alloc.entry])
  else $error("admission into occupied entry %0d", alloc.entry);

  a_pick_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) pick.valid |-> occupied[pick.entry])
  else $error("pick of free entry %0d", pick.entry);
`endif

endmodule
