// Reset synchronizer

module lmf_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The synchronizer's own reset and output are asynchronous by design.
    input  logic rst_n,
    output logic rst_sync_n
    /* verilator lint_on SYNCASYNCNET */
);

  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] chain;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release after the chain fills
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= '0;
    end else begin
      chain <= {chain[Stages-2:0], 1'b1};
    end
  end

  assign rst_sync_n = chain[Stages-1];

`ifndef SYNTHESIS
  // Assertions
  initial
    assert (Stages >= 2)
    else $error("lmf_rst_sync needs at least two stages");

  release_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rst_sync_n) |-> $past(chain[0]));
`endif

endmodule
