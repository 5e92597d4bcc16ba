// AXI4-Lite master with random backpressure

class lkb_axil_agent;
  virtual lkb_axil_if vif;
  int unsigned stall_percent = 30;
  semaphore write_lock;
  semaphore read_lock;

  function new(virtual lkb_axil_if vif);
    this.vif   = vif;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  task idle();
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    vif.bready  <= 0;
    vif.arvalid <= 0;
    vif.rready  <= 0;
    vif.awprot  <= 0;
    vif.arprot  <= 0;
  endtask

  task stall();
    while ($urandom_range(99) < stall_percent) @(vif.cb);
  endtask

  task write(bit [7:0] offset, bit [31:0] data, output bit [1:0] resp,
             input bit [3:0] strobe = 4'hF);
    write_lock.get();
    fork
      begin
        stall();
        vif.awaddr  <= offset;
        vif.awvalid <= 1;
        do @(vif.cb); while (!vif.cb.awready);
        vif.awvalid <= 0;
      end
      begin
        stall();
        vif.wdata  <= data;
        vif.wstrb  <= strobe;
        vif.wvalid <= 1;
        do @(vif.cb); while (!vif.cb.wready);
        vif.wvalid <= 0;
      end
    join
    stall();
    vif.bready <= 1;
    do @(vif.cb); while (!vif.cb.bvalid);
    vif.bready <= 0;
    resp = vif.cb.bresp;
    write_lock.put();
  endtask

  task read(bit [7:0] offset, output bit [31:0] data, output bit [1:0] resp);
    read_lock.get();
    stall();
    vif.araddr  <= offset;
    vif.arvalid <= 1;
    do @(vif.cb); while (!vif.cb.arready);
    vif.arvalid <= 0;
    stall();
    vif.rready <= 1;
    do @(vif.cb); while (!vif.cb.rvalid);
    vif.rready <= 0;
    data = vif.cb.rdata;
    resp = vif.cb.rresp;
    read_lock.put();
  endtask
endclass
