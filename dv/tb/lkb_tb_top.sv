// Top-level testbench of lkb_top

`include "lkb_defs.vh"

module lkb_tb_top;
  import lkb_tb_pkg::*;

  logic clk = 0;
  always #1 clk = ~clk;

  lkb_ctl_if ctl (.clk(clk));
  lkb_axil_if axil (.clk(clk));
  lkb_axi_if axi (.clk(clk));

  lkb_top dut (
      .clk           (clk),
      .rst_n         (ctl.rst_n),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .s_axi_awid    (axi.awid),
      .s_axi_awaddr  (axi.awaddr),
      .s_axi_awlen   (axi.awlen),
      .s_axi_awsize  (axi.awsize),
      .s_axi_awburst (axi.awburst),
      .s_axi_awvalid (axi.awvalid),
      .s_axi_awready (axi.awready),
      .s_axi_wdata   (axi.wdata),
      .s_axi_wstrb   (axi.wstrb),
      .s_axi_wlast   (axi.wlast),
      .s_axi_wvalid  (axi.wvalid),
      .s_axi_wready  (axi.wready),
      .s_axi_bid     (axi.bid),
      .s_axi_bresp   (axi.bresp),
      .s_axi_bvalid  (axi.bvalid),
      .s_axi_bready  (axi.bready),
      .s_axi_arid    (axi.arid),
      .s_axi_araddr  (axi.araddr),
      .s_axi_arlen   (axi.arlen),
      .s_axi_arsize  (axi.arsize),
      .s_axi_arburst (axi.arburst),
      .s_axi_arvalid (axi.arvalid),
      .s_axi_arready (axi.arready),
      .s_axi_rid     (axi.rid),
      .s_axi_rdata   (axi.rdata),
      .s_axi_rresp   (axi.rresp),
      .s_axi_rlast   (axi.rlast),
      .s_axi_rvalid  (axi.rvalid),
      .s_axi_rready  (axi.rready),
      .irq           (ctl.irq)
  );

  // Cycle count and watchdog
  longint unsigned watchdog_limit = 3_000_000;
  initial ctl.cycle = 0;
  always @(posedge clk) begin
    ctl.cycle <= ctl.cycle + 1;
    if (ctl.cycle == watchdog_limit) begin
      lkb_report::check(0, $sformatf("watchdog: test still running after %0d cycles", watchdog_limit
                        ));
      $finish;
    end
  end

  // Nothing handshakes while reset is held
  property quiet_in_reset;
    @(posedge clk) !ctl.rst_n |-> !(axil.awready || axil.wready || axil.bvalid || axil.arready || axil.rvalid ||
                                     axi.awready || axi.wready || axi.bvalid || axi.arready || axi.rvalid || ctl.irq);
  endproperty
  assert property (quiet_in_reset)
  else lkb_report::check(0, "READY, VALID or irq high while rst_n is low");

  // Responses hold until taken
  assert property (@(posedge clk) disable iff (!ctl.rst_n) axil.bvalid && !axil.bready |=> axil.bvalid && $stable(
      axil.bresp
  ))
  else lkb_report::check(0, "AXI4-Lite B dropped before BREADY");
  assert property (@(posedge clk) disable iff (!ctl.rst_n) axil.rvalid && !axil.rready |=> axil.rvalid && $stable(
      axil.rdata
  ) && $stable(
      axil.rresp
  ))
  else lkb_report::check(0, "AXI4-Lite R dropped or changed before RREADY");
  assert property (@(posedge clk) disable iff (!ctl.rst_n) axi.bvalid && !axi.bready |=> axi.bvalid && $stable(
      axi.bresp
  ) && $stable(
      axi.bid
  ))
  else lkb_report::check(0, "AXI4 B dropped or changed before BREADY");
  assert property (@(posedge clk) disable iff (!ctl.rst_n) axi.rvalid && !axi.rready |=> axi.rvalid && $stable(
      axi.rdata
  ) && $stable(
      axi.rresp
  ) && $stable(
      axi.rlast
  ) && $stable(
      axi.rid
  ))
  else lkb_report::check(0, "AXI4 R dropped or changed before RREADY");

  // Window READY stays low through the sweep after reset
  longint unsigned released_at;
  bit sweep_window = 0;
  always @(posedge clk) begin
    if (!ctl.rst_n) begin
      released_at  <= ctl.cycle + 1;
      sweep_window <= 1;
    end else if (sweep_window && ctl.cycle - released_at >= 2048) begin
      sweep_window <= 0;
    end else if (sweep_window && (axi.awready || axi.wready || axi.arready)) begin
      lkb_report::check(
          0, $sformatf(
          "window READY high %0d cycles after reset, during the sweep", ctl.cycle - released_at));
    end
  end

  initial begin
    lkb_env env;
`ifdef LKB_CAMPAIGN
    lkb_camp_tests tests;
`else
    lkb_sweep_tests tests;
`endif
    automatic string test_name = "crt";
    automatic string cases_dir = "dv/tests/cases";
    automatic int seed = 1;
    automatic int max_words = `LKB_MAX_WORDS;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("CASES=%s", cases_dir));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    void'($value$plusargs("TARGET=%s", lkb_report::target_name));
    process::self().srandom(seed);

    ctl.rst_n = 0;
    env = new(ctl, axil, axi, max_words);
    env.axil.idle();
    env.axi.idle();
    tests = new(env, cases_dir);
    $display("test %s, seed %0d, NUM_PE %0d, MAX_WORDS %0d", test_name, seed, `LKB_NUM_PE,
             max_words);
    tests.run(test_name);
    $display("test %s ran %0d cycles", test_name, ctl.cycle);
    $finish;
  end

`ifdef LKB_COVERAGE
  `include "lkb_cov_monitor.svh"
`endif

  final lkb_report::summary();
endmodule
