// Reset from unknown state

module lmf_reset_x_tb;
  import lmf_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int ResetCycles = 16;
  localparam int OpenCycles = 64;
  localparam int TrailCycles = 16;
  localparam logic [11:0] StatusOffset = 12'h014;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  logic [NumAxiPorts-1:0] axi_awready;
  logic [NumAxiPorts-1:0] axi_wready;
  axi_b_t [NumAxiPorts-1:0] axi_b;
  logic [NumAxiPorts-1:0] axi_bvalid;
  logic [NumAxiPorts-1:0] axi_arready;
  axi_r_t [NumAxiPorts-1:0] axi_r;
  logic [NumAxiPorts-1:0] axi_rvalid;
  logic [NumSubch-1:0] coh_credit_grant;
  logic coh_quiesce_req;
  logic coh_rsp_valid;
  coh_rsp_t coh_rsp;
  logic [NumSubch-1:0] be_cmd_valid;
  be_cmd_t [NumSubch-1:0] be_cmd;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  admit_evt_t [NumSubch-1:0] admit_evt;
  pick_evt_t [NumSubch-1:0] pick_evt;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic [11:0] paddr = '0;

`ifdef LMF_BUILD_MIN
  `define LMF_RESET_DUT lmf_top_min
`else
  `define LMF_RESET_DUT lmf_top
`endif

  // Idle inputs: no valid, zero payloads, back ends idle
  `LMF_RESET_DUT dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .axi_aw           ('0),
      .axi_awvalid      ('0),
      .axi_awready      (axi_awready),
      .axi_w            ('0),
      .axi_wvalid       ('0),
      .axi_wready       (axi_wready),
      .axi_b            (axi_b),
      .axi_bvalid       (axi_bvalid),
      .axi_bready       ('0),
      .axi_ar           ('0),
      .axi_arvalid      ('0),
      .axi_arready      (axi_arready),
      .axi_r            (axi_r),
      .axi_rvalid       (axi_rvalid),
      .axi_rready       ('0),
      .coh_req_valid    (1'b0),
      .coh_req          ('0),
      .coh_credit_grant (coh_credit_grant),
      .coh_credit_return('0),
      .coh_quiesce_req  (coh_quiesce_req),
      .coh_rsp_valid    (coh_rsp_valid),
      .coh_rsp          (coh_rsp),
      .be_cmd_valid     (be_cmd_valid),
      .be_cmd           (be_cmd),
      .be_cmd_credit    ('0),
      .be_ret_valid     ('0),
      .be_ret           ('0),
      .be_evt_valid     ('0),
      .be_evt           ('0),
      .be_refresh_busy  ('0),
      .be_idle          ('1),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (1'b0),
      .paddr            (paddr),
      .pwdata           ('0),
      .pstrb            ('0),
      .pprot            ('0),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .admit_evt        (admit_evt),
      .pick_evt         (pick_evt)
  );

  int cycle = 0;
  int failures = 0;
  int checked = 0;
  bit checking = 1'b0;
  string phase = "reset";
  string failed_outputs[string];

  function automatic void expect_known(string name, logic [7:0] value);
    checked++;
    if (!$isunknown(value)) return;
    failures++;
    if (!failed_outputs.exists(name)) begin
      failed_outputs[name] = phase;
      $display("reset_x: cycle %0d (%s): %s is %b", cycle, phase, name, value);
    end
  endfunction

  // Check every control output at the falling edge
  always @(negedge clk) begin
    cycle++;
    if (checking) begin
      expect_known("axi_awready", 8'(axi_awready));
      expect_known("axi_wready", 8'(axi_wready));
      expect_known("axi_arready", 8'(axi_arready));
      expect_known("axi_bvalid", 8'(axi_bvalid));
      expect_known("axi_rvalid", 8'(axi_rvalid));
      expect_known("coh_credit_grant", 8'(coh_credit_grant));
      expect_known("coh_quiesce_req", 8'(coh_quiesce_req));
      expect_known("coh_rsp_valid", 8'(coh_rsp_valid));
      expect_known("be_cmd_valid", 8'(be_cmd_valid));
      expect_known("pready", 8'(pready));
      expect_known("pslverr", 8'(pslverr));
      expect_known("irq", 8'(irq));
      for (int subch = 0; subch < NumSubch; subch++) begin
        expect_known($sformatf("admit_evt[%0d].valid", subch), 8'(admit_evt[subch].valid));
        expect_known($sformatf("pick_evt[%0d].valid", subch), 8'(pick_evt[subch].valid));
      end
    end
  end

  // Read STATUS over APB and check IDLE and MODE
  task automatic read_status();
    int waited = 0;
    @(posedge clk);
    psel  <= 1'b1;
    paddr <= StatusOffset;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < 8);
    if (pready !== 1'b1) begin
      failures++;
      $display("reset_x: STATUS read got no PREADY in %0d cycles", waited);
    end else begin
      $display("reset_x: STATUS reads 0x%08h, IDLE %b, PSLVERR %b", prdata, prdata[0], pslverr);
      if ($isunknown({prdata[9:8], prdata[0]}) || pslverr !== 1'b0) begin
        failures++;
        $display("reset_x: STATUS read returned unknown IDLE or MODE, or an error");
      end
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // Count the payload bits still unknown while their valid is low
  function automatic int unknown_payload_bits();
    int count = 0;
    for (int port = 0; port < NumAxiPorts; port++) begin
      if (axi_bvalid[port] === 1'b0) count += $countbits(axi_b[port], 1'bx, 1'bz);
      if (axi_rvalid[port] === 1'b0) count += $countbits(axi_r[port], 1'bx, 1'bz);
    end
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (be_cmd_valid[subch] === 1'b0) count += $countbits(be_cmd[subch], 1'bx, 1'bz);
    end
    if (coh_rsp_valid === 1'b0) count += $countbits(coh_rsp, 1'bx, 1'bz);
    return count;
  endfunction

  initial begin
    $display("reset_x: rst_n low for %0d cycles from time 0, every register unknown", ResetCycles);

    // Check from the second reset cycle, after the asynchronous reset has settled
    @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles - 1) @(posedge clk);

    // Release between edges and watch the block open
    #(HalfPeriod / 2);
    rst_n = 1'b1;
    phase = "after release";
    $display("reset_x: rst_n released at cycle %0d", cycle);
    repeat (OpenCycles) @(posedge clk);
    $display("reset_x: %0d cycles after release, AWREADY %b WREADY %b ARREADY %b", OpenCycles,
             axi_awready, axi_wready, axi_arready);

    // A STATUS read completes only once the block has opened
    phase = "STATUS read";
    read_status();
    repeat (TrailCycles) @(posedge clk);

    $display("reset_x: %0d output checks, %0d unknown, %0d payload bits unknown with valid low",
             checked, failures, unknown_payload_bits());
    if (failures == 0) begin
      $display("reset_x: PASSED");
    end else begin
      $display("reset_x: FAILED");
      $error("control outputs unknown after reset from X");
    end
    $finish;
  end
endmodule
