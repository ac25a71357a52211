// APB driver

class apb_driver;
  virtual lmf_apb_if vif;
  int wait_limit = 64;

  function new(virtual lmf_apb_if vif);
    this.vif = vif;
  endfunction

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit slverr);
    bit [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    transfer(1'b0, addr, '0, '0, data, slverr);
  endtask

  task transfer(bit is_write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit slverr);
    int waited;

    // Setup phase
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= is_write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= is_write ? strb : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);

    // Access phase until PREADY, sampled where it has settled
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(negedge vif.clk);
      waited++;
    end while (vif.pready !== 1'b1 && waited < wait_limit);
    if (vif.pready !== 1'b1)
      error($sformatf("APB: no PREADY on %0h within %0d cycles", addr, waited));
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    @(posedge vif.clk);
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
  endtask
endclass
