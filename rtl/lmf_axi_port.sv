// AXI4 slave port

module lmf_axi_port
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter int unsigned Port = 0,
    parameter type axi_ax_t = lmf_pkg::axi_ax_t,
    parameter type axi_w_t = lmf_pkg::axi_w_t,
    parameter type axi_b_t = lmf_pkg::axi_b_t,
    parameter type axi_r_t = lmf_pkg::axi_r_t,
    parameter type line_req_t = lmf_pkg::line_req_t,
    parameter type alloc_t = lmf_pkg::alloc_t,
    parameter type wbuf_wr_t = lmf_pkg::wbuf_wr_t,
    parameter type ring_slot_t = lmf_pkg::ring_slot_t,
    parameter type rob_line_out_t = lmf_pkg::rob_line_out_t
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Control
    input logic            open,
    input logic            quiesce,
    input map_regs_t       map_regs,
    input logic      [3:0] rt_qos_level,

    // AXI4 slave
    input  axi_ax_t aw,
    input  logic    awvalid,
    output logic    awready,
    input  axi_w_t  w,
    input  logic    wvalid,
    output logic    wready,
    output axi_b_t  b,
    output logic    bvalid,
    input  logic    bready,
    input  axi_ax_t ar,
    input  logic    arvalid,
    output logic    arready,
    output axi_r_t  r,
    output logic    rvalid,
    input  logic    rready,

    // Read line queues, one per subchannel
    output logic      [NumSubch-1:0] rd_req_valid,
    output line_req_t [NumSubch-1:0] rd_req,
    input  logic      [NumSubch-1:0] rd_req_pop,

    // Oldest complete write line; valid names its subchannel
    output logic      [NumSubch-1:0] wr_req_valid,
    output line_req_t                wr_req,
    input  logic      [NumSubch-1:0] wr_req_pop,

    // Admission results of both subchannels
    input alloc_t [NumSubch-1:0] alloc,

    // Admitted lines to the write buffers
    output logic     [NumSubch-1:0] wbuf_wr_valid,
    output wbuf_wr_t [NumSubch-1:0] wbuf_wr,
    input  logic     [NumSubch-1:0] wbuf_wr_ready,

    // Read order ring in the ROB
    output logic       ring_push,
    output ring_slot_t ring_slot,
    input  slot_t      ring_next_slot,
    input  logic       ring_full,

    // Lines released by the ROB, credited per R-buffer line
    input  logic          rline_valid,
    input  rob_line_out_t rline,
    output logic          rline_credit,

    // Accepted writes of any port whose W data is incomplete
    input logic wdata_pending_any,

    // Status
    output logic                   busy,
    output logic                   wdata_pending,
    output logic                   error_valid,
    output error_e                 error_code,
    output logic   [AddrWidth-1:0] error_addr,
    output logic                   error_overflow
);

  localparam int unsigned NumErrorKinds = 3;
  localparam int unsigned KindBurst = 0;
  localparam int unsigned KindDecode = 1;
  localparam int unsigned KindWlast = 2;

  logic                                      read_quiesce;
  logic                                      read_busy;
  logic                                      write_busy;
  logic                                      read_error_valid;
  error_e                                    read_error_code;
  logic   [    AddrWidth-1:0]                read_error_addr;
  logic                                      split_error_valid;
  error_e                                    split_error_code;
  logic   [    AddrWidth-1:0]                split_error_addr;
  logic                                      wlast_error;
  logic   [    AddrWidth-1:0]                wlast_error_addr;

  logic   [NumErrorKinds-1:0]                error_new;
  logic   [NumErrorKinds-1:0]                error_twice;
  logic   [NumErrorKinds-1:0]                error_folded;
  logic   [NumErrorKinds-1:0]                error_lost;
  logic   [NumErrorKinds-1:0][AddrWidth-1:0] error_new_addr;
  logic   [NumErrorKinds-1:0]                error_pending;
  logic   [NumErrorKinds-1:0][AddrWidth-1:0] error_pending_addr;
  logic   [NumErrorKinds-1:0]                error_sent;

  // Keep AR open under QUIESCE while any port waits for W data, as a copy
  // engine may fetch that data through any port
  assign read_quiesce = quiesce && !wdata_pending_any;

  // Read side
  lmf_axi_rd #(
      .Cfg           (Cfg),
      .Port          (Port),
      .axi_ax_t      (axi_ax_t),
      .axi_r_t       (axi_r_t),
      .line_req_t    (line_req_t),
      .ring_slot_t   (ring_slot_t),
      .rob_line_out_t(rob_line_out_t)
  ) u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .open          (open),
      .quiesce       (read_quiesce),
      .map_regs      (map_regs),
      .rt_qos_level  (rt_qos_level),
      .ar            (ar),
      .arvalid       (arvalid),
      .arready       (arready),
      .r             (r),
      .rvalid        (rvalid),
      .rready        (rready),
      .rd_req_valid  (rd_req_valid),
      .rd_req        (rd_req),
      .rd_req_pop    (rd_req_pop),
      .ring_push     (ring_push),
      .ring_slot     (ring_slot),
      .ring_next_slot(ring_next_slot),
      .ring_full     (ring_full),
      .rline_valid   (rline_valid),
      .rline         (rline),
      .rline_credit  (rline_credit),
      .busy          (read_busy),
      .error_valid   (read_error_valid),
      .error_code    (read_error_code),
      .error_addr    (read_error_addr)
  );

  // Write side
  lmf_axi_wr #(
      .Cfg       (Cfg),
      .Port      (Port),
      .axi_ax_t  (axi_ax_t),
      .axi_w_t   (axi_w_t),
      .axi_b_t   (axi_b_t),
      .line_req_t(line_req_t),
      .alloc_t   (alloc_t),
      .wbuf_wr_t (wbuf_wr_t)
  ) u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .open             (open),
      .quiesce          (quiesce),
      .map_regs         (map_regs),
      .aw               (aw),
      .awvalid          (awvalid),
      .awready          (awready),
      .w                (w),
      .wvalid           (wvalid),
      .wready           (wready),
      .b                (b),
      .bvalid           (bvalid),
      .bready           (bready),
      .wr_req_valid     (wr_req_valid),
      .wr_req           (wr_req),
      .wr_req_pop       (wr_req_pop),
      .alloc            (alloc),
      .wbuf_wr_valid    (wbuf_wr_valid),
      .wbuf_wr          (wbuf_wr),
      .wbuf_wr_ready    (wbuf_wr_ready),
      .busy             (write_busy),
      .wdata_pending    (wdata_pending),
      .split_error_valid(split_error_valid),
      .split_error_code (split_error_code),
      .split_error_addr (split_error_addr),
      .wlast_error      (wlast_error),
      .wlast_error_addr (wlast_error_addr)
  );

  assign busy = read_busy || write_busy;

  // Collect new errors by kind; the read side wins the address of a tie
  always_comb begin
    error_new = '0;
    error_new_addr = '0;
    error_twice = '0;
    if (split_error_valid) begin
      error_new[split_error_code==ErrBurst?KindBurst : KindDecode] = 1'b1;
      error_new_addr[split_error_code==ErrBurst?KindBurst : KindDecode] = split_error_addr;
    end
    if (read_error_valid) begin
      error_twice[read_error_code==ErrBurst?KindBurst : KindDecode] =
          error_new[read_error_code==ErrBurst?KindBurst : KindDecode];
      error_new[read_error_code==ErrBurst?KindBurst : KindDecode] = 1'b1;
      error_new_addr[read_error_code==ErrBurst?KindBurst : KindDecode] = read_error_addr;
    end
    if (wlast_error) begin
      error_new[KindWlast] = 1'b1;
      error_new_addr[KindWlast] = wlast_error_addr;
    end
  end

  // Send one pending kind per cycle, lowest first
  always_comb begin
    error_sent = '0;
    for (int kind = NumErrorKinds - 1; kind >= 0; kind--) begin
      if (error_pending[kind]) begin
        error_sent = '0;
        error_sent[kind] = 1'b1;
      end
    end
  end

  // Hold each kind until sent. A second error of a kind that is still pending
  // is folded into it, and the report carries the loss as an overflow.
  assign error_folded = error_new & ((error_pending & ~error_sent) | error_twice);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_pending <= '0;
      error_lost <= '0;
    end else begin
      error_pending <= (error_pending & ~error_sent) | error_new;
      error_lost <= (error_lost & ~error_sent) | error_folded;
    end
  end

  always_ff @(posedge clk) begin
    for (int kind = 0; kind < NumErrorKinds; kind++) begin
      if (error_new[kind] && !(error_pending[kind] && !error_sent[kind])) begin
        error_pending_addr[kind] <= error_new_addr[kind];
      end
    end
  end

  always_comb begin
    error_valid = |error_pending;
    error_code  = ErrNone;
    error_addr  = '0;
    if (error_sent[KindBurst]) begin
      error_code = ErrBurst;
      error_addr = error_pending_addr[KindBurst];
    end else if (error_sent[KindDecode]) begin
      error_code = ErrDecode;
      error_addr = error_pending_addr[KindDecode];
    end else if (error_sent[KindWlast]) begin
      error_code = ErrWlast;
      error_addr = error_pending_addr[KindWlast];
    end
  end

  assign error_overflow = |(error_sent & error_lost);

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(error_sent))
  else $error("lmf_axi_port: two error kinds sent in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) error_valid |-> error_code != ErrNone)
  else $error("lmf_axi_port: error reported without a code");

  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !rvalid && !bvalid)
  else $error("lmf_axi_port: response pending while not busy");

  assert property (@(posedge clk) disable iff (!rst_n)
      quiesce && arvalid && arready |-> wdata_pending_any)
  else $error("lmf_axi_port: AR taken under QUIESCE with no W data owed");
`endif

endmodule
