// Write buffer unit testbench

module lmf_wbuf_tb #(
    parameter bit MinBuild = 1'b0
);
  import lmf_pkg::*;

  localparam lmf_cfg_t Cfg = MinBuild ? LmfCfgMin : LmfCfgDefault;
  localparam int unsigned NumCycles = 20000;
  localparam int unsigned ResetCycle = NumCycles / 2;
  localparam int unsigned CohWriter = NumSources - 1;
  localparam int unsigned MinBypassHits = 200;

  logic                         clk;
  logic                         rst_n;
  logic       [ NumSources-1:0] wr_valid;
  wbuf_wr_t   [ NumSources-1:0] wr;
  logic       [ NumSources-1:0] wr_ready;
  alloc_t                       alloc;
  logic                         rd_valid;
  entry_t                       rd_entry;
  pick_t                        pick;
  line_data_t                   rd_data;
  line_mask_t                   rd_mask;
  logic       [PoolEntries-1:0] data_complete;
  logic       [PoolEntries-1:0] data_complete_q;
  logic       [PoolEntries-1:0] complete_now;
  logic       [PoolEntries-1:0] all_bytes;

  lmf_wbuf #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_valid       (wr_valid),
      .wr             (wr),
      .wr_ready       (wr_ready),
      .alloc          (alloc),
      .rd_valid       (rd_valid),
      .rd_entry       (rd_entry),
      .pick           (pick),
      .rd_data        (rd_data),
      .rd_mask        (rd_mask),
      .data_complete  (data_complete),
      .data_complete_q(data_complete_q),
      .complete_now   (complete_now),
      .all_bytes      (all_bytes)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference state
  logic        [7:0] model_data       [PoolEntries] [StrbWidth];
  line_mask_t        model_enable     [PoolEntries];
  logic              model_complete   [PoolEntries];
  logic              model_allocated  [PoolEntries];

  // Read expected in the next cycle
  logic              expect_read;
  entry_t            expect_entry;
  line_mask_t        expect_mask;
  logic        [7:0] expect_data      [  StrbWidth];

  int unsigned       errors;
  int unsigned       lines_written;
  int unsigned       merges_written;
  int unsigned       bypass_hits;
  int unsigned       collisions;
  logic              read_forwarded;
  entry_t            read_other_entry;
  int unsigned       reads_checked;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("lmf_wbuf_tb: %s at %0t", what, $time);
    end
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < DataWidth / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic line_mask_t random_strobe();
    line_mask_t value;
    case ($urandom_range(
        3
    ))
      0: value = '1;
      1: value = {$urandom(), $urandom()};
      2: value = {$urandom(), $urandom()} & {$urandom(), $urandom()};
      default: value = line_mask_t'(1) << $urandom_range(StrbWidth - 1);
    endcase
    return value;
  endfunction

  function automatic entry_t random_allocated_entry();
    entry_t entry;
    entry = entry_t'($urandom_range(PoolEntries - 1));
    for (int tries = 0; tries < PoolEntries && !model_allocated[entry]; tries++) begin
      entry = entry + 1'b1;
    end
    return entry;
  endfunction

  function automatic void clear_model();
    for (int entry = 0; entry < PoolEntries; entry++) begin
      model_enable[entry]    = '0;
      model_complete[entry]  = 1'b0;
      model_allocated[entry] = 1'b0;
    end
    expect_read = 1'b0;
  endfunction

  // Compare registered outputs with the reference
  task automatic check_state();
    for (int entry = 0; entry < PoolEntries; entry++) begin
      // A line being allocated to a new write shows no old state
      logic hidden;
      hidden = alloc.valid && alloc.req.write && !alloc.merged && alloc.entry == entry_t'(entry);
      if (data_complete[entry] !== (model_complete[entry] && !hidden)) begin
        fail($sformatf("data_complete[%0d] is %b", entry, data_complete[entry]));
      end
      if (data_complete_q[entry] !== model_complete[entry]) begin
        fail($sformatf("data_complete_q[%0d] is %b", entry, data_complete_q[entry]));
      end
      if (all_bytes[entry] !== ((&model_enable[entry]) && !hidden)) begin
        fail($sformatf("all_bytes[%0d] is %b", entry, all_bytes[entry]));
      end
    end
    if (expect_read) begin
      reads_checked++;
      if (rd_mask !== expect_mask) begin
        fail($sformatf("rd_mask %h, expected %h", rd_mask, expect_mask));
      end
      for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
        if (expect_mask[byte_index] && rd_data[byte_index*8+:8] !== expect_data[byte_index]) begin
          fail($sformatf(
               "rd_data byte %0d is %h, expected %h",
               byte_index,
               rd_data[byte_index*8+:8],
               expect_data[byte_index]
               ));
        end
      end
    end
  endtask

  // Name a write in alloc and offer its line from the writer that alloc names
  function automatic void admit_write(int unsigned writer, entry_t entry, logic merged,
                                      line_data_t data, line_mask_t strobe);
    alloc            = '0;
    alloc.valid      = 1'b1;
    alloc.entry      = entry;
    alloc.req.write  = 1'b1;
    alloc.req.source = source_t'(writer);
    alloc.merged     = merged;
    alloc.target     = merged ? entry : '0;
    wr_valid         = '0;
    wr_valid[writer] = 1'b1;
    wr[writer].entry = entry;
    wr[writer].data  = data;
    wr[writer].strb  = strobe;
    wr[writer].last  = 1'b1;
  endfunction

  // Admit at most one request, with the line of a write, and offer a read
  task automatic drive_inputs();
    int unsigned percent;
    int unsigned writer;

    wr_valid = '0;
    alloc    = '0;
    percent  = $urandom_range(99);
    writer   = Cfg.coh_en ? $urandom_range(NumSources - 1) : $urandom_range(NumAxiPorts - 1);
    if (percent < 40) begin
      admit_write(writer, entry_t'($urandom_range(PoolEntries - 1)), 1'b0, random_line(),
                  random_strobe());
    end else if (percent < 70) begin
      admit_write(writer, random_allocated_entry(), 1'b1, random_line(), random_strobe());
    end else if (percent < 80) begin
      alloc            = '0;
      alloc.valid      = 1'b1;
      alloc.entry      = entry_t'($urandom_range(PoolEntries - 1));
      alloc.req.source = source_t'(writer);
    end

    rd_valid = $urandom_range(99) < 70;
    rd_entry = random_allocated_entry();
    read_forwarded = $urandom_range(99) < 30;
    read_other_entry = entry_t'($urandom_range(PoolEntries - 1));
    if (|wr_valid && $urandom_range(99) < 50) begin
      rd_entry = alloc.entry;
    end
  endtask

  // Check the write port and apply the coming edge to the reference
  task automatic check_and_apply();
    int                     writers;
    int                     writer;
    logic [PoolEntries-1:0] complete_expected;

    writers = 0;
    writer  = -1;
    for (int source = 0; source < NumSources; source++) begin
      if (wr_valid[source]) begin
        writers++;
        writer = source;
      end
    end
    if (writers > 1) begin
      fail("bench offered more than one line");
    end
    if (wr_ready !== wr_valid) begin
      fail($sformatf("wr_ready %b with wr_valid %b", wr_ready, wr_valid));
    end

    complete_expected = '0;
    if (writer >= 0) begin
      complete_expected[wr[writer].entry] = 1'b1;
    end
    if (complete_now !== complete_expected) begin
      fail($sformatf("complete_now %h, expected %h", complete_now, complete_expected));
    end

    // Clear a new write line, then add its line
    if (alloc.valid && alloc.req.write && !alloc.merged) begin
      model_enable[alloc.entry]    = '0;
      model_complete[alloc.entry]  = 1'b0;
      model_allocated[alloc.entry] = 1'b1;
    end
    if (writer >= 0) begin
      if (alloc.merged) merges_written++;
      else lines_written++;
      for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
        if (wr[writer].strb[byte_index]) begin
          model_data[wr[writer].entry][byte_index] = wr[writer].data[byte_index*8+:8];
        end
      end
      model_enable[wr[writer].entry]   = model_enable[wr[writer].entry] | wr[writer].strb;
      model_complete[wr[writer].entry] = 1'b1;
      if (rd_valid && rd_entry == wr[writer].entry) begin
        collisions++;
        if (wr[writer].strb != '0) bypass_hits++;
      end
    end

    expect_read = rd_valid;
    if (rd_valid) begin
      expect_entry = rd_entry;
      expect_mask  = model_enable[rd_entry];
      for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
        expect_data[byte_index] = model_data[rd_entry][byte_index];
      end
    end
  endtask

  // Name last cycle's read in the registered pick, as a write or a forwarded read
  task automatic register_pick();
    pick = '0;
    if (expect_read) begin
      pick.valid = 1'b1;
      if (read_forwarded) begin
        pick.forwarded    = 1'b1;
        pick.entry        = read_other_entry;
        pick.source_entry = expect_entry;
      end else begin
        pick.write = 1'b1;
        pick.entry = expect_entry;
      end
    end
  endtask

  // Write a line at the edge at which it is read, and check that the new bytes win
  task automatic directed_collision(entry_t entry, line_mask_t strobe);
    line_data_t  old_data;
    line_data_t  new_data;
    int unsigned collisions_before;

    old_data = random_line();
    new_data = random_line();

    // Give the line known contents
    admit_write(0, entry, 1'b0, old_data, '1);
    rd_valid = 1'b0;
    #1;
    check_and_apply();
    @(negedge clk);
    register_pick();

    // Count from here, since a collision of the cycle before this task is
    // counted at the first edge above
    collisions_before = u_dut.collisions;

    // Read it while a merged line is written
    admit_write(NumAxiPorts - 1, entry, 1'b1, new_data, strobe);
    rd_valid = 1'b1;
    rd_entry = entry;
    read_forwarded = 1'b0;
    #1;
    check_and_apply();
    @(negedge clk);
    register_pick();
    wr_valid = '0;
    alloc = '0;
    rd_valid = 1'b0;
    #1;
    check_state();
    for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
      logic [7:0] want;
      want = strobe[byte_index] ? new_data[byte_index*8+:8] : old_data[byte_index*8+:8];
      if (rd_data[byte_index*8+:8] !== want) begin
        fail($sformatf(
             "directed collision on line %0d: byte %0d is %h, expected %h",
             entry,
             byte_index,
             rd_data[byte_index*8+:8],
             want
             ));
      end
    end
    check_and_apply();
    @(negedge clk);
    register_pick();

    // The collision is counted at the edge after the read data appears
    if (u_dut.collisions != collisions_before + 1) begin
      fail($sformatf(
           "directed collision on line %0d counted %0d times",
           entry,
           u_dut.collisions - collisions_before
           ));
    end
  endtask

  initial begin
    errors         = 0;
    lines_written  = 0;
    merges_written = 0;
    bypass_hits    = 0;
    collisions     = 0;
    reads_checked  = 0;
    wr_valid       = '0;
    wr             = '0;
    alloc          = '0;
    rd_valid       = 1'b0;
    rd_entry       = '0;
    read_forwarded = 1'b0;
    pick           = '0;
    clear_model();

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Write every line once so that merges have targets
    for (int entry = 0; entry < PoolEntries; entry++) begin
      admit_write(entry % NumAxiPorts, entry_t'(entry), 1'b0, random_line(), random_strobe());
      #1;
      check_and_apply();
      @(negedge clk);
    end
    alloc    = '0;
    wr_valid = '0;
    #1;

    for (int cycle = 0; cycle < NumCycles; cycle++) begin
      if (cycle == ResetCycle) begin
        $display("lmf_wbuf_tb: reset in mid-traffic at cycle %0d", cycle);
        rst_n    = 1'b0;
        wr_valid = '0;
        alloc    = '0;
        rd_valid = 1'b0;
        clear_model();
        collisions = 0;
        @(negedge clk);
        pick  = '0;
        rst_n = 1'b1;
        for (int entry = 0; entry < PoolEntries; entry++) begin
          admit_write(entry % NumAxiPorts, entry_t'(entry), 1'b0, random_line(), random_strobe());
          #1;
          check_and_apply();
          @(negedge clk);
        end
        alloc    = '0;
        wr_valid = '0;
        #1;
      end

      check_state();
      drive_inputs();
      #1;
      check_and_apply();
      @(negedge clk);
      register_pick();
      wr_valid = '0;
      alloc    = '0;

      // Let the read outputs settle on the new pick
      #1;

      if (cycle % 5000 == 4999) begin
        $display(
            "lmf_wbuf_tb: cycle %0d, %0d lines, %0d merges, %0d reads checked, %0d bypass hits",
            cycle + 1, lines_written, merges_written, reads_checked, bypass_hits);
      end
    end
    check_state();

    // Directed collisions with a partial, a full and an empty strobe
    $display("lmf_wbuf_tb: directed reads of lines written at the same edge");
    wr_valid = '0;
    directed_collision(entry_t'(5), line_mask_t'(64'h00FF_00FF_0F0F_3C3C));
    directed_collision(entry_t'(17), '1);
    directed_collision(entry_t'(63), line_mask_t'(64'h8000_0000_0000_0001));
    directed_collision(entry_t'(40), '0);

    if (u_dut.collisions != collisions) begin
      fail($sformatf(
           "write buffer counted %0d collisions, the bench saw %0d", u_dut.collisions, collisions));
    end
    if (bypass_hits < MinBypassHits) begin
      fail($sformatf("only %0d same-cycle read and write hits", bypass_hits));
    end
    $display("lmf_wbuf_tb: %0d lines, %0d merges, %0d reads, %0d bypass hits", lines_written,
             merges_written, reads_checked, bypass_hits);
    $display("lmf_wbuf_tb: %0d collisions counted by the write buffer", u_dut.collisions);
    if (errors == 0) begin
      $display("lmf_wbuf_tb: PASS");
    end else begin
      $error("lmf_wbuf_tb: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
