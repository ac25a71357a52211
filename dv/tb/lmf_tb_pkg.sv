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

  // Cover points, counted by name
  int unsigned cover_counts[string];

  function automatic void cover_hit(string name);
    cover_counts[name]++;
  endfunction

  function automatic void report_cover();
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

endpackage
