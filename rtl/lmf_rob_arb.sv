// ROB read-port arbiter

module lmf_rob_arb
  import lmf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Coherent release, always served on copy 0 of its bank
    input  logic coh_request,
    input  logic coh_bank,
    output logic coh_grant,

    // AXI port releases
    input  logic [NumAxiPorts-1:0] port_request,
    input  logic [NumAxiPorts-1:0] port_bank,
    input  logic [NumAxiPorts-1:0] port_no_line,
    output logic [NumAxiPorts-1:0] port_grant,
    output logic [NumAxiPorts-1:0] port_copy
);

  typedef logic [PortWidth-1:0] port_index_t;

  port_index_t first_port;

  function automatic port_index_t port_after(port_index_t base, int unsigned step);
    int unsigned port;
    port = int'(base) + step;
    if (port >= NumAxiPorts) begin
      port = port - NumAxiPorts;
    end
    return port_index_t'(port);
  endfunction

  assign coh_grant = coh_request;

  // Hand out copy 1, then copy 0 unless the coherent release holds it
  always_comb begin
    logic [NumSubch-1:0] copy1_free;
    logic [NumSubch-1:0] copy0_free;
    for (int bank = 0; bank < NumSubch; bank++) begin
      copy1_free[bank] = 1'b1;
      copy0_free[bank] = !(coh_request && coh_bank == bank[0]);
    end
    port_grant = '0;
    port_copy  = '0;
    for (int step = 0; step < NumAxiPorts; step++) begin
      for (int port = 0; port < NumAxiPorts; port++) begin
        if (port_index_t'(port) == port_after(first_port, step) && port_request[port]) begin
          if (port_no_line[port]) begin
            port_grant[port] = 1'b1;
          end else if (copy1_free[port_bank[port]]) begin
            port_grant[port] = 1'b1;
            port_copy[port] = 1'b1;
            copy1_free[port_bank[port]] = 1'b0;
          end else if (copy0_free[port_bank[port]]) begin
            port_grant[port] = 1'b1;
            copy0_free[port_bank[port]] = 1'b0;
          end
        end
      end
    end
  end

  // Rotate the first port every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_port <= '0;
    end else begin
      first_port <= port_after(first_port, 1);
    end
  end

endmodule
