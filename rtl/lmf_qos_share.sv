// QoS weighted shares across AXI ports

module lmf_qos_share
  import lmf_pkg::*;
(
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [NumAxiPorts-1:0][3:0] weight,
    input logic [NumAxiPorts-1:0]      port_waiting,
    input logic [NumAxiPorts-1:0]      port_admissible,
    input logic [NumAxiPorts-1:0]      bucket_ready,

    // Registered admissions, one bit per subchannel
    input logic [NumAxiPorts-1:0][NumSubch-1:0] admitted,

    output logic [NumAxiPorts-1:0] ready
);

  // A round grants 16 lines per weight step. Shorter rounds hold ports back more often and
  // leave more admission slots empty.
  localparam int unsigned WeightWidth = 4;
  localparam int unsigned DeficitWidth = 11;
  localparam int unsigned QuantumShift = 4;
  localparam int unsigned StallWidth = 4;
  localparam int unsigned LingerCycles = 3;
  localparam int unsigned LingerWidth = $clog2(LingerCycles + 1);

  typedef logic signed [DeficitWidth-1:0] deficit_t;

  deficit_t                                    deficit        [NumAxiPorts];
  logic     [ StallWidth-1:0]                  stall_count    [NumAxiPorts];

  logic     [WeightWidth-1:0]                  lines          [NumAxiPorts];
  deficit_t                                    quantum        [NumAxiPorts];
  deficit_t                                    spent          [NumAxiPorts];
  deficit_t                                    drawn          [NumAxiPorts];
  deficit_t                                    topped         [NumAxiPorts];
  deficit_t                                    limit          [NumAxiPorts];
  deficit_t                                    deficit_next   [NumAxiPorts];
  logic     [ StallWidth-1:0]                  stall_next     [NumAxiPorts];
  logic     [NumAxiPorts-1:0]                  contender;
  logic     [NumAxiPorts-1:0]                  under_next;
  logic     [NumAxiPorts-1:0]                  contender_next;
  logic     [NumAxiPorts-1:0]                  ready_next;
  logic                                        replenish;
  logic     [NumAxiPorts-1:0][NumAxiPorts-1:0] heavier;
  logic     [LingerWidth-1:0]                  linger         [NumAxiPorts];
  logic     [NumAxiPorts-1:0]                  busy;

  // Draw the admissions from each account
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      lines[port]   = (weight[port] == '0) ? WeightWidth'(1) : weight[port];
      quantum[port] = deficit_t'(DeficitWidth'(lines[port]) << QuantumShift);
      spent[port]   = '0;
      for (int subch = 0; subch < NumSubch; subch++) begin
        if (admitted[port][subch]) spent[port] = spent[port] + deficit_t'(1);
      end
      drawn[port] = deficit[port] - spent[port];
    end
  end

  // Treat a port as busy while admission would take one of its heads
  // A saturating port whose queues run dry for a cycle stays busy for a few cycles after its
  // last admission, or it would end the round early and lose the credit it had left. A head
  // that admission refuses does not count, because holding the lighter ports back behind it
  // only leaves admission slots empty.
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      busy[port] = port_admissible[port] || (!port_waiting[port] && linger[port] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NumAxiPorts; port++) linger[port] <= '0;
    end else begin
      for (int port = 0; port < NumAxiPorts; port++) begin
        if (admitted[port] != '0) begin
          linger[port] <= LingerWidth'(LingerCycles);
        end else if (linger[port] != '0) begin
          linger[port] <= linger[port] - 1'b1;
        end
      end
    end
  end

  // Count the cycles a port could be admitted and is not
  // A port that stays unadmitted with share left, for instance while the coherent queue
  // takes the slots, stops holding back the others once the count saturates.
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (admitted[port] != '0 || !busy[port] || !bucket_ready[port] ||
          deficit[port] <= deficit_t'(0)) begin
        stall_next[port] = '0;
      end else if (stall_count[port] != '1) begin
        stall_next[port] = stall_count[port] + 1'b1;
      end else begin
        stall_next[port] = stall_count[port];
      end
    end
  end

  // Find the ports with work waiting and share left
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      contender[port] = busy[port] && bucket_ready[port] &&
          stall_next[port] != '1 && drawn[port] > deficit_t'(0);
    end
  end

  // Start a new round once no contender is left
  // The account is capped at two quanta, so an idle port cannot bank credit for later. Debt
  // beyond two quanta is forgiven, so a port that ran ahead while lighter ports were slow to
  // drain is not shut out for many rounds afterwards.
  assign replenish = contender == '0;

  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      limit[port]  = quantum[port] <<< 1;
      topped[port] = replenish ? drawn[port] + quantum[port] : drawn[port];
      if (topped[port] > limit[port]) begin
        deficit_next[port] = limit[port];
      end else if (topped[port] < -limit[port]) begin
        deficit_next[port] = -limit[port];
      end else begin
        deficit_next[port] = topped[port];
      end
      under_next[port] = deficit_next[port] > deficit_t'(0);
      contender_next[port] = busy[port] && bucket_ready[port] &&
          stall_next[port] != '1 && under_next[port];
    end
  end

  // Hold back a port over its share only while a heavier port waits under its own share
  // Equal weights therefore never hold a port, and admission stays as work conserving as the
  // round robin without QoS. A lighter port can run ahead while the heavier ones have nothing to
  // send, and the debt it builds is paid back in later rounds.
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      for (int other = 0; other < NumAxiPorts; other++) begin
        heavier[port][other] = lines[other] > lines[port];
      end
      ready_next[port] = under_next[port] || (heavier[port] & contender_next) == '0;
    end
  end

  // Register the accounts and the eligibility
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NumAxiPorts; port++) begin
        deficit[port]     <= '0;
        stall_count[port] <= '0;
      end
      ready <= '1;
    end else begin
      for (int port = 0; port < NumAxiPorts; port++) begin
        deficit[port]     <= deficit_next[port];
        stall_count[port] <= stall_next[port];
      end
      ready <= ready_next;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  localparam int DeficitCeiling = 2 * 15 << QuantumShift;
  localparam int DeficitFloor = -DeficitCeiling;

  for (genvar port = 0; port < NumAxiPorts; port++) begin : g_check
    a_deficit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      deficit[port] >= deficit_t'(DeficitFloor) && deficit[port] <= deficit_t'(DeficitCeiling))
    else $error("port %0d deficit %0d out of range", port, deficit[port]);

    a_hold_over_share :
    assert property (@(posedge clk) disable iff (!rst_n)
      !ready[port] |-> deficit[port] <= deficit_t'(0))
    else $error("port %0d held with deficit %0d", port, deficit[port]);

    a_heaviest_never_held :
    assert property (@(posedge clk) disable iff (!rst_n) !ready[port] |-> $past(|heavier[port]))
    else $error("port %0d held without a heavier port", port);
  end
`endif

endmodule
