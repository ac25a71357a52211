// Writes with gated W data

// One write driven by an object of its own. Its W beats wait for the writes
// booked ahead of it on the port and, for a copy, for the read that brings
// their data on source_port. While held is set, beats from hold_beat on wait
// for the test.
class wr_gated_driver;
  axi_master master;
  virtual lmf_axi_if vif;
  wr_monitor monitor;
  int port;
  axi_burst write;
  axi_burst source;
  int source_port;
  int unsigned ticket;
  bit held;
  int hold_beat;
  bit done;

  function new(lmf_env env, wr_monitor monitor, int port, axi_burst write, axi_burst source);
    this.master = env.master[port];
    this.vif = master.vif;
    this.monitor = monitor;
    this.port = port;
    this.write = write;
    this.source = source;
    this.source_port = port;
    this.ticket = book_write(env, port, write);
  endfunction

  task run();
    fork
      drive_aw();
      drive_w();
    join
  endtask

  task drive_aw();
    while (aw_serving[port] != ticket) @(posedge vif.clk);
    vif.aw <= write.ax();
    vif.awvalid_drive <= 1'b1;
    do @(negedge vif.clk); while (!(vif.awvalid && vif.awready));
    @(posedge vif.clk);
    vif.awvalid_drive <= 1'b0;
    aw_serving[port]++;
  endtask

  task drive_w();
    axi_w_t beat;
    while ((source != null && source.beats_seen <= source.len) || w_serving[port] != ticket) begin
      @(posedge vif.clk);
    end

    // Copy the read data beat by beat
    if (source != null) begin
      for (int i = 0; i <= write.len; i++) begin
        line_data_t data;
        bit [1:0] resp;
        monitor.take_probe(source_port, int'(source.id), data, resp);
        write.wdata[i] = data;
        write.wstrb[i] = '1;
      end
    end

    for (int i = 0; i <= write.len; i++) begin
      while (held && i >= hold_beat) @(posedge vif.clk);
      beat.data = write.wdata[i];
      beat.strb = write.wstrb[i];
      beat.last = i == write.len;
      vif.w <= beat;
      vif.wvalid_drive <= 1'b1;
      do @(negedge vif.clk); while (!(vif.wvalid && vif.wready));
      @(posedge vif.clk);
      vif.wvalid_drive <= 1'b0;
    end
    w_serving[port]++;
    done = 1;
  endtask
endclass

function automatic void start_gated(wr_gated_driver driver);
  fork
    driver.run();
  join_none
endfunction
