// Admission class allowance

module lmf_admit_class
  import lmf_pkg::*;
(
    input  logic [NumClasses-1:0][6:0] reserve,
    input  logic [NumClasses-1:0][2:0] alpha_exp,
    input  logic [NumClasses-1:0][6:0] occupancy,
    output logic [NumClasses-1:0]      allowed
);

  localparam int unsigned SumWidth = 9;
  localparam int unsigned ScaledWidth = 11;

  logic [SumWidth-1:0] reserve_sum;
  logic [SumWidth-1:0] excess_sum;
  logic [SumWidth-1:0] shared_total;
  logic [SumWidth-1:0] shared_free;
  logic [NumClasses-1:0][6:0] excess;

  // Sum reserves and use beyond reserve
  always_comb begin
    reserve_sum = '0;
    excess_sum  = '0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      excess[cls] = (occupancy[cls] > reserve[cls]) ? occupancy[cls] - reserve[cls] : 7'd0;
      reserve_sum = reserve_sum + SumWidth'(reserve[cls]);
      excess_sum  = excess_sum + SumWidth'(excess[cls]);
    end
  end

  // Free shared entries, clamped at zero
  assign shared_total = (reserve_sum < SumWidth'(PoolEntries)) ? SumWidth'(PoolEntries) - reserve_sum : '0;
  assign shared_free = (excess_sum < shared_total) ? shared_total - excess_sum : '0;

  // Compare excess with alpha times free
  // A negative exponent shifts the excess left instead of shifting the free count right,
  // so the compare stays exact (u < F / 2^n is u * 2^n < F).
  always_comb begin
    for (int cls = 0; cls < NumClasses; cls++) begin
      logic [ScaledWidth-1:0] excess_scaled;
      logic [ScaledWidth-1:0] free_scaled;
      logic [2:0] shift;
      logic shared_ok;
      if (alpha_exp[cls][2]) begin
        shift = ~alpha_exp[cls] + 3'd1;
        excess_scaled = ScaledWidth'(excess[cls]) << shift;
        free_scaled = ScaledWidth'(shared_free);
      end else begin
        shift = alpha_exp[cls];
        excess_scaled = ScaledWidth'(excess[cls]);
        free_scaled = ScaledWidth'(shared_free) << shift;
      end
      shared_ok = excess_scaled < free_scaled;
      allowed[cls] = (occupancy[cls] < reserve[cls]) || shared_ok;
    end
  end

endmodule
