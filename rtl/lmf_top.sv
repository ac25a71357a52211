// Luskentyre-MCFE top level

module lmf_top
  import lmf_pkg::*;
#(
    parameter lmf_cfg_t Cfg = LmfCfgDefault,
    parameter type axi_ax_t = lmf_pkg::axi_ax_t,
    parameter type axi_w_t = lmf_pkg::axi_w_t,
    parameter type axi_b_t = lmf_pkg::axi_b_t,
    parameter type axi_r_t = lmf_pkg::axi_r_t,
    parameter type coh_req_t = lmf_pkg::coh_req_t,
    parameter type coh_rsp_t = lmf_pkg::coh_rsp_t,
    parameter type be_cmd_t = lmf_pkg::be_cmd_t,
    parameter type be_ret_t = lmf_pkg::be_ret_t,
    parameter type be_evt_t = lmf_pkg::be_evt_t,
    parameter type be_act_t = lmf_pkg::be_act_t,
    parameter type be_ref_t = lmf_pkg::be_ref_t,
    parameter type manage_req_t = lmf_pkg::manage_req_t
) (
    input logic clk,
    input logic rst_n,

    // AXI4 slave ports
    input  axi_ax_t [NumAxiPorts-1:0] axi_aw,
    input  logic    [NumAxiPorts-1:0] axi_awvalid,
    output logic    [NumAxiPorts-1:0] axi_awready,
    input  axi_w_t  [NumAxiPorts-1:0] axi_w,
    input  logic    [NumAxiPorts-1:0] axi_wvalid,
    output logic    [NumAxiPorts-1:0] axi_wready,
    output axi_b_t  [NumAxiPorts-1:0] axi_b,
    output logic    [NumAxiPorts-1:0] axi_bvalid,
    input  logic    [NumAxiPorts-1:0] axi_bready,
    input  axi_ax_t [NumAxiPorts-1:0] axi_ar,
    input  logic    [NumAxiPorts-1:0] axi_arvalid,
    output logic    [NumAxiPorts-1:0] axi_arready,
    output axi_r_t  [NumAxiPorts-1:0] axi_r,
    output logic    [NumAxiPorts-1:0] axi_rvalid,
    input  logic    [NumAxiPorts-1:0] axi_rready,

    // Coherent port
    input  logic                    coh_req_valid,
    input  coh_req_t                coh_req,
    output logic     [NumSubch-1:0] coh_credit_grant,
    input  logic     [NumSubch-1:0] coh_credit_return,
    output logic                    coh_quiesce_req,
    output logic                    coh_rsp_valid,
    output coh_rsp_t                coh_rsp,

    // Back end, one per subchannel
    output logic    [NumSubch-1:0]                  be_cmd_valid,
    output be_cmd_t [NumSubch-1:0]                  be_cmd,
    input  logic    [NumSubch-1:0]                  be_cmd_credit,
    input  logic    [NumSubch-1:0]                  be_ret_valid,
    input  be_ret_t [NumSubch-1:0]                  be_ret,
    input  logic    [NumSubch-1:0]                  be_evt_valid,
    input  be_evt_t [NumSubch-1:0]                  be_evt,
    input  logic    [NumSubch-1:0][   NumRanks-1:0] be_refresh_busy,
    input  logic    [NumSubch-1:0][NumBankSets-1:0] be_set_refresh_due,
    input  logic    [NumSubch-1:0][NumBankSets-1:0] be_set_refresh_busy,
    output logic    [NumSubch-1:0][NumBankSets-1:0] be_set_idle,
    input  logic    [NumSubch-1:0]                  be_idle,

    // Activation tracking, one per subchannel
    input  logic        [NumSubch-1:0] be_act_valid,
    input  be_act_t     [NumSubch-1:0] be_act,
    input  logic        [NumSubch-1:0] be_ref_valid,
    input  be_ref_t     [NumSubch-1:0] be_ref,
    output logic        [NumSubch-1:0] manage_valid,
    input  logic        [NumSubch-1:0] manage_ready,
    output manage_req_t [NumSubch-1:0] manage,

    // APB4 registers
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    // Event ports
    output admit_evt_t [NumSubch-1:0] admit_evt,
    output pick_evt_t  [NumSubch-1:0] pick_evt
);


  // Reset release
  logic rst_sync_n;

  lmf_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Open each subchannel once the back end has drained
  logic [NumSubch-1:0] be_open;
  logic                ports_open;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      be_open <= '0;
    end else begin
      be_open <= be_open | be_idle;
    end
  end

  assign ports_open = &be_open;

  // Coherent port status
  logic                                               coh_credits_home;
  logic                                               coh_busy;
  logic                                               coh_credit_error;
  line_addr_t                                         coh_credit_error_line;
  logic                                               coh_decode_error;
  line_addr_t                                         coh_decode_error_line;

  // Registers
  map_regs_t                                          map_regs;
  admit_regs_t                                        admit_regs;
  sched_regs_t                                        sched_regs;
  port_regs_t                                         port_regs;
  qos_regs_t                                          qos_regs;
  rh_regs_t                                           rh_regs;
  logic                                               quiesce;
  logic                                               idle;
  mode_e       [   NumSubch-1:0]                      subch_mode;
  logic        [   NumSubch-1:0][NumClasses-1:0][6:0] class_occupancy;
  logic        [NumAxiPorts-1:0]                      port_error_valid;
  error_e      [NumAxiPorts-1:0]                      port_error_code;
  logic        [NumAxiPorts-1:0][ AddrWidth-1:0]      port_error_addr;
  logic        [NumAxiPorts-1:0]                      port_error_overflow;
  alloc_t      [   NumSubch-1:0]                      alloc;
  logic        [   NumSubch-1:0]                      rh_request_taken;
  logic        [   NumSubch-1:0]                      rh_held_any;
  logic        [   NumSubch-1:0]                      rh_manage_error;
  logic        [   NumSubch-1:0]                      rh_idle;

  lmf_csr #(
      .Cfg(Cfg),
      .alloc_t(alloc_t),
      .be_ret_t(be_ret_t)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .open(ports_open),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .map_regs(map_regs),
      .admit_regs(admit_regs),
      .sched_regs(sched_regs),
      .port_regs(port_regs),
      .qos_regs(qos_regs),
      .rh_regs(rh_regs),
      .quiesce(quiesce),
      .idle(idle),
      .mode(subch_mode),
      .class_occupancy(class_occupancy),
      .rh_request_taken(rh_request_taken),
      .rh_held_any(rh_held_any),
      .error_valid(port_error_valid),
      .error_code(port_error_code),
      .error_addr(port_error_addr),
      .error_overflow(port_error_overflow),
      .alloc(alloc),
      .be_ret_valid(be_ret_valid & be_open),
      .be_ret(be_ret),
      .coh_credit_error(coh_credit_error),
      .coh_credit_error_line(coh_credit_error_line),
      .coh_decode_error(coh_decode_error),
      .coh_decode_error_line(coh_decode_error_line),
      .manage_error(rh_manage_error)
  );

  // AXI ports
  logic          [NumAxiPorts-1:0][NumSubch-1:0] port_rd_valid;
  line_req_t     [NumAxiPorts-1:0][NumSubch-1:0] port_rd_req;
  logic          [NumAxiPorts-1:0][NumSubch-1:0] port_rd_pop;
  logic          [NumAxiPorts-1:0][NumSubch-1:0] port_wr_valid;
  line_req_t     [NumAxiPorts-1:0]               port_wr_req;
  logic          [NumAxiPorts-1:0][NumSubch-1:0] port_wr_pop;
  logic          [NumAxiPorts-1:0][NumSubch-1:0] port_wbuf_valid;
  wbuf_wr_t      [NumAxiPorts-1:0][NumSubch-1:0] port_wbuf_wr;
  logic          [NumAxiPorts-1:0][NumSubch-1:0] port_wbuf_ready;
  logic          [NumAxiPorts-1:0]               ring_push;
  ring_slot_t    [NumAxiPorts-1:0]               ring_slot;
  slot_t         [NumAxiPorts-1:0]               ring_next_slot;
  logic          [NumAxiPorts-1:0]               ring_full;
  logic          [NumAxiPorts-1:0]               rline_valid;
  rob_line_out_t [NumAxiPorts-1:0]               rline;
  logic          [NumAxiPorts-1:0]               rline_credit;
  logic          [NumAxiPorts-1:0]               port_busy;
  logic          [NumAxiPorts-1:0]               port_wdata_pending;

  for (genvar port = 0; port < NumAxiPorts; port++) begin : g_port
    lmf_axi_port #(
        .Cfg(Cfg),
        .Port(port),
        .axi_ax_t(axi_ax_t),
        .axi_w_t(axi_w_t),
        .axi_b_t(axi_b_t),
        .axi_r_t(axi_r_t),
        .line_req_t(line_req_t),
        .alloc_t(alloc_t),
        .wbuf_wr_t(wbuf_wr_t),
        .ring_slot_t(ring_slot_t),
        .rob_line_out_t(rob_line_out_t)
    ) u_port (
        .clk(clk),
        .rst_n(rst_sync_n),
        .open(ports_open),
        .quiesce(quiesce),
        .map_regs(map_regs),
        .rt_qos_level(port_regs.rt_qos_level[port]),
        .aw(axi_aw[port]),
        .awvalid(axi_awvalid[port]),
        .awready(axi_awready[port]),
        .w(axi_w[port]),
        .wvalid(axi_wvalid[port]),
        .wready(axi_wready[port]),
        .b(axi_b[port]),
        .bvalid(axi_bvalid[port]),
        .bready(axi_bready[port]),
        .ar(axi_ar[port]),
        .arvalid(axi_arvalid[port]),
        .arready(axi_arready[port]),
        .r(axi_r[port]),
        .rvalid(axi_rvalid[port]),
        .rready(axi_rready[port]),
        .rd_req_valid(port_rd_valid[port]),
        .rd_req(port_rd_req[port]),
        .rd_req_pop(port_rd_pop[port]),
        .wr_req_valid(port_wr_valid[port]),
        .wr_req(port_wr_req[port]),
        .wr_req_pop(port_wr_pop[port]),
        .alloc(alloc),
        .wbuf_wr_valid(port_wbuf_valid[port]),
        .wbuf_wr(port_wbuf_wr[port]),
        .wbuf_wr_ready(port_wbuf_ready[port]),
        .ring_push(ring_push[port]),
        .ring_slot(ring_slot[port]),
        .ring_next_slot(ring_next_slot[port]),
        .ring_full(ring_full[port]),
        .rline_valid(rline_valid[port]),
        .rline(rline[port]),
        .rline_credit(rline_credit[port]),
        .wdata_pending_any(|port_wdata_pending),
        .busy(port_busy[port]),
        .wdata_pending(port_wdata_pending[port]),
        .error_valid(port_error_valid[port]),
        .error_code(port_error_code[port]),
        .error_addr(port_error_addr[port]),
        .error_overflow(port_error_overflow[port])
    );
  end

  // QoS
  pick_t [   NumSubch-1:0]                  pick;
  logic  [   NumSubch-1:0][NumAxiPorts-1:0] port_eligible;
  logic  [   NumSubch-1:0][PoolEntries-1:0] qos_urgent;
  logic  [NumAxiPorts-1:0]                  port_waiting;
  logic  [   NumSubch-1:0][NumAxiPorts-1:0] subch_admissible;
  logic  [NumAxiPorts-1:0]                  port_admissible;

  always_comb begin
    for (int port = 0; port < NumAxiPorts; port++) begin
      port_waiting[port] = (|port_rd_valid[port]) || (|port_wr_valid[port]);
      port_admissible[port] = 1'b0;
      for (int subch = 0; subch < NumSubch; subch++) begin
        port_admissible[port] = port_admissible[port] || subch_admissible[subch][port];
      end
    end
  end

  if (Cfg.qos_en) begin : g_qos
    lmf_qos #(
        .Cfg(Cfg),
        .alloc_t(alloc_t),
        .pick_t(pick_t)
    ) u_qos (
        .clk(clk),
        .rst_n(rst_sync_n),
        .qos_regs(qos_regs),
        .weight(admit_regs.weight),
        .alloc(alloc),
        .pick(pick),
        .port_waiting(port_waiting),
        .port_admissible(port_admissible),
        .port_eligible(port_eligible),
        .urgent(qos_urgent)
    );
  end else begin : g_no_qos
    assign port_eligible = '1;
    assign qos_urgent = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the QoS unit reads these.
    logic unused_qos;
    assign unused_qos = ^{qos_regs, port_waiting, port_admissible};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Subchannels
  logic       [   NumSubch-1:0][NumAxiPorts-1:0] subch_rd_valid;
  line_req_t  [   NumSubch-1:0][NumAxiPorts-1:0] subch_rd_req;
  logic       [   NumSubch-1:0][NumAxiPorts-1:0] subch_rd_pop;
  logic       [   NumSubch-1:0][NumAxiPorts-1:0] subch_wr_valid;
  logic       [   NumSubch-1:0][NumAxiPorts-1:0] subch_wr_pop;
  logic       [   NumSubch-1:0][ NumSources-1:0] subch_wbuf_valid;
  wbuf_wr_t   [   NumSubch-1:0][ NumSources-1:0] subch_wbuf_wr;
  logic       [   NumSubch-1:0][ NumSources-1:0] subch_wbuf_ready;
  logic       [   NumSubch-1:0][            1:0] rob_free_valid;
  rob_line_t  [   NumSubch-1:0][            1:0] rob_free_line;
  source_t    [   NumSubch-1:0][            1:0] rob_free_source;
  logic       [   NumSubch-1:0]                  fwd_valid;
  rob_line_t  [   NumSubch-1:0]                  fwd_line;
  line_data_t [   NumSubch-1:0]                  fwd_data;
  logic       [   NumSubch-1:0]                  fwd_credit_return;
  logic       [   NumSubch-1:0]                  subch_empty;
  logic       [   NumSubch-1:0][   NumBanks-1:0] bank_hold;

  logic       [   NumSubch-1:0]                  coh_req_valid_subch;
  line_req_t  [   NumSubch-1:0]                  coh_line_req;
  logic       [   NumSubch-1:0]                  coh_req_pop;
  logic       [   NumSubch-1:0]                  coh_wbuf_valid;
  wbuf_wr_t   [   NumSubch-1:0]                  coh_wbuf_wr;
  logic                                          coh_line_valid;
  logic       [CohTagWidth-1:0]                  coh_line_tag;
  line_data_t                                    coh_line_data;
  logic                                          coh_line_error;
  logic                                          coh_line_hold;

  // Route port queues to subchannels
  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      for (int port = 0; port < NumAxiPorts; port++) begin
        subch_rd_valid[subch][port] = port_rd_valid[port][subch];
        subch_rd_req[subch][port] = port_rd_req[port][subch];
        port_rd_pop[port][subch] = subch_rd_pop[subch][port];
        subch_wr_valid[subch][port] = port_wr_valid[port][subch];
        port_wr_pop[port][subch] = subch_wr_pop[subch][port];
        subch_wbuf_valid[subch][port] = port_wbuf_valid[port][subch];
        subch_wbuf_wr[subch][port] = port_wbuf_wr[port][subch];
        port_wbuf_ready[port][subch] = subch_wbuf_ready[subch][port];
      end
      subch_wbuf_valid[subch][SourceCoh] = coh_wbuf_valid[subch];
      subch_wbuf_wr[subch][SourceCoh] = coh_wbuf_wr[subch];
    end
  end

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_subch
    // Activation tracking
    lmf_rh_track #(
        .Cfg(Cfg),
        .be_act_t(be_act_t),
        .be_ref_t(be_ref_t),
        .manage_req_t(manage_req_t)
    ) u_rh_track (
        .clk(clk),
        .rst_n(rst_sync_n),
        .regs(rh_regs),
        .open(be_open[subch]),
        .be_act_valid(be_act_valid[subch]),
        .be_act(be_act[subch]),
        .be_ref_valid(be_ref_valid[subch]),
        .be_ref(be_ref[subch]),
        .manage_valid(manage_valid[subch]),
        .manage_ready(manage_ready[subch]),
        .manage(manage[subch]),
        .bank_hold(bank_hold[subch]),
        .idle(rh_idle[subch]),
        .request_taken(rh_request_taken[subch]),
        .held_any(rh_held_any[subch]),
        .manage_error(rh_manage_error[subch])
    );

    lmf_subch #(
        .Cfg(Cfg),
        .Subch(subch),
        .line_req_t(line_req_t),
        .alloc_t(alloc_t),
        .wbuf_wr_t(wbuf_wr_t),
        .be_cmd_t(be_cmd_t),
        .be_evt_t(be_evt_t),
        .pick_t(pick_t)
    ) u_subch (
        .clk(clk),
        .rst_n(rst_sync_n),
        .admit_regs(admit_regs),
        .sched_regs(sched_regs),
        .port_eligible(port_eligible[subch]),
        .port_admissible(subch_admissible[subch]),
        .qos_urgent(qos_urgent[subch]),
        .rd_req_valid(subch_rd_valid[subch]),
        .rd_req(subch_rd_req[subch]),
        .rd_req_pop(subch_rd_pop[subch]),
        .wr_req_valid(subch_wr_valid[subch]),
        .wr_req(port_wr_req),
        .wr_req_pop(subch_wr_pop[subch]),
        .coh_req_valid(coh_req_valid_subch[subch]),
        .coh_req(coh_line_req[subch]),
        .coh_req_pop(coh_req_pop[subch]),
        .alloc(alloc[subch]),
        .wbuf_wr_valid(subch_wbuf_valid[subch]),
        .wbuf_wr(subch_wbuf_wr[subch]),
        .wbuf_wr_ready(subch_wbuf_ready[subch]),
        .be_open(be_open[subch]),
        .be_cmd_valid(be_cmd_valid[subch]),
        .be_cmd(be_cmd[subch]),
        .be_cmd_credit(be_cmd_credit[subch] && be_open[subch]),
        .be_evt_valid(be_evt_valid[subch]),
        .be_evt(be_evt[subch]),
        .be_refresh_busy(be_refresh_busy[subch]),
        .be_set_refresh_due(be_set_refresh_due[subch]),
        .be_set_refresh_busy(be_set_refresh_busy[subch]),
        .be_set_idle(be_set_idle[subch]),
        .bank_hold(bank_hold[subch]),
        .rob_free_valid(rob_free_valid[subch]),
        .rob_free_line(rob_free_line[subch]),
        .rob_free_source(rob_free_source[subch]),
        .fwd_valid(fwd_valid[subch]),
        .fwd_line(fwd_line[subch]),
        .fwd_data(fwd_data[subch]),
        .fwd_credit_return(fwd_credit_return[subch]),
        .pick(pick[subch]),
        .admit_evt(admit_evt[subch]),
        .pick_evt(pick_evt[subch]),
        .empty(subch_empty[subch]),
        .mode(subch_mode[subch]),
        .class_occupancy(class_occupancy[subch])
    );
  end

  // Reorder buffer
  logic rob_empty;

  lmf_rob #(
      .Cfg(Cfg),
      .alloc_t(alloc_t),
      .be_ret_t(be_ret_t),
      .ring_slot_t(ring_slot_t),
      .rob_line_out_t(rob_line_out_t)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ring_push(ring_push),
      .ring_slot(ring_slot),
      .ring_next_slot(ring_next_slot),
      .ring_full(ring_full),
      .alloc(alloc),
      .be_ret_valid(be_ret_valid & be_open),
      .be_ret(be_ret),
      .fwd_valid(fwd_valid),
      .fwd_line(fwd_line),
      .fwd_data(fwd_data),
      .fwd_credit_return(fwd_credit_return),
      .rline_valid(rline_valid),
      .rline(rline),
      .rline_credit(rline_credit),
      .coh_line_valid(coh_line_valid),
      .coh_line_tag(coh_line_tag),
      .coh_line_data(coh_line_data),
      .coh_line_error(coh_line_error),
      .coh_line_hold(coh_line_hold),
      .free_valid(rob_free_valid),
      .free_line(rob_free_line),
      .free_source(rob_free_source),
      .empty(rob_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // The error capture finds the erring line itself from the return.
      .error_valid()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Coherent port
  logic [NumSubch-1:0] coh_wbuf_ready;

  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      coh_wbuf_ready[subch] = subch_wbuf_ready[subch][SourceCoh];
    end
  end

  if (Cfg.coh_en) begin : g_coh
    lmf_coh_port #(
        .Cfg(Cfg),
        .coh_req_t(coh_req_t),
        .coh_rsp_t(coh_rsp_t),
        .line_req_t(line_req_t),
        .alloc_t(alloc_t),
        .wbuf_wr_t(wbuf_wr_t),
        .pick_t(pick_t)
    ) u_coh_port (
        .clk(clk),
        .rst_n(rst_sync_n),
        .open(ports_open),
        .quiesce(quiesce),
        .map_regs(map_regs),
        .coh_req_valid(coh_req_valid),
        .coh_req(coh_req),
        .coh_credit_grant(coh_credit_grant),
        .coh_credit_return(coh_credit_return),
        .coh_quiesce_req(coh_quiesce_req),
        .coh_rsp_valid(coh_rsp_valid),
        .coh_rsp(coh_rsp),
        .req_valid(coh_req_valid_subch),
        .req(coh_line_req),
        .req_pop(coh_req_pop),
        .alloc(alloc),
        .wbuf_wr_valid(coh_wbuf_valid),
        .wbuf_wr(coh_wbuf_wr),
        .wbuf_wr_ready(coh_wbuf_ready),
        .pick(pick),
        .line_valid(coh_line_valid),
        .line_tag(coh_line_tag),
        .line_data(coh_line_data),
        .line_error(coh_line_error),
        .line_hold(coh_line_hold),
        .credits_home(coh_credits_home),
        .busy(coh_busy),
        .credit_error(coh_credit_error),
        .credit_error_line(coh_credit_error_line),
        .decode_error(coh_decode_error),
        .decode_error_line(coh_decode_error_line)
    );
  end else begin : g_no_coh
    // Tie the absent port's outputs inactive and ignore its inputs
    assign coh_credit_grant = '0;
    assign coh_quiesce_req = 1'b0;
    assign coh_rsp_valid = 1'b0;
    assign coh_rsp = '0;
    assign coh_req_valid_subch = '0;
    assign coh_line_req = '0;
    assign coh_wbuf_valid = '0;
    assign coh_wbuf_wr = '0;
    assign coh_credits_home = 1'b1;
    assign coh_busy = 1'b0;
    assign coh_credit_error = 1'b0;
    assign coh_credit_error_line = '0;
    assign coh_decode_error = 1'b0;
    assign coh_decode_error_line = '0;
    assign coh_line_hold = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    // Inputs and results that only the coherent port reads.
    logic unused_coh;
    assign unused_coh = ^{coh_req_valid, coh_req, coh_credit_return, coh_req_pop, coh_wbuf_ready,
                          pick, coh_line_valid, coh_line_tag, coh_line_data, coh_line_error};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Idle
  assign idle = ports_open && !(|port_busy) && (&subch_empty) && rob_empty && coh_credits_home
      && !coh_busy && (&rh_idle);

`ifndef SYNTHESIS
  // Assertions
  closed_until_open :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      !ports_open |-> !(|axi_arready) && !(|axi_awready) && !(|axi_wready) && !pready);

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_assert_subch
    no_command_before_open :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        !be_open[subch] |-> !be_cmd_valid[subch]);
  end
`endif

endmodule
