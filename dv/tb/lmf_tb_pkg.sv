// Testbench classes

package lmf_tb_pkg;
  import lmf_pkg::*;

  `include "lmf_model_dpi.svh"

  localparam logic [1:0] RespExclusiveOkay = 2'b01;
  localparam int ClockHalfPeriod = 5;

  virtual lmf_sys_if sys_vif;
  int unsigned error_count;
  int unsigned error_print_limit = 40;

  function automatic void error(string message);
    error_count++;
    if (error_count <= error_print_limit) begin
      $display("[%0d] ERROR: %s", sys_vif.cycle, message);
    end else if (error_count == error_print_limit + 1) begin
      $display("ERROR: further errors are counted but not printed");
    end
  endfunction

  // Declare the covergroup's class last. Verilator no longer finds the
  // built-in mailbox class once it has read a covergroup.
  typedef class lmf_plan_cover;

  // Cover points, counted by name and sampled into the plan's covergroup
  int unsigned cover_counts[string];
  lmf_plan_cover plan_cover;

  // Restore the calling thread's random state after building the collector.
  // Creating an object draws from that state, and the stimulus of every seed
  // must stay as it was without coverage.
  function automatic void make_plan_cover();
    process thread = process::self();
    string  state = thread.get_randstate();
    plan_cover = new();
    thread.set_randstate(state);
  endfunction

  function automatic void cover_hit(string name);
    cover_counts[name]++;
    if (plan_cover == null) make_plan_cover();
    plan_cover.hit(name);
  endfunction

  // Build the collector at the end too, so that a run without hits still
  // writes every bin
  function automatic void report_cover();
    if (plan_cover == null) make_plan_cover();
    foreach (cover_counts[name]) $display("COVER %s %0d", name, cover_counts[name]);
  endfunction

  // The model prints its own details; count a non-zero return as an error
  function automatic void check_model(int rc, string what);
    if (rc != 0) error($sformatf("model reported an error at %s", what));
  endfunction

  `include "lmf_line_ref.svh"
  `include "lmf_axi_master.svh"
  `include "lmf_be_model.svh"
  `include "lmf_apb_driver.svh"
  `include "lmf_coh_home.svh"
  `include "lmf_env.svh"
  `include "lmf_plan_cover.svh"

endpackage
