// Weighted round robin over AXI queue heads

module lmf_admit_arb
  import lmf_pkg::*;
(
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [NumAxiPorts-1:0][3:0] weight,

    // Qualified heads
    input logic [NumAxiPorts-1:0] read_ready,
    input logic [NumAxiPorts-1:0] write_ready,

    // Grant, taken when advance is high
    output logic [NumAxiPorts-1:0] grant_read,
    output logic [NumAxiPorts-1:0] grant_write,
    input  logic                   advance
);

  localparam int unsigned UsedWidth = 5;

  typedef logic [PortWidth-1:0] port_t;

  port_t                   pointer;
  logic  [  UsedWidth-1:0] used;
  logic  [NumAxiPorts-1:0] prefer_write;

  logic  [NumAxiPorts-1:0] port_ready;
  logic  [NumAxiPorts-1:0] winner;
  logic  [NumAxiPorts-1:0] take_write;
  logic                    stay;
  logic  [  UsedWidth-1:0] used_next;
  logic  [  UsedWidth-1:0] burst_length;

  assign port_ready = read_ready | write_ready;

  // Find the first ready port from the pointer on
  always_comb begin
    winner = '0;
    for (int start = 0; start < NumAxiPorts; start++) begin
      if (pointer == port_t'(start)) begin
        for (int offset = NumAxiPorts - 1; offset >= 0; offset--) begin
          if (port_ready[(start+offset)%NumAxiPorts]) begin
            winner = '0;
            winner[(start+offset)%NumAxiPorts] = 1'b1;
          end
        end
      end
    end
  end

  // Alternate read and write inside the winning port
  assign take_write  = write_ready & (~read_ready | prefer_write);
  assign grant_read  = winner & ~take_write;
  assign grant_write = winner & take_write;

  // Keep the port for its weight in consecutive grants
  // A weight of zero is served as one so that the port is never shut out.
  always_comb begin
    burst_length = UsedWidth'(1);
    stay = 1'b0;
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (winner[port]) begin
        if (weight[port] != 4'd0) burst_length = UsedWidth'(weight[port]);
        stay = pointer == port_t'(port);
      end
    end
  end

  assign used_next = stay ? used + UsedWidth'(1) : UsedWidth'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer      <= '0;
      used         <= '0;
      prefer_write <= '0;
    end else if (advance && (winner != '0)) begin
      prefer_write <= (prefer_write & ~winner) | (winner & ~take_write);
      for (int port = 0; port < NumAxiPorts; port++) begin
        if (winner[port]) begin
          if (used_next >= burst_length) begin
            pointer <= port_t'((port + 1) % NumAxiPorts);
            used    <= '0;
          end else begin
            pointer <= port_t'(port);
            used    <= used_next;
          end
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({grant_read, grant_write}))
  else $error("arbiter granted more than one head");

  a_grant_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((grant_read & ~read_ready) == '0) && ((grant_write & ~write_ready) == '0))
  else $error("arbiter granted a head that is not ready");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n)
    (port_ready != '0) |-> ((grant_read | grant_write) != '0))
  else $error("arbiter idle with a ready head");

  a_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n) pointer < port_t'(NumAxiPorts))
  else $error("arbiter pointer out of range");
`endif

endmodule
