// Proof harness of lkb_regs: free bus ports and an abstract sequencer

`include "lkb_defs.vh"

module lkb_regs_fv (
    input logic clk,
    input logic rst_n,

    input logic [`LKB_AXIL_AW-1:0] s_axil_awaddr,
    input logic [             2:0] s_axil_awprot,
    input logic                    s_axil_awvalid,
    input logic [            31:0] s_axil_wdata,
    input logic [             3:0] s_axil_wstrb,
    input logic                    s_axil_wvalid,
    input logic                    s_axil_bready,
    input logic [`LKB_AXIL_AW-1:0] s_axil_araddr,
    input logic [             2:0] s_axil_arprot,
    input logic                    s_axil_arvalid,
    input logic                    s_axil_rready,

    input logic [`LKB_AXI_IDW-1:0] s_axi_awid,
    input logic [ `LKB_AXI_AW-1:0] s_axi_awaddr,
    input logic [             7:0] s_axi_awlen,
    input logic [             2:0] s_axi_awsize,
    input logic [             1:0] s_axi_awburst,
    input logic                    s_axi_awvalid,
    input logic [            63:0] s_axi_wdata,
    input logic [             7:0] s_axi_wstrb,
    input logic                    s_axi_wlast,
    input logic                    s_axi_wvalid,
    input logic                    s_axi_bready,
    input logic [`LKB_AXI_IDW-1:0] s_axi_arid,
    input logic [ `LKB_AXI_AW-1:0] s_axi_araddr,
    input logic [             7:0] s_axi_arlen,
    input logic [             2:0] s_axi_arsize,
    input logic [             1:0] s_axi_arburst,
    input logic                    s_axi_arvalid,
    input logic                    s_axi_rready,

    // Choices of the abstract sequencer
    input logic                     eng_take,
    input logic                     eng_finish,
    input logic [   `LKB_TAG_W-1:0] cpl_tag,
    input logic [  `LKB_STAT_W-1:0] cpl_status,
    input logic [   `LKB_CYC_W-1:0] cpl_cycles,
    input logic [ `LKB_KSLOT_W-1:0] seq_kslot,
    input logic [`LKB_IOSLOT_W-1:0] seq_ioslot,
    input logic                     slot_open,
    input logic                     slot_close,
    input logic [`LKB_IOSLOT_W-1:0] slot_index,
    input logic                     mul_cyc_valid,
    input logic [   `LKB_CYC_W-1:0] mul_cyc,

    input logic                    host_gnt,
    input logic                    host_rvalid,
    input logic [`LKB_DWORD_W-1:0] host_rdata,
    input logic                    host_rerr,

    input logic                   sweep_busy,
    input logic                   locked,
    input logic                   cancel,
    input logic [            7:0] abort_count,
    input logic [`LKB_NUM_PE-1:0] retired_mask,
    input logic [`LKB_ELOG_W-1:0] elog_data,
    input logic [            4:0] elog_count,
    input logic [ `LKB_CYC_W-1:0] ecc_corr_count,
    input logic [ `LKB_CYC_W-1:0] ecc_uncorr_count
);

  logic                  job_valid;
  logic [`LKB_JOB_W-1:0] job_desc;
  logic                  job_ready;
  logic                  cpl_valid;
  logic                  seq_busy;
  logic                  run_reg;

  // The sequencer takes a job only when idle, is busy from the next cycle until
  // its completion and pushes exactly one record per job, cancelled or not.
  assign job_ready = eng_take && !run_reg;
  assign cpl_valid = eng_finish && run_reg;
  assign seq_busy  = run_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) run_reg <= 1'b0;
    else if (job_valid && job_ready) run_reg <= 1'b1;
    else if (cpl_valid) run_reg <= 1'b0;
  end

`ifdef FORMAL
  // Start in reset
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_comb if (init_reg) assume (!rst_n);
`endif

  lkb_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (),
      .s_axil_bresp    (),
      .s_axil_bvalid   (),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (),
      .s_axil_rdata    (),
      .s_axil_rresp    (),
      .s_axil_rvalid   (),
      .s_axil_rready   (s_axil_rready),
      .s_axi_awid      (s_axi_awid),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awlen     (s_axi_awlen),
      .s_axi_awsize    (s_axi_awsize),
      .s_axi_awburst   (s_axi_awburst),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_wlast     (s_axi_wlast),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (),
      .s_axi_bid       (),
      .s_axi_bresp     (),
      .s_axi_bvalid    (),
      .s_axi_bready    (s_axi_bready),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (),
      .s_axi_rid       (),
      .s_axi_rdata     (),
      .s_axi_rresp     (),
      .s_axi_rlast     (),
      .s_axi_rvalid    (),
      .s_axi_rready    (s_axi_rready),
      .irq             (),
      .job_valid       (job_valid),
      .job_desc        (job_desc),
      .job_ready       (job_ready),
      .cpl_valid       (cpl_valid),
      .cpl_tag         (cpl_tag),
      .cpl_status      (cpl_status),
      .cpl_cycles      (cpl_cycles),
      .seq_busy        (seq_busy),
      .seq_cancels     (seq_busy && !cpl_valid),
      .seq_kslot       (seq_kslot),
      .seq_ioslot      (seq_ioslot),
      .slot_open       (slot_open),
      .slot_close      (slot_close),
      .slot_index      (slot_index),
      .mul_cyc_valid   (mul_cyc_valid),
      .mul_cyc         (mul_cyc),
      .host_req        (),
      .host_we         (),
      .host_row        (),
      .host_wdata      (),
      .host_gnt        (host_gnt),
      .host_rvalid     (host_rvalid),
      .host_rdata      (host_rdata),
      .host_rerr       (host_rerr),
      .sweep_busy      (sweep_busy),
      .zeroize_cmd     (),
      .locked          (locked),
      .cancel          (cancel),
      .abort_count     (abort_count),
      .abort_thresh    (),
      .retired_mask    (retired_mask),
      .elog_sel        (),
      .elog_data       (elog_data),
      .elog_count      (elog_count),
      .ecc_corr_count  (ecc_corr_count),
      .ecc_uncorr_count(ecc_uncorr_count)
  );

endmodule
