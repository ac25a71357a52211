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

  // Count up to the top value and stay there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_count <= '0;
      hold_count    <= '0;
    end else begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        if (request_taken[subch] && request_count[subch] != '1) begin
          request_count[subch] <= request_count[subch] + 1'b1;
        end
        if (held_any[subch] && hold_count[subch] != '1) begin
          hold_count[subch] <= hold_count[subch] + 1'b1;
        end
      end
    end
  end

  assign requests = request_count;
  assign hold     = hold_count;

  // Assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_count_check
    requests_saturate :
    assert property (request_count[subch] == '1 |=> request_count[subch] == '1);

    requests_step :
    assert property (request_count[subch] != '1 |=> request_count[subch] == $past(
        request_count[subch]
    ) + CountWidth'($past(
        request_taken[subch]
    )));

    hold_saturate :
    assert property (hold_count[subch] == '1 |=> hold_count[subch] == '1);

    hold_step :
    assert property (hold_count[subch] != '1 |=> hold_count[subch] == $past(
        hold_count[subch]
    ) + CountWidth'($past(
        held_any[subch]
    )));
  end
`endif

endmodule
