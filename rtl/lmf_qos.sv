// QoS regulators

module lmf_qos
  import lmf_pkg::*;
#(
    // The unit is built only with QoS, so it reads no build option.
    /* verilator lint_off UNUSEDPARAM */
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type alloc_t = lmf_pkg::alloc_t,
    parameter type pick_t = lmf_pkg::pick_t
) (
    input logic clk,
    input logic rst_n,

    input qos_regs_t                        qos_regs,
    input logic      [NumAxiPorts-1:0][3:0] weight,

    // Registered admissions and picks of each subchannel
    input alloc_t [NumSubch-1:0] alloc,
    input pick_t  [NumSubch-1:0] pick,

    // A port has a line request at a queue head of either subchannel, and one that
    // admission would take but for QoS
    input logic [NumAxiPorts-1:0] port_waiting,
    input logic [NumAxiPorts-1:0] port_admissible,

    output logic [NumSubch-1:0][NumAxiPorts-1:0] port_eligible,
    output logic [NumSubch-1:0][PoolEntries-1:0] urgent
);

  logic [            7:0]               tick_count;
  logic                                 tick;
  logic [NumAxiPorts-1:0][NumSubch-1:0] admitted;
  logic [NumAxiPorts-1:0]               bucket_ready;
  logic [NumAxiPorts-1:0]               share_ready;

  // Tick every prescale + 1 cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= '0;
      tick       <= 1'b0;
    end else if (tick_count >= qos_regs.prescale) begin
      tick_count <= '0;
      tick       <= 1'b1;
    end else begin
      tick_count <= tick_count + 8'd1;
      tick       <= 1'b0;
    end
  end

  // Sort the admissions by AXI port
  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        admitted[port][subch] = alloc[subch].valid && alloc[subch].req.source == source_t'(port);
      end
    end
  end

  // Token buckets
  for (genvar port = 0; port < NumAxiPorts; port++) begin : g_bucket
    lmf_qos_bucket u_bucket (
        .clk      (clk),
        .rst_n    (rst_n),
        .rate     (qos_regs.rate[port]),
        .burst    (qos_regs.burst[port]),
        .admitted (admitted[port]),
        .may_admit(share_ready[port] && port_waiting[port]),
        .ready    (bucket_ready[port])
    );
  end

  // Weighted shares over both subchannels
  lmf_qos_share u_share (
      .clk            (clk),
      .rst_n          (rst_n),
      .weight         (weight),
      .port_waiting   (port_waiting),
      .port_admissible(port_admissible),
      .bucket_ready   (bucket_ready),
      .admitted       (admitted),
      .ready          (share_ready)
  );

  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      port_eligible[subch] = bucket_ready & share_ready;
    end
  end

  // Latency timers
  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_timer
    lmf_qos_timer #(
        .alloc_t(alloc_t),
        .pick_t (pick_t)
    ) u_timer (
        .clk          (clk),
        .rst_n        (rst_n),
        .tick         (tick),
        .latency_limit(qos_regs.latency_limit),
        .alloc        (alloc[subch]),
        .pick         (pick[subch]),
        .urgent       (urgent[subch])
    );
  end

endmodule
