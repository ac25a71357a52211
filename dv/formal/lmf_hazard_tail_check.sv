// Hazard CAM line-tail check

module lmf_hazard_tail_check
  import lmf_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic       [PoolEntries-1:0] valid,
    input logic       [PoolEntries-1:0] tail,
    input line_addr_t [PoolEntries-1:0] line
);

  logic [PoolEntries-1:0] tail_missing;

  // Find the valid entries whose line has no tail
  always_comb begin
    for (int entry = 0; entry < PoolEntries; entry++) begin
      tail_missing[entry] = valid[entry];
      for (int other = 0; other < PoolEntries; other++) begin
        if (valid[other] && tail[other] && line[other] == line[entry]) begin
          tail_missing[entry] = 1'b0;
        end
      end
    end
  end

  // Assertions
  line_has_tail :
  assert property (@(posedge clk) disable iff (!rst_n) tail_missing == '0)
  else $error("valid entries without a line tail: %h", $sampled(tail_missing));

endmodule

bind lmf_hazard lmf_hazard_tail_check u_tail_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(valid),
    .tail (tail),
    .line (line)
);
