// Coherent dispatch latency beside a bank saturated by AXI reads and writes

class coh_latency_writes_test extends coh_latency_test;
  function new();
    super.new();
    name       = "coh_latency_writes";
    axi_writes = 1;
  endfunction
endclass
