// Luskentyre-MCFE top level, min build

module lmf_top_min
  import lmf_pkg::*;
#(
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

  lmf_top #(
      .Cfg(LmfCfgMin),
      .be_act_t(be_act_t),
      .be_ref_t(be_ref_t),
      .manage_req_t(manage_req_t)
  ) u_top (
      .clk(clk),
      .rst_n(rst_n),
      .axi_aw(axi_aw),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_w(axi_w),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_b(axi_b),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_ar(axi_ar),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_r(axi_r),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .coh_req_valid(coh_req_valid),
      .coh_req(coh_req),
      .coh_credit_grant(coh_credit_grant),
      .coh_credit_return(coh_credit_return),
      .coh_quiesce_req(coh_quiesce_req),
      .coh_rsp_valid(coh_rsp_valid),
      .coh_rsp(coh_rsp),
      .be_cmd_valid(be_cmd_valid),
      .be_cmd(be_cmd),
      .be_cmd_credit(be_cmd_credit),
      .be_ret_valid(be_ret_valid),
      .be_ret(be_ret),
      .be_evt_valid(be_evt_valid),
      .be_evt(be_evt),
      .be_refresh_busy(be_refresh_busy),
      .be_set_refresh_due(be_set_refresh_due),
      .be_set_refresh_busy(be_set_refresh_busy),
      .be_set_idle(be_set_idle),
      .be_idle(be_idle),
      .be_act_valid(be_act_valid),
      .be_act(be_act),
      .be_ref_valid(be_ref_valid),
      .be_ref(be_ref),
      .manage_valid(manage_valid),
      .manage_ready(manage_ready),
      .manage(manage),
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
      .admit_evt(admit_evt),
      .pick_evt(pick_evt)
  );

endmodule
