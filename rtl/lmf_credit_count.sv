// Credit counter

module lmf_credit_count #(
    parameter int unsigned Max = 16,
    // Start full out of reset instead of empty until the first load
    parameter bit ResetFull = 1'b0,
    localparam int unsigned CountWidth = $clog2(Max + 1)
) (
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // A load drops the take and return of its cycle.
    input logic load,
    input logic credit_take,
    input logic credit_return,

    output logic [CountWidth-1:0] count,
    output logic                  available,
    output logic                  full
);

  localparam logic [CountWidth-1:0] CountMax = CountWidth'(Max);

  // Count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= ResetFull ? CountMax : '0;
    end else if (load) begin
      count <= CountMax;
    end else begin
      count <= count + CountWidth'(credit_return) - CountWidth'(credit_take);
    end
  end

  assign available = count != '0;
  assign full      = count == CountMax;

  // Assertions
`ifndef SYNTHESIS
  take_available :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take && !load |-> available)
  else $error("credit taken at zero");

  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    count <= CountMax && !(credit_return && !credit_take && !load && full))
  else $error("credit count above %0d", Max);
`endif

endmodule
