// Bus and control interfaces of the top-level testbench

interface lkb_ctl_if (
    input logic clk
);
  logic rst_n;
  logic irq;
  longint unsigned cycle;

  clocking cb @(posedge clk);
    default input #1step;
    input rst_n;
    input irq;
  endclocking
endinterface

interface lkb_axil_if (
    input logic clk
);
  logic [7:0] awaddr;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [7:0] araddr;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  clocking cb @(posedge clk);
    default input #1step;
    input awvalid, awready, wvalid, wready, bresp, bvalid, bready;
    input arvalid, arready, rdata, rresp, rvalid, rready;
  endclocking
endinterface

interface lkb_axi_if (
    input logic clk
);
  logic [3:0] awid;
  logic [15:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [3:0] arid;
  logic [15:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  clocking cb @(posedge clk);
    default input #1step;
    input awvalid, awready, wvalid, wready, bid, bresp, bvalid, bready;
    input arvalid, arready, rid, rdata, rresp, rlast, rvalid, rready;
  endclocking
endinterface
