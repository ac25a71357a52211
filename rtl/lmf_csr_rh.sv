// Activation tracking counters

module lmf_csr_rh
  import lmf_pkg::*;
(
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [NumSubch-1:0] request_taken,
    input logic [NumSubch-1:0] held_any,

    // One 16-bit count per subchannel, subchannel 0 in the low half
    output logic [31:0] requests,
    output logic [31:0] hold
);

  localparam int unsigned CountWidth = 16;

  logic [NumSubch-1:0][CountWidth-1:0] request_count;
  logic [NumSubch-1:0][CountWidth-1:0] hold_count;

  // Count, wrapping at the top value
  // Software reads a counter twice and takes the difference modulo 2^16.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_count <= '0;
      hold_count    <= '0;
    end else begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        request_count[subch] <= request_count[subch] + CountWidth'(request_taken[subch]);
        hold_count[subch]    <= hold_count[subch] + CountWidth'(held_any[subch]);
      end
    end
  end

  assign requests = request_count;
  assign hold     = hold_count;

  // Assertions
`ifndef SYNTHESIS
  logic [NumSubch-1:0][CountWidth-1:0] request_expected;
  logic [NumSubch-1:0][CountWidth-1:0] hold_expected;

  always_ff @(posedge clk) begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      request_expected[subch] <= request_count[subch] + CountWidth'(request_taken[subch]);
      hold_expected[subch]    <= hold_count[subch] + CountWidth'(held_any[subch]);
    end
  end

  logic checked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checked <= 1'b0;
    else checked <= 1'b1;
  end

  counts_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked |-> request_count == request_expected && hold_count == hold_expected)
  else $error("activation tracking counters stepped by more than their inputs");
`endif

endmodule
