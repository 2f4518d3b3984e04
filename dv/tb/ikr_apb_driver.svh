// APB4 requester: one transfer at a time

class ikr_apb_driver;
  virtual ikr_apb_if vif;
  semaphore lock;
  int unsigned max_wait = 64;

  function new(virtual ikr_apb_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  task transfer(bit write, bit [15:0] address, bit [31:0] wdata, bit [3:0] strobe,
                output bit [31:0] rdata, output bit slverr);
    int unsigned waited;
    lock.get();
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= address;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strobe : 4'h0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (vif.pready !== 1'b1 && waited < max_wait);
    rdata  = vif.prdata;
    slverr = vif.pslverr === 1'b1 || vif.pready !== 1'b1;
    if (vif.pready !== 1'b1) $error("APB: no pready within %0d cycles at %04h", max_wait, address);
    idle();
    lock.put();
  endtask

  task write(bit [15:0] address, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    transfer(1'b1, address, data, 4'hF, unused, slverr);
  endtask

  task read(bit [15:0] address, output bit [31:0] data, output bit slverr);
    transfer(1'b0, address, 32'd0, 4'h0, data, slverr);
  endtask
endclass
