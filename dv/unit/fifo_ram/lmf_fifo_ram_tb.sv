// RAM FIFO unit testbench

module lmf_fifo_ram_tb;
  import lmf_pkg::*;

  localparam int unsigned Depth = RingSlots;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PhaseCycles = 4000;
  localparam int unsigned NumPhases = 6;
  localparam int unsigned NumRandomPhases = 40;
  localparam int unsigned RandomPhaseCycles = 500;

  logic                       clk;
  logic                       rst_n;
  logic                       push;
  line_req_t                  push_data;
  logic                       full;
  logic                       pop;
  line_req_t                  pop_data;
  logic                       empty;
  logic      [CountWidth-1:0] count;

  lmf_fifo_ram #(
      .Depth (Depth),
      .data_t(line_req_t)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  line_req_t model[$];
  int unsigned errors = 0;
  int unsigned pushes = 0;
  int unsigned pops = 0;
  int unsigned full_cycles = 0;
  int unsigned both_cycles = 0;
  int unsigned stream_pops = 0;
  int unsigned stream_cycles = 0;
  int unsigned read_push_pop = 0;

  task automatic fail(string message);
    errors++;
    $error("lmf_fifo_ram_tb: %s", message);
  endtask

  // Compare the outputs with the reference queue
  task automatic check_outputs();
    if (empty != (model.size() == 0)) begin
      fail($sformatf("empty %0b with %0d entries queued", empty, model.size()));
    end
    if (count != CountWidth'(model.size())) begin
      fail($sformatf("count %0d against %0d", count, model.size()));
    end
    if (full != (model.size() == Depth)) begin
      fail($sformatf("full %0b with %0d entries queued", full, model.size()));
    end
    if (!empty && model.size() != 0 && pop_data !== model[0]) begin
      fail($sformatf("head %h, expected %h", pop_data, model[0]));
    end
  endtask

  function automatic line_req_t random_request();
    line_req_t request;
    request = '0;
    request.line = line_addr_t'({$urandom(), $urandom()});
    request.dram = dram_addr_t'($urandom());
    request.id = AxiIdWidth'($urandom());
    request.slot = slot_t'($urandom());
    request.nonmod = 1'($urandom());
    return request;
  endfunction

  // Run one cycle with the given push and pop chances in percent
  task automatic step(int unsigned push_chance, int unsigned pop_chance);
    check_outputs();
    push = !full && ($urandom_range(99) < push_chance);
    pop = !empty && ($urandom_range(99) < pop_chance);
    push_data = push ? random_request() : line_req_t'('x);
    @(posedge clk);
    if (pop) begin
      void'(model.pop_front());
      pops++;
    end
    if (push) begin
      model.push_back(push_data);
      pushes++;
    end
    if (u_dut.read_pending && push && pop) read_push_pop++;
    if (full) full_cycles++;
    if (push && pop) both_cycles++;
    #1;
  endtask

  // Push or pop until the queue holds level entries, within a bound
  task automatic move_to(int unsigned level);
    for (int unsigned cycle = 0; cycle < 4 * Depth && model.size() != level; cycle++) begin
      if (model.size() > level) step(0, 100);
      else step(100, 0);
    end
    if (model.size() != level) begin
      fail($sformatf("queue stuck at %0d entries on its way to %0d", model.size(), level));
    end
  endtask

  initial begin
    int unsigned push_chance[NumPhases] = '{30, 90, 100, 100, 50, 100};
    int unsigned pop_chance [NumPhases] = '{90, 30, 100, 0, 50, 100};

    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Random phases, each ending with a reset in the middle of traffic
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      $display("lmf_fifo_ram_tb: phase %0d, push %0d%%, pop %0d%%", phase, push_chance[phase],
               pop_chance[phase]);
      for (int unsigned cycle = 0; cycle < PhaseCycles; cycle++) begin
        step(push_chance[phase], pop_chance[phase]);
      end
      $display("lmf_fifo_ram_tb: %0d queued, %0d pushes, %0d pops so far", model.size(), pushes,
               pops);
      if (phase == 1 || phase == 4) begin
        $display("lmf_fifo_ram_tb: reset with %0d queued", model.size());
        rst_n = 1'b0;
        push  = 1'b0;
        pop   = 1'b0;
        model.delete();
        #1;
        check_outputs();
        @(posedge clk);
        #1;
        rst_n = 1'b1;
      end
    end

    // Random phases of random push and pop chances
    for (int unsigned phase = 0; phase < NumRandomPhases; phase++) begin
      int unsigned push_percent = $urandom_range(100, 10);
      int unsigned pop_percent = $urandom_range(100, 10);
      for (int unsigned cycle = 0; cycle < RandomPhaseCycles; cycle++) begin
        step(push_percent, pop_percent);
      end
    end
    $display("lmf_fifo_ram_tb: %0d random phases, %0d queued, %0d pushes, %0d pops so far",
             NumRandomPhases, model.size(), pushes, pops);

    // Stream one push and one pop per cycle at every fill level
    for (int unsigned level = 0; level < Depth; level++) begin
      move_to(level);
      if (level == 0) begin
        step(100, 0);
      end
      for (int unsigned cycle = 0; cycle < 40; cycle++) begin
        step(100, 100);
        stream_cycles++;
        if (pop) stream_pops++;
      end
    end
    $display("lmf_fifo_ram_tb: streaming, %0d pops in %0d cycles", stream_pops, stream_cycles);
    if (stream_pops != stream_cycles) begin
      fail("a bubble in one push and one pop per cycle");
    end

    // Drain, checking the head reaches the model's oldest entry every cycle
    move_to(0);
    check_outputs();

    if (full_cycles == 0) fail("the queue never filled");
    if (read_push_pop == 0) fail("no push and pop while a RAM word arrived");
    if (both_cycles < PhaseCycles)
      fail($sformatf("only %0d cycles pushed and popped", both_cycles));
    $display("lmf_fifo_ram_tb: %0d pushes, %0d pops, %0d cycles full, %0d with push and pop",
             pushes, pops, full_cycles, both_cycles);
    $display("lmf_fifo_ram_tb: %0d cycles with a push and a pop as a RAM word arrived",
             read_push_pop);
    if (errors == 0) begin
      $display("lmf_fifo_ram_tb: PASS");
    end else begin
      $error("lmf_fifo_ram_tb: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
