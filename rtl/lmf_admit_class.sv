// Admission class allowance

module lmf_admit_class
  import lmf_pkg::*;
(
    input logic clk,
    // The assertions use the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [NumClasses-1:0][6:0] reserve,
    input logic [NumClasses-1:0][2:0] alpha_exp,
    input logic [NumClasses-1:0][6:0] occupancy,

    // Request that commits in this cycle
    input logic   commit,
    input class_e commit_class,

    // Allowance of the next cycle
    output logic [NumClasses-1:0] allowed
);

  localparam int unsigned CountWidth = 7;
  localparam int unsigned SumWidth = 9;
  localparam int unsigned ScaledWidth = 11;

  typedef logic [NumClasses-1:0][CountWidth-1:0] counts_t;

  logic    [NumClasses-1:0][           6:0] reserve_q;
  logic    [NumClasses-1:0][           2:0] alpha_exp_q;
  counts_t                                  counts       [NumClasses+1];
  logic    [  NumClasses:0][NumClasses-1:0] outcome;
  logic    [  SumWidth-1:0]                 reserve_sum;
  logic    [  SumWidth-1:0]                 shared_total;
  logic    [NumClasses-1:0]                 allowed_next;

  // Evaluate the class rule on one set of counts
  // A negative exponent shifts the excess left instead of shifting the free count right,
  // so the compare stays exact (u < F / 2^n is u * 2^n < F).
  function automatic logic [NumClasses-1:0] class_rule(counts_t count);
    logic [NumClasses-1:0]                 result;
    logic [NumClasses-1:0][CountWidth-1:0] excess;
    logic [  SumWidth-1:0]                 excess_sum;
    logic [  SumWidth-1:0]                 shared_free;
    excess_sum = '0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      excess[cls] = (count[cls] > reserve_q[cls]) ? count[cls] - reserve_q[cls] : '0;
      excess_sum  = excess_sum + SumWidth'(excess[cls]);
    end
    shared_free = (excess_sum < shared_total) ? shared_total - excess_sum : '0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      logic [ScaledWidth-1:0] excess_scaled;
      logic [ScaledWidth-1:0] free_scaled;
      logic [            2:0] shift;
      if (alpha_exp_q[cls][2]) begin
        shift         = ~alpha_exp_q[cls] + 3'd1;
        excess_scaled = ScaledWidth'(excess[cls]) << shift;
        free_scaled   = ScaledWidth'(shared_free);
      end else begin
        shift         = alpha_exp_q[cls];
        excess_scaled = ScaledWidth'(excess[cls]);
        free_scaled   = ScaledWidth'(shared_free) << shift;
      end
      result[cls] = (count[cls] < reserve_q[cls]) || (excess_scaled < free_scaled);
    end
    return result;
  endfunction

  // Copy the class fields
  // They are protected and change only while the block is quiesced and idle, so
  // the copy is exact in every cycle in which a request can commit. The copy
  // keeps the path from the CSR out of the class rule.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q   <= '0;
      alpha_exp_q <= '0;
    end else begin
      reserve_q   <= reserve;
      alpha_exp_q <= alpha_exp;
    end
  end

  // Size the shared part
  always_comb begin
    reserve_sum = '0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      reserve_sum = reserve_sum + SumWidth'(reserve_q[cls]);
    end
    shared_total = (reserve_sum < SumWidth'(PoolEntries)) ?
        SumWidth'(PoolEntries) - reserve_sum : '0;
  end

  // Evaluate with one entry added to each class, and with none
  // Frees of this cycle are not subtracted, so the counts used are never below the true
  // counts of the next cycle.
  always_comb begin
    for (int added = 0; added < NumClasses; added++) begin
      counts[added] = occupancy;
      counts[added][added] = occupancy[added] + CountWidth'(1);
    end
    counts[NumClasses] = occupancy;
    for (int variant = 0; variant <= NumClasses; variant++) begin
      outcome[variant] = class_rule(counts[variant]);
    end
  end

  // Select by the committed class
  always_comb begin
    allowed_next = outcome[NumClasses];
    if (commit) allowed_next = outcome[commit_class];
  end

  // Register the allowance, refusing every class out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed <= '0;
    end else begin
      allowed <= allowed_next;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_commit_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> allowed[commit_class])
  else $error("class %0d committed without its allowance", commit_class);

  a_fields_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> (reserve_q == reserve) && (alpha_exp_q == alpha_exp))
  else $error("class %0d committed while the class fields changed", commit_class);

  a_rule_on_true_counts :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> outcome[NumClasses][commit_class])
  else $error("class %0d committed against the rule on its true counts", commit_class);
`endif

endmodule
