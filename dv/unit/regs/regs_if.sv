// Bus and engine-side interfaces of the lkb_regs testbench

interface axil_if (
    input logic clk
);
  logic [ 7:0] awaddr;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [ 7:0] araddr;
  logic [ 2:0] arprot;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
endinterface

interface axi_if (
    input logic clk
);
  logic [ 3:0] awid;
  logic [15:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awvalid;
  logic        awready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [ 3:0] arid;
  logic [15:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        arvalid;
  logic        arready;
  logic [ 3:0] rid;
  logic [63:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready;
endinterface

interface eng_if (
    input logic clk
);
  logic        rst_n;
  logic        irq;

  // Sequencer side
  logic        job_valid;
  logic [87:0] job_desc;
  logic        job_ready;
  logic        cpl_valid;
  logic [15:0] cpl_tag;
  logic [ 7:0] cpl_status;
  logic [31:0] cpl_cycles;
  logic        seq_busy;
  logic        seq_kslot;
  logic [ 1:0] seq_ioslot;
  logic        slot_open;
  logic        slot_close;
  logic [ 1:0] slot_index;
  logic        mul_cyc_valid;
  logic [31:0] mul_cyc;

  // Host port of the memory
  logic        host_req;
  logic        host_we;
  logic [10:0] host_row;
  logic [63:0] host_wdata;
  logic        host_gnt;
  logic        host_rvalid;
  logic [63:0] host_rdata;
  logic        host_rerr;
  logic        eng_hold;

  // Sweep and fault manager
  logic        sweep_busy;
  logic        zeroize_cmd;
  logic        locked;
  logic        cancel;
  logic [ 7:0] abort_count;
  logic [ 7:0] abort_thresh;
  logic [ 5:0] retired_mask;
  logic [ 3:0] elog_sel;
  logic [63:0] elog_data;
  logic [ 4:0] elog_count;
  logic [31:0] ecc_corr_count;
  logic [31:0] ecc_uncorr_count;
endinterface
