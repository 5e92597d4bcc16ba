// AXI4 master for the HB window with random backpressure on every channel

class lkb_axi_agent;
  virtual lkb_axi_if vif;
  int unsigned stall_percent = 25;
  semaphore write_lock;
  semaphore read_lock;

  function new(virtual lkb_axi_if vif);
    this.vif   = vif;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  task idle();
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    vif.wlast   <= 0;
    vif.bready  <= 0;
    vif.arvalid <= 0;
    vif.rready  <= 0;
  endtask

  task stall();
    while ($urandom_range(99) < stall_percent) @(vif.cb);
  endtask

  task write_burst(bit [15:0] addr, bit [63:0] data[$], bit [7:0] strobe[$], output bit [1:0] resp,
                   input bit [1:0] burst = 2'd1, input bit [2:0] size = 3'd3);
    bit [3:0] id = 4'($urandom);
    int beats = data.size();
    write_lock.get();
    fork
      begin
        stall();
        vif.awid    <= id;
        vif.awaddr  <= addr;
        vif.awlen   <= 8'(beats - 1);
        vif.awsize  <= size;
        vif.awburst <= burst;
        vif.awvalid <= 1;
        do @(vif.cb); while (!vif.cb.awready);
        vif.awvalid <= 0;
      end
      begin
        for (int i = 0; i < beats; i++) begin
          stall();
          vif.wdata  <= data[i];
          vif.wstrb  <= strobe[i];
          vif.wlast  <= (i == beats - 1);
          vif.wvalid <= 1;
          do @(vif.cb); while (!vif.cb.wready);
          vif.wvalid <= 0;
          vif.wlast  <= 0;
        end
      end
    join
    stall();
    vif.bready <= 1;
    do @(vif.cb); while (!vif.cb.bvalid);
    vif.bready <= 0;
    resp = vif.cb.bresp;
    if (vif.cb.bid != id)
      lkb_report::check(0, $sformatf("window write 0x%04x: BID %0d, AWID %0d", addr, vif.cb.bid, id
                        ));
    write_lock.put();
  endtask

  task read_burst(bit [15:0] addr, int beats, output bit [63:0] data[$], output bit [1:0] resp[$],
                  input bit [1:0] burst = 2'd1, input bit [2:0] size = 3'd3);
    bit [3:0] id = 4'($urandom);
    bit framing_ok = 1;
    data.delete();
    resp.delete();
    read_lock.get();
    stall();
    vif.arid    <= id;
    vif.araddr  <= addr;
    vif.arlen   <= 8'(beats - 1);
    vif.arsize  <= size;
    vif.arburst <= burst;
    vif.arvalid <= 1;
    do @(vif.cb); while (!vif.cb.arready);
    vif.arvalid <= 0;
    for (int i = 0; i < beats; i++) begin
      stall();
      vif.rready <= 1;
      do @(vif.cb); while (!vif.cb.rvalid);
      vif.rready <= 0;
      data.push_back(vif.cb.rdata);
      resp.push_back(vif.cb.rresp);
      if (vif.cb.rid != id || vif.cb.rlast != (i == beats - 1)) framing_ok = 0;
    end
    if (!framing_ok)
      lkb_report::check(0, $sformatf("window read 0x%04x x%0d: RID or RLAST wrong", addr, beats));
    read_lock.put();
  endtask
endclass
