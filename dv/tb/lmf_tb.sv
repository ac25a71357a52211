// Luskentyre-MCFE top-level testbench

module lmf_tb;
  import lmf_pkg::*;
  import lmf_tb_pkg::*;
  import lmf_tests_pkg::*;

`ifdef LMF_BUILD_MIN
  localparam lmf_cfg_t Cfg = LmfCfgMin;
  localparam string BuildName = "min";
  localparam int BuildMin = 1;
`else
  localparam lmf_cfg_t Cfg = LmfCfgDefault;
  localparam string BuildName = "default";
  localparam int BuildMin = 0;
`endif

  logic clk = 1'b0;
  always #(ClockHalfPeriod) clk = ~clk;

  lmf_sys_if sys (.clk(clk));
  lmf_evt_if evt ();
  lmf_apb_if apb (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  // DUT port bundles
  axi_ax_t [NumAxiPorts-1:0] axi_aw;
  logic [NumAxiPorts-1:0] axi_awvalid;
  logic [NumAxiPorts-1:0] axi_awready;
  axi_w_t [NumAxiPorts-1:0] axi_w;
  logic [NumAxiPorts-1:0] axi_wvalid;
  logic [NumAxiPorts-1:0] axi_wready;
  axi_b_t [NumAxiPorts-1:0] axi_b;
  logic [NumAxiPorts-1:0] axi_bvalid;
  logic [NumAxiPorts-1:0] axi_bready;
  axi_ax_t [NumAxiPorts-1:0] axi_ar;
  logic [NumAxiPorts-1:0] axi_arvalid;
  logic [NumAxiPorts-1:0] axi_arready;
  axi_r_t [NumAxiPorts-1:0] axi_r;
  logic [NumAxiPorts-1:0] axi_rvalid;
  logic [NumAxiPorts-1:0] axi_rready;

  logic coh_req_valid;
  coh_req_t coh_req;
  logic [NumSubch-1:0] coh_credit_grant;
  logic [NumSubch-1:0] coh_credit_return;
  logic coh_quiesce_req;
  logic coh_rsp_valid;
  coh_rsp_t coh_rsp;

  logic [NumSubch-1:0] be_cmd_valid;
  be_cmd_t [NumSubch-1:0] be_cmd;
  logic [NumSubch-1:0] be_cmd_credit;
  logic [NumSubch-1:0] be_ret_valid;
  be_ret_t [NumSubch-1:0] be_ret;
  logic [NumSubch-1:0] be_evt_valid;
  be_evt_t [NumSubch-1:0] be_evt;
  logic [NumSubch-1:0][NumRanks-1:0] be_refresh_busy;
  logic [NumSubch-1:0][NumBankSets-1:0] be_set_refresh_due;
  logic [NumSubch-1:0][NumBankSets-1:0] be_set_refresh_busy;
  logic [NumSubch-1:0][NumBankSets-1:0] be_set_idle;
  logic [NumSubch-1:0] be_idle;
  logic [NumSubch-1:0] be_act_valid;
  be_act_t [NumSubch-1:0] be_act;
  logic [NumSubch-1:0] be_ref_valid;
  be_ref_t [NumSubch-1:0] be_ref;
  logic [NumSubch-1:0] manage_valid;
  logic [NumSubch-1:0] manage_ready;
  manage_req_t [NumSubch-1:0] manage;

  // Home node, driven and sampled through the environment
  logic home_req_valid = 1'b0;
  coh_pins_t coh_pins;
  assign coh_req_valid = home_req_valid & sys.rst_n;
  assign coh_pins = '{
          rst_n: sys.rst_n,
          req_valid: coh_req_valid,
          req: coh_req,
          grant: coh_credit_grant,
          quiesce_req: coh_quiesce_req,
          rsp_valid: coh_rsp_valid,
          rsp: coh_rsp
      };

  for (genvar port = 0; port < NumAxiPorts; port++) begin : g_axi
    lmf_axi_if axi (
        .clk  (clk),
        .rst_n(sys.rst_n)
    );
    assign axi_aw[port] = axi.aw;
    assign axi_awvalid[port] = axi.awvalid;
    assign axi.awready = axi_awready[port];
    assign axi_w[port] = axi.w;
    assign axi_wvalid[port] = axi.wvalid;
    assign axi.wready = axi_wready[port];
    assign axi.b = axi_b[port];
    assign axi.bvalid = axi_bvalid[port];
    assign axi_bready[port] = axi.bready;
    assign axi_ar[port] = axi.ar;
    assign axi_arvalid[port] = axi.arvalid;
    assign axi.arready = axi_arready[port];
    assign axi.r = axi_r[port];
    assign axi.rvalid = axi_rvalid[port];
    assign axi_rready[port] = axi.rready;
  end

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_be
    lmf_be_if be (
        .clk  (clk),
        .rst_n(sys.rst_n)
    );
    assign be.cmd_valid = be_cmd_valid[subch];
    assign be.cmd = be_cmd[subch];
    assign be_cmd_credit[subch] = be.cmd_credit;
    assign be_ret_valid[subch] = be.ret_valid;
    assign be_ret[subch] = be.ret;
    assign be_evt_valid[subch] = be.evt_valid;
    assign be_evt[subch] = be.evt;
    assign be_refresh_busy[subch] = be.refresh_busy;
    assign be_set_refresh_due[subch] = be.set_refresh_due;
    assign be_set_refresh_busy[subch] = be.set_refresh_busy;
    assign be.set_idle = be_set_idle[subch];
    assign be_idle[subch] = be.idle;
    assign be_act_valid[subch] = be.act_valid;
    assign be_act[subch] = be.act;
    assign be_ref_valid[subch] = be.ref_valid;
    assign be_ref[subch] = be.ref_report;
    assign be.manage_valid = manage_valid[subch];
    assign be.manage = manage[subch];
    assign manage_ready[subch] = be.manage_ready;
  end

  // A netlist has no parameters and each build is its own top
`ifndef LMF_GATE_LEVEL
  `define LMF_DUT lmf_top #(.Cfg(Cfg))
`elsif LMF_BUILD_MIN
  `define LMF_DUT lmf_top_min
`else
  `define LMF_DUT lmf_top
`endif
  `LMF_DUT dut (
      .clk                (clk),
      .rst_n              (sys.rst_n),
      .axi_aw             (axi_aw),
      .axi_awvalid        (axi_awvalid),
      .axi_awready        (axi_awready),
      .axi_w              (axi_w),
      .axi_wvalid         (axi_wvalid),
      .axi_wready         (axi_wready),
      .axi_b              (axi_b),
      .axi_bvalid         (axi_bvalid),
      .axi_bready         (axi_bready),
      .axi_ar             (axi_ar),
      .axi_arvalid        (axi_arvalid),
      .axi_arready        (axi_arready),
      .axi_r              (axi_r),
      .axi_rvalid         (axi_rvalid),
      .axi_rready         (axi_rready),
      .coh_req_valid      (coh_req_valid),
      .coh_req            (coh_req),
      .coh_credit_grant   (coh_credit_grant),
      .coh_credit_return  (coh_credit_return),
      .coh_quiesce_req    (coh_quiesce_req),
      .coh_rsp_valid      (coh_rsp_valid),
      .coh_rsp            (coh_rsp),
      .be_cmd_valid       (be_cmd_valid),
      .be_cmd             (be_cmd),
      .be_cmd_credit      (be_cmd_credit),
      .be_ret_valid       (be_ret_valid),
      .be_ret             (be_ret),
      .be_evt_valid       (be_evt_valid),
      .be_evt             (be_evt),
      .be_refresh_busy    (be_refresh_busy),
      .be_set_refresh_due (be_set_refresh_due),
      .be_set_refresh_busy(be_set_refresh_busy),
      .be_set_idle        (be_set_idle),
      .be_idle            (be_idle),
      .be_act_valid       (be_act_valid),
      .be_act             (be_act),
      .be_ref_valid       (be_ref_valid),
      .be_ref             (be_ref),
      .manage_valid       (manage_valid),
      .manage_ready       (manage_ready),
      .manage             (manage),
      .psel               (apb.psel),
      .penable            (apb.penable),
      .pwrite             (apb.pwrite),
      .paddr              (apb.paddr),
      .pwdata             (apb.pwdata),
      .pstrb              (apb.pstrb),
      .pprot              (apb.pprot),
      .prdata             (apb.prdata),
      .pready             (apb.pready),
      .pslverr            (apb.pslverr),
      .irq                (apb.irq),
      .admit_evt          (evt.admit_evt),
      .pick_evt           (evt.pick_evt)
  );

  // Probe admission and the read splitters of the RTL
  lmf_probe_if probe ();

`ifdef LMF_GATE_LEVEL
  assign probe.present = 1'b0;
`else
  assign probe.present = 1'b1;
  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_probe_admit
    line_req_t [NumAxiPorts-1:0] rd_heads;
    line_req_t [NumAxiPorts-1:0] wr_heads;
    line_req_t coh_head;
    logic [NumClasses-1:0] class_allowed;
    logic [NumBanks-1:0] bank_full;

    assign rd_heads = dut.g_subch[subch].u_subch.u_admit.rd_req;
    assign wr_heads = dut.g_subch[subch].u_subch.u_admit.wr_req;
    assign coh_head = dut.g_subch[subch].u_subch.u_admit.coh_req;
    assign class_allowed = dut.g_subch[subch].u_subch.u_admit.class_allowed;
    assign bank_full = dut.g_subch[subch].u_subch.u_admit.bank_full;

    assign probe.commit[subch] = dut.g_subch[subch].u_subch.u_admit.commit;
    assign probe.entry_available[subch] = dut.g_subch[subch].u_subch.u_admit.entry_available;
    assign probe.rob_line_available[subch] = dut.g_subch[subch].u_subch.u_admit.rob_line_available;
    assign probe.coh_head[subch] = dut.g_subch[subch].u_subch.u_admit.coh_req_valid;
    assign probe.coh_class_ok[subch] = class_allowed[coh_head.cls];
    assign probe.coh_write[subch] = coh_head.write;
    for (genvar port = 0; port < NumAxiPorts; port++) begin : g_port
      assign probe.rd_head[subch][port] = dut.g_subch[subch].u_subch.u_admit.rd_req_valid[port];
      assign probe.rd_class_ok[subch][port] = class_allowed[rd_heads[port].cls];
      assign probe.rd_rob_room[subch][port] =
          dut.g_subch[subch].u_subch.u_admit.rob_port_room[port];
      assign probe.rd_bank_ok[subch][port] = !bank_full[bank_of(rd_heads[port].dram)];
      assign probe.wr_head[subch][port] = dut.g_subch[subch].u_subch.u_admit.wr_req_valid[port];
      assign probe.wr_class_ok[subch][port] = class_allowed[wr_heads[port].cls];
      assign probe.wr_bank_ok[subch][port] = !bank_full[bank_of(wr_heads[port].dram)];
      assign probe.port_eligible[subch][port] =
          dut.g_subch[subch].u_subch.u_admit.port_eligible[port];
    end
  end

  for (genvar port = 0; port < NumAxiPorts; port++) begin : g_probe_read
    assign probe.split_push[port] = dut.g_port[port].u_port.u_read.queue_push;
    assign probe.queue_full[port] = dut.g_port[port].u_port.u_read.queue_full;
    assign probe.split_waiting[port] = !dut.g_port[port].u_port.u_read.burst_empty;
    assign probe.split_advance[port] = dut.g_port[port].u_port.u_read.advance;
    assign probe.split_memory[port] = dut.g_port[port].u_port.u_read.run_memory;
    assign probe.split_subch[port] = dut.g_port[port].u_port.u_read.run_subch;
    assign probe.ring_full[port] = dut.g_port[port].u_port.u_read.ring_full;
    assign probe.bursts_outstanding[port] = int'(dut.g_port[port].u_port.u_read.outstanding);
    assign probe.ring_slots_busy[port] = $countones(dut.u_rob.g_ring[port].u_ring.busy);
  end
`endif

  // Control outputs, checked known at every edge once reset has been applied
  logic [NumAxiPorts-1:0] port_readies;
  logic [NumAxiPorts-1:0] port_valids;
  logic [NumSubch-1:0] admit_valids;
  logic [NumSubch-1:0] pick_valids;
  assign port_readies = axi_awready | axi_wready | axi_arready;
  assign port_valids  = axi_bvalid | axi_rvalid;
  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_evt_valid
    assign admit_valids[subch] = evt.admit_evt[subch].valid;
    assign pick_valids[subch]  = evt.pick_evt[subch].valid;
  end

  logic [63:0] control_outputs;
  assign control_outputs = 64'({
    axi_awready,
    axi_wready,
    axi_arready,
    axi_bvalid,
    axi_rvalid,
    be_cmd_valid,
    coh_credit_grant,
    coh_quiesce_req,
    coh_rsp_valid,
    apb.pready,
    apb.irq,
    admit_valids,
    pick_valids,
    be_set_idle,
    manage_valid
  });

  // Outputs that must be low in reset
  logic [12:0] active_outputs;
  assign active_outputs = {
    |axi_awready,
    |axi_wready,
    |axi_arready,
    |axi_bvalid,
    |axi_rvalid,
    |be_cmd_valid,
    |coh_credit_grant,
    coh_rsp_valid,
    |{admit_valids, pick_valids},
    apb.irq,
    apb.pready,
    |be_set_idle,
    |manage_valid
  };

  function automatic string active_names();
    string names[13] = '{
        "awready",
        "wready",
        "arready",
        "bvalid",
        "rvalid",
        "be_cmd_valid",
        "coh_credit_grant",
        "coh_rsp_valid",
        "event valid",
        "irq",
        "pready",
        "be_set_idle",
        "manage_valid"
    };
    string list = "";
    for (int i = 0; i < 13; i++) begin
      if (active_outputs[12-i]) list = {list, list == "" ? "" : " ", names[i]};
    end
    return list;
  endfunction

  bit reset_seen = 0;
  bit [NumSubch-1:0] idle_seen;
  lmf_env env;

  // Check and sample at falling edges, where every signal has settled to the
  // value that the next rising edge takes.
  always @(negedge clk) begin
    if (reset_seen || !sys.rst_n) begin
      if ($isunknown(control_outputs)) error("control output unknown");
      if (!sys.rst_n && (|active_outputs)) begin
        error($sformatf("outputs active during reset: %s", active_names()));
      end
      if (sys.rst_n && idle_seen != '1 && (|{port_readies, coh_credit_grant, apb.pready})) begin
        error("port open before both back ends were seen idle");
      end
      for (int port = 0; port < NumAxiPorts; port++) begin
        if (axi_rvalid[port] === 1'b1 && $isunknown(
                {axi_r[port].id, axi_r[port].resp, axi_r[port].last}
            )) begin
          error($sformatf("port %0d: R beat with unknown ID, RESP or RLAST", port));
        end
        if (axi_bvalid[port] === 1'b1 && $isunknown(axi_b[port])) begin
          error($sformatf("port %0d: B with unknown fields", port));
        end
      end
    end

    // Track reset and the back ends seen idle since
    if (!sys.rst_n || sys.reset_pulse) begin
      reset_seen = 1'b1;
      idle_seen  = '0;
    end else if (reset_seen) begin
      idle_seen = idle_seen | be_idle;
    end

    if (env != null) begin
      env.home.pins = coh_pins;
      env.sample_edge();
      env.count_probes();
    end
  end

  always @(posedge clk) begin
    if (env != null) begin
      env.drive();
      home_req_valid <= env.home.req_valid;
      coh_req <= env.home.req;
      coh_credit_return <= env.home.credit_return;
    end
  end

  // Run the selected test under a cycle watchdog
  initial begin
    string test_name;
    lmf_test test;
    int unsigned seed;
    int failures;
    virtual lmf_axi_if axi_vifs[NumAxiPorts];
    virtual lmf_be_if be_vifs[NumSubch];

    sys.rst_n = 1'b0;
    sys_vif   = sys;
    axi_vifs  = '{g_axi[0].axi, g_axi[1].axi, g_axi[2].axi};
    be_vifs   = '{g_be[0].be, g_be[1].be};

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rd_smoke";
    seed = $get_initial_random_seed();
    $display("TEST %s SEED %0d BUILD %s starting", test_name, seed, BuildName);

    test = create_test(test_name);
    if (test == null) begin
      error($sformatf("no test named %s", test_name));
      finish_run(test_name, seed);
    end

    lmf_model_init(BuildMin, int'(seed));
    env = new(Cfg, BuildName, sys, evt, axi_vifs, be_vifs, apb);
    env.probe = probe;
    test.configure(env);
    env.start();

    fork
      begin
        env.reset_block(8);
        env.wait_open();
        test.run(env);
      end
      begin
        while (sys.cycle < test.budget) @(posedge clk);
        error($sformatf(
              "watchdog: test %s exceeded its budget of %0d cycles", test_name, test.budget));
      end
    join_any
    disable fork;

    finish_run(test_name, seed);
  end

  task automatic finish_run(string test_name, int unsigned seed);
    int model_errors;
    report_cover();
    model_errors = lmf_model_final(sys.cycle);
    if (model_errors != 0) error($sformatf("model reports %0d errors at the end", model_errors));
    if (error_count == 0) begin
      $display("TEST %s SEED %0d BUILD %s PASSED", test_name, seed, BuildName);
    end else begin
      $display("TEST %s SEED %0d BUILD %s FAILED (%0d errors)", test_name, seed, BuildName,
               error_count);
      $error("test failed");
    end
    $finish;
  endtask
endmodule
