// Credit counter proof harness

module lmf_credit_count_formal #(
    parameter int unsigned Max = 16,
    parameter bit ResetFull = 1'b0,
    localparam int unsigned CountWidth = $clog2(Max + 1)
) (
    input logic clk,
    input logic load,
    input logic take_request,
    input logic credit_return
);

  localparam int unsigned OutstandingWidth = CountWidth + 1;

  logic                        rst_n = 1'b0;
  logic                        credit_take;
  logic [      CountWidth-1:0] count;
  logic                        available;
  logic                        full;
  logic                        loaded;
  logic [OutstandingWidth-1:0] outstanding;

  // Hold reset for the first cycle
  always_ff @(posedge clk) rst_n <= 1'b1;

  lmf_credit_count #(
      .Max      (Max),
      .ResetFull(ResetFull)
  ) u_credit_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load),
      .credit_take  (credit_take),
      .credit_return(credit_return),
      .count        (count),
      .available    (available),
      .full         (full)
  );

  // Take only with a credit in hand, as the scheduler does
  assign credit_take = take_request && available;

  // Return only what is outstanding, and load only with nothing outstanding
  always_comb assume (!credit_return || outstanding != '0);
  always_comb assume (!load || (outstanding == '0 && !take_request));

  // Count the credits held by the other side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded      <= ResetFull;
      outstanding <= '0;
    end else begin
      if (load) loaded <= 1'b1;
      outstanding <= outstanding + OutstandingWidth'(credit_take) -
          OutstandingWidth'(credit_return);
    end
  end

  // Check the count against the credits outstanding
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Max));

  credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    loaded ? OutstandingWidth'(count) + outstanding == OutstandingWidth'(Max)
           : count == '0 && outstanding == '0);

  take_not_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !credit_take || (loaded && outstanding < OutstandingWidth'(Max)));

  flags_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    full == (loaded && outstanding == '0) &&
    available == (loaded && outstanding != OutstandingWidth'(Max)));

endmodule
