// QoS token bucket of one AXI port

module lmf_qos_bucket
  import lmf_pkg::*;
(
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [7:0] rate,
    input logic [7:0] burst,

    // Registered admissions of the port, one bit per subchannel
    input logic [NumSubch-1:0] admitted,

    // The port is held by nothing else and has a line request waiting
    input logic may_admit,

    output logic ready
);

  localparam int unsigned LevelWidth = 18;
  localparam int unsigned LineShift = 8;

  typedef logic signed [LevelWidth-1:0] level_t;

  level_t       level;
  level_t       capacity;
  level_t       spent;
  level_t       refilled;
  level_t       level_next;
  level_t       ceiling;
  logic   [7:0] burst_lines;

  // Size the bucket, a burst of zero acting as one line
  assign burst_lines = (burst == 8'd0) ? 8'd1 : burst;
  assign capacity    = level_t'({burst_lines, LineShift'(0)});

  // Spend one line per admission
  always_comb begin
    spent = '0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (admitted[subch]) spent = spent + level_t'(1 << LineShift);
    end
  end

  // Refill at the rate and clip at the burst size
  // While the port may be admitted in this cycle, keep the tokens for those admissions above
  // the burst size, because they are spent only when the admissions are seen a cycle later.
  // Otherwise a small bucket would drop the refill of every such cycle.
  assign refilled = level + level_t'({1'b0, rate}) - spent;
  assign ceiling  = (may_admit && ready) ? capacity + level_t'(NumSubch << LineShift) : capacity;

  always_comb begin
    if (rate == 8'd0) begin
      level_next = capacity;
    end else if (refilled > ceiling) begin
      level_next = ceiling;
    end else begin
      level_next = refilled;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
      ready <= 1'b1;
    end else begin
      level <= level_next;
      ready <= rate == 8'd0 || refilled > level_t'(0);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // An admission is seen two cycles after the eligibility that allowed it, so the level can
  // fall by up to two cycles of admissions below zero. That debt is paid back from the rate.
  localparam int DebtLimit = 2 * NumSubch * (1 << LineShift);

  a_level_floor :
  assert property (@(posedge clk) disable iff (!rst_n) level > level_t'(-DebtLimit))
  else $error("token bucket level %0d below the debt limit", level);

  a_level_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
    level <= level_t'((255 + NumSubch) << LineShift))
  else $error("token bucket level %0d above the largest burst", level);

  a_ready_level :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> level <= level_t'(0))
  else $error("token bucket not ready with level %0d", level);
`endif

endmodule
