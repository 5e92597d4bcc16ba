// Lakebed-PKA top level

`include "lkb_defs.vh"

module lkb_top #(
    parameter NUM_PE    = `LKB_NUM_PE,
    parameter MAX_WORDS = `LKB_MAX_WORDS
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite control
    input  wire [`LKB_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [            31:0] s_axil_wdata,
    input  wire [             3:0] s_axil_wstrb,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    output wire [             1:0] s_axil_bresp,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    input  wire [`LKB_AXIL_AW-1:0] s_axil_araddr,
    input  wire [             2:0] s_axil_arprot,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [            31:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,

    // AXI4 window onto HB
    input  wire [`LKB_AXI_IDW-1:0] s_axi_awid,
    input  wire [ `LKB_AXI_AW-1:0] s_axi_awaddr,
    input  wire [             7:0] s_axi_awlen,
    input  wire [             2:0] s_axi_awsize,
    input  wire [             1:0] s_axi_awburst,
    input  wire                    s_axi_awvalid,
    output wire                    s_axi_awready,
    input  wire [            63:0] s_axi_wdata,
    input  wire [             7:0] s_axi_wstrb,
    input  wire                    s_axi_wlast,
    input  wire                    s_axi_wvalid,
    output wire                    s_axi_wready,
    output wire [`LKB_AXI_IDW-1:0] s_axi_bid,
    output wire [             1:0] s_axi_bresp,
    output wire                    s_axi_bvalid,
    input  wire                    s_axi_bready,
    input  wire [`LKB_AXI_IDW-1:0] s_axi_arid,
    input  wire [ `LKB_AXI_AW-1:0] s_axi_araddr,
    input  wire [             7:0] s_axi_arlen,
    input  wire [             2:0] s_axi_arsize,
    input  wire [             1:0] s_axi_arburst,
    input  wire                    s_axi_arvalid,
    output wire                    s_axi_arready,
    output wire [`LKB_AXI_IDW-1:0] s_axi_rid,
    output wire [            63:0] s_axi_rdata,
    output wire [             1:0] s_axi_rresp,
    output wire                    s_axi_rlast,
    output wire                    s_axi_rvalid,
    input  wire                    s_axi_rready,

    output wire irq
);

  localparam NRD = `LKB_NUM_RD;
  localparam SW = `LKB_SIDE_W;

  // Job and completion
  wire                        job_valid;
  wire [      `LKB_JOB_W-1:0] job_desc;
  wire                        job_ready;
  wire                        cpl_valid;
  wire [      `LKB_TAG_W-1:0] cpl_tag;
  wire [     `LKB_STAT_W-1:0] cpl_status;
  wire [      `LKB_CYC_W-1:0] cpl_cycles;
  wire                        seq_busy;
  wire                        seq_cancels;
  wire [      `LKB_TAG_W-1:0] seq_tag;
  wire [    `LKB_KSLOT_W-1:0] seq_kslot;
  wire [   `LKB_IOSLOT_W-1:0] seq_ioslot;
  wire                        slot_open;
  wire                        slot_close;
  wire [   `LKB_IOSLOT_W-1:0] slot_index;
  wire                        mul_cyc_valid;
  wire [      `LKB_CYC_W-1:0] mul_cyc;

  // Host port to HB
  wire                        host_req;
  wire                        host_we;
  wire [      `LKB_ROW_W-1:0] host_row;
  wire [    `LKB_DWORD_W-1:0] host_wdata;
  wire                        host_gnt;
  wire                        host_rvalid;
  wire [    `LKB_DWORD_W-1:0] host_rdata;
  wire                        host_rerr;

  // Engine memory ports
  wire [             NRD-1:0] rd_req;
  wire [ NRD*`LKB_BANK_W-1:0] rd_bank;
  wire [  NRD*`LKB_ROW_W-1:0] rd_row;
  wire [          NRD*SW-1:0] rd_side;
  wire [             NRD-1:0] rd_valid;
  wire [NRD*`LKB_DWORD_W-1:0] rd_data;
  wire [          NRD*SW-1:0] rd_side_out;
  wire                        wr_req;
  wire [     `LKB_BANK_W-1:0] wr_bank;
  wire [      `LKB_ROW_W-1:0] wr_row;
  wire [    `LKB_DWORD_W-1:0] wr_data;
  wire [              SW-1:0] wr_side;
  wire                        mem_wr_res_valid;
  wire                        mem_wr_res_chain;
  wire [    2*`LKB_RES_W-1:0] mem_wr_res;

  // Slot clear, sweep and ECC
  wire                        clr_req;
  wire [     `LKB_BANK_W-1:0] clr_bank;
  wire [      `LKB_ROW_W-1:0] clr_row;
  wire [      `LKB_LEN_W-1:0] clr_rows;
  wire                        clr_busy;
  wire                        sweep_req;
  wire                        sweep_busy;
  wire [      `LKB_CYC_W-1:0] ecc_corr_count;
  wire [      `LKB_CYC_W-1:0] ecc_uncorr_count;

  // Operation issue
  wire                        op_issue;
  wire [       `LKB_OP_W-1:0] op_desc;
  wire                        arr_ready;
  wire                        fadd_ready;
  wire                        arr_idle;
  wire                        fadd_idle;
  wire                        resid_idle;
  wire                        dp_flush;

  // Array to fadd and resid
  wire                        res_valid;
  wire [      `LKB_CSW_W-1:0] res_word;
  wire                        res_chain;
  wire                        res_first;
  wire                        res_last;
  wire                        q_valid;
  wire [     `LKB_WORD_W-1:0] q_data;
  wire                        q_chain;
  wire                        qf_valid;
  wire [     `LKB_WORD_W-1:0] qf_data;
  wire                        qf_chain;
  wire [    2*`LKB_RES_W-1:0] ctx_res_b;
  wire [    2*`LKB_RES_W-1:0] ctx_res_nt;

  // Operation end and commit
  wire                        fadd_done;
  wire                        fadd_done_chain;
  wire                        flag_lt;
  wire                        flag_eq;
  wire                        flag_neg;
  wire                        vec_branch;
  wire [      `LKB_RES_W-1:0] vec_high;
  wire                        op_end;
  wire                        op_end_chain;
  wire                        op_end_ok;
  wire                        op_commit;
  wire                        op_retry;
  wire                        op_abort;
  wire                        commit_chain;
  wire                        retry_one;
  wire                        arr_alarm_one;
  wire                        fadd_alarm_one;
  wire                        resid_alarm_one;
  wire                        mem_alarm_one;
  wire                        seq_stop;
  wire                        tags_clear;
  wire                        job_start;
  wire                        job_end;

  // Alarms
  wire                        arr_alarm_valid;
  wire [    `LKB_ALARM_W-1:0] arr_alarm;
  wire                        arr_alarm2_valid;
  wire [    `LKB_ALARM_W-1:0] arr_alarm2;
  wire                        fadd_alarm_valid;
  wire [    `LKB_ALARM_W-1:0] fadd_alarm;
  wire                        resid_alarm_valid;
  wire [    `LKB_ALARM_W-1:0] resid_alarm;
  wire                        seq_alarm_valid;
  wire [    `LKB_ALARM_W-1:0] seq_alarm;
  wire                        mem_alarm_valid;
  wire [    `LKB_ALARM_W-1:0] mem_alarm;

  // Fault manager state
  wire [          NUM_PE-1:0] retired_mask;
  wire                        zeroize_cmd;
  wire                        locked;
  wire                        cancel;
  wire [                 7:0] abort_count;
  wire [                 7:0] abort_thresh;
  wire [                 3:0] elog_sel;
  wire [     `LKB_ELOG_W-1:0] elog_data;
  wire [                 4:0] elog_count;

  // Retirement mask copies at the array and the registers
  wire [          NUM_PE-1:0] arr_mask;
  wire                        arr_mask_err;
  wire [          NUM_PE-1:0] regs_mask;
  wire                        regs_mask_err;

  // Array alarms as lkb_fmgr sees them
  wire                        fmgr_arr_alarm_valid;
  wire [    `LKB_ALARM_W-1:0] fmgr_arr_alarm;
  wire                        fmgr_arr_alarm_one;

  // Array and fadd read ports
  wire [                 3:0] arr_rd_req;
  wire [   4*`LKB_BANK_W-1:0] arr_rd_bank;
  wire [    4*`LKB_ROW_W-1:0] arr_rd_row;
  wire [            4*SW-1:0] arr_rd_side;
  wire [                 2:0] fadd_rd_req;
  wire [   3*`LKB_BANK_W-1:0] fadd_rd_bank;
  wire [    3*`LKB_ROW_W-1:0] fadd_rd_row;
  wire [            3*SW-1:0] fadd_rd_side;
  wire                        seq_rd_req;
  wire [     `LKB_BANK_W-1:0] seq_rd_bank;
  wire [      `LKB_ROW_W-1:0] seq_rd_row;
  wire [              SW-1:0] seq_rd_side;

  assign rd_req  = {seq_rd_req, fadd_rd_req, arr_rd_req};
  assign rd_bank = {seq_rd_bank, fadd_rd_bank, arr_rd_bank};
  assign rd_row  = {seq_rd_row, fadd_rd_row, arr_rd_row};
  assign rd_side = {seq_rd_side, fadd_rd_side, arr_rd_side};

  lkb_mask_copy #(
      .NUM_PE(NUM_PE)
  ) u_regs_mask (
      .clk    (clk),
      .rst_n  (rst_n),
      .mask_in(retired_mask),
      .mask   (regs_mask),
      .error  (regs_mask_err)
  );

  lkb_regs #(
      .NUM_PE(NUM_PE)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axi_awid      (s_axi_awid),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awlen     (s_axi_awlen),
      .s_axi_awsize    (s_axi_awsize),
      .s_axi_awburst   (s_axi_awburst),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (s_axi_awready),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_wlast     (s_axi_wlast),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (s_axi_wready),
      .s_axi_bid       (s_axi_bid),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .s_axi_rid       (s_axi_rid),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp),
      .s_axi_rlast     (s_axi_rlast),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready),
      .irq             (irq),
      .job_valid       (job_valid),
      .job_desc        (job_desc),
      .job_ready       (job_ready),
      .cpl_valid       (cpl_valid),
      .cpl_tag         (cpl_tag),
      .cpl_status      (cpl_status),
      .cpl_cycles      (cpl_cycles),
      .seq_busy        (seq_busy),
      .seq_cancels     (seq_cancels),
      .seq_kslot       (seq_kslot),
      .seq_ioslot      (seq_ioslot),
      .slot_open       (slot_open),
      .slot_close      (slot_close),
      .slot_index      (slot_index),
      .mul_cyc_valid   (mul_cyc_valid),
      .mul_cyc         (mul_cyc),
      .host_req        (host_req),
      .host_we         (host_we),
      .host_row        (host_row),
      .host_wdata      (host_wdata),
      .host_gnt        (host_gnt),
      .host_rvalid     (host_rvalid),
      .host_rdata      (host_rdata),
      .host_rerr       (host_rerr),
      .sweep_busy      (sweep_busy),
      .zeroize_cmd     (zeroize_cmd),
      .locked          (locked),
      .cancel          (cancel),
      .abort_count     (abort_count),
      .abort_thresh    (abort_thresh),
      .retired_mask    (regs_mask),
      .elog_sel        (elog_sel),
      .elog_data       (elog_data),
      .elog_count      (elog_count),
      .ecc_corr_count  (ecc_corr_count),
      .ecc_uncorr_count(ecc_uncorr_count)
  );

  lkb_opmem u_opmem (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_req          (rd_req),
      .rd_bank         (rd_bank),
      .rd_row          (rd_row),
      .rd_side         (rd_side),
      .rd_valid        (rd_valid),
      .rd_data         (rd_data),
      .rd_side_out     (rd_side_out),
      .wr_req          (wr_req),
      .wr_bank         (wr_bank),
      .wr_row          (wr_row),
      .wr_data         (wr_data),
      .wr_side         (wr_side),
      .wr_res_valid    (mem_wr_res_valid),
      .wr_res_chain    (mem_wr_res_chain),
      .wr_res          (mem_wr_res),
      .host_req        (host_req),
      .host_we         (host_we),
      .host_row        (host_row),
      .host_wdata      (host_wdata),
      .host_gnt        (host_gnt),
      .host_rvalid     (host_rvalid),
      .host_rdata      (host_rdata),
      .host_rerr       (host_rerr),
      .clr_req         (clr_req),
      .clr_bank        (clr_bank),
      .clr_row         (clr_row),
      .clr_rows        (clr_rows),
      .clr_busy        (clr_busy),
      .sweep_req       (sweep_req),
      .sweep_busy      (sweep_busy),
      .ecc_corr_count  (ecc_corr_count),
      .ecc_uncorr_count(ecc_uncorr_count),
      .alarm_valid     (mem_alarm_valid),
      .alarm           (mem_alarm),
      .alarm_one       (mem_alarm_one)
  );

  lkb_seq #(
      .MAX_WORDS(MAX_WORDS)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_desc     (job_desc),
      .job_ready    (job_ready),
      .cpl_valid    (cpl_valid),
      .cpl_tag      (cpl_tag),
      .cpl_status   (cpl_status),
      .cpl_cycles   (cpl_cycles),
      .busy         (seq_busy),
      .stop_cancels (seq_cancels),
      .cur_tag      (seq_tag),
      .kslot        (seq_kslot),
      .ioslot       (seq_ioslot),
      .slot_open    (slot_open),
      .slot_close   (slot_close),
      .slot_index   (slot_index),
      .mul_cyc_valid(mul_cyc_valid),
      .mul_cyc      (mul_cyc),
      .op_issue     (op_issue),
      .op_desc      (op_desc),
      .arr_ready    (arr_ready),
      .fadd_ready   (fadd_ready),
      .fadd_done    (fadd_done),
      .flag_lt      (flag_lt),
      .flag_eq      (flag_eq),
      .flag_neg     (flag_neg),
      .op_commit    (op_commit),
      .op_retry     (op_retry),
      .op_abort     (op_abort),
      .commit_chain (commit_chain),
      .retry_one    (retry_one),
      .stop         (seq_stop),
      .tags_clear   (tags_clear),
      .job_start    (job_start),
      .job_end      (job_end),
      .rd_req       (seq_rd_req),
      .rd_bank      (seq_rd_bank),
      .rd_row       (seq_rd_row),
      .rd_side      (seq_rd_side),
      .rd_valid     (rd_valid[`LKB_RD_SEQ_E]),
      .rd_data      (rd_data[`LKB_RD_SEQ_E*`LKB_DWORD_W+:`LKB_DWORD_W]),
      .clr_req      (clr_req),
      .clr_bank     (clr_bank),
      .clr_row      (clr_row),
      .clr_rows     (clr_rows),
      .clr_busy     (clr_busy),
      .sweep_busy   (sweep_busy),
      .alarm_valid  (seq_alarm_valid),
      .alarm        (seq_alarm)
  );

  lkb_mask_copy #(
      .NUM_PE(NUM_PE)
  ) u_arr_mask (
      .clk    (clk),
      .rst_n  (rst_n),
      .mask_in(retired_mask),
      .mask   (arr_mask),
      .error  (arr_mask_err)
  );

  lkb_mmarray #(
      .NUM_PE   (NUM_PE),
      .MAX_WORDS(MAX_WORDS)
  ) u_mmarray (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_issue    (op_issue),
      .op_desc     (op_desc),
      .ready       (arr_ready),
      .flush       (dp_flush),
      .idle        (arr_idle),
      .retired_mask(arr_mask),
      .ctx_res_b   (ctx_res_b),
      .ctx_res_nt  (ctx_res_nt),
      .rd_req      (arr_rd_req),
      .rd_bank     (arr_rd_bank),
      .rd_row      (arr_rd_row),
      .rd_side     (arr_rd_side),
      .rd_valid    (rd_valid[3:0]),
      .rd_data     (rd_data[4*`LKB_DWORD_W-1:0]),
      .res_valid   (res_valid),
      .res_word    (res_word),
      .res_chain   (res_chain),
      .res_first   (res_first),
      .res_last    (res_last),
      .q_valid     (q_valid),
      .q_data      (q_data),
      .q_chain     (q_chain),
      .qf_valid    (qf_valid),
      .qf_data     (qf_data),
      .qf_chain    (qf_chain),
      .alarm_valid (arr_alarm_valid),
      .alarm       (arr_alarm),
      .alarm_one   (arr_alarm_one),
      .alarm2_valid(arr_alarm2_valid),
      .alarm2      (arr_alarm2)
  );

  lkb_fadd u_fadd (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_issue   (op_issue),
      .op_desc    (op_desc),
      .ready      (fadd_ready),
      .flush      (dp_flush),
      .idle       (fadd_idle),
      .rd_req     (fadd_rd_req),
      .rd_bank    (fadd_rd_bank),
      .rd_row     (fadd_rd_row),
      .rd_side    (fadd_rd_side),
      .rd_valid   (rd_valid[6:4]),
      .rd_data    (rd_data[7*`LKB_DWORD_W-1:4*`LKB_DWORD_W]),
      .wr_req     (wr_req),
      .wr_bank    (wr_bank),
      .wr_row     (wr_row),
      .wr_data    (wr_data),
      .wr_side    (wr_side),
      .res_valid  (res_valid),
      .res_word   (res_word),
      .res_chain  (res_chain),
      .res_first  (res_first),
      .res_last   (res_last),
      .done       (fadd_done),
      .done_chain (fadd_done_chain),
      .flag_lt    (flag_lt),
      .flag_eq    (flag_eq),
      .flag_neg   (flag_neg),
      .vec_branch (vec_branch),
      .vec_high   (vec_high),
      .alarm_valid(fadd_alarm_valid),
      .alarm      (fadd_alarm),
      .alarm_one  (fadd_alarm_one)
  );

  lkb_resid u_resid (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_issue    (op_issue),
      .op_desc     (op_desc),
      .flush       (dp_flush),
      .idle        (resid_idle),
      .tags_clear  (tags_clear),
      .sweep_busy  (sweep_busy),
      .rd_valid    (rd_valid),
      .rd_data     (rd_data),
      .rd_side     (rd_side_out),
      .wr_req      (wr_req),
      .wr_data     (wr_data),
      .wr_side     (wr_side),
      .mem_wr_valid(mem_wr_res_valid),
      .mem_wr_chain(mem_wr_res_chain),
      .mem_wr_res  (mem_wr_res),
      .q_valid     (q_valid),
      .q_data      (q_data),
      .q_chain     (q_chain),
      .qf_valid    (qf_valid),
      .qf_data     (qf_data),
      .qf_chain    (qf_chain),
      .ctx_res_b   (ctx_res_b),
      .ctx_res_nt  (ctx_res_nt),
      .fadd_done   (fadd_done),
      .fadd_chain  (fadd_done_chain),
      .vec_branch  (vec_branch),
      .vec_high    (vec_high),
      .op_end      (op_end),
      .op_end_chain(op_end_chain),
      .op_end_ok   (op_end_ok),
      .commit      (op_commit),
      .commit_chain(commit_chain),
      .alarm_valid (resid_alarm_valid),
      .alarm       (resid_alarm),
      .alarm_one   (resid_alarm_one)
  );

  // A mask copy that disagrees with its twin raises ARR_CTL, with DETAIL bit 15 for the array's
  // copy and bit 14 for the registers' copy. It ties to no chain, so the datapath is flushed. An
  // alarm of the array in the same cycle is passed on instead and flushes it just the same.
  assign fmgr_arr_alarm_valid = arr_alarm_valid || arr_mask_err || regs_mask_err;
  assign fmgr_arr_alarm = arr_alarm_valid ? arr_alarm : {
    `LKB_ASRC_ARR_CTL, {(`LKB_ALARM_W - `LKB_ASRC_W - 16) {1'b0}}, arr_mask_err, regs_mask_err, 14'd0
  };
  assign fmgr_arr_alarm_one = arr_alarm_one && !arr_mask_err && !regs_mask_err;

  lkb_fmgr #(
      .NUM_PE(NUM_PE)
  ) u_fmgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .arr_alarm_valid  (fmgr_arr_alarm_valid),
      .arr_alarm        (fmgr_arr_alarm),
      .arr_alarm_one    (fmgr_arr_alarm_one),
      .arr_alarm2_valid (arr_alarm2_valid),
      .arr_alarm2       (arr_alarm2),
      .fadd_alarm_valid (fadd_alarm_valid),
      .fadd_alarm       (fadd_alarm),
      .fadd_alarm_one   (fadd_alarm_one),
      .resid_alarm_valid(resid_alarm_valid),
      .resid_alarm      (resid_alarm),
      .resid_alarm_one  (resid_alarm_one),
      .seq_alarm_valid  (seq_alarm_valid),
      .seq_alarm        (seq_alarm),
      .mem_alarm_valid  (mem_alarm_valid),
      .mem_alarm        (mem_alarm),
      .mem_alarm_one    (mem_alarm_one),
      .op_issue         (op_issue),
      .op_desc          (op_desc),
      .op_end           (op_end),
      .op_end_chain     (op_end_chain),
      .op_end_ok        (op_end_ok),
      .job_start        (job_start),
      .job_end          (job_end),
      .job_tag          (seq_tag),
      .arr_idle         (arr_idle),
      .fadd_idle        (fadd_idle),
      .resid_idle       (resid_idle),
      .op_commit        (op_commit),
      .op_retry         (op_retry),
      .op_abort         (op_abort),
      .commit_chain     (commit_chain),
      .retry_one        (retry_one),
      .dp_flush         (dp_flush),
      .retired_mask     (retired_mask),
      .zeroize_cmd      (zeroize_cmd),
      .abort_thresh     (abort_thresh),
      .sweep_busy       (sweep_busy),
      .sweep_req        (sweep_req),
      .seq_stop         (seq_stop),
      .cancel           (cancel),
      .locked           (locked),
      .abort_count      (abort_count),
      .elog_sel         (elog_sel),
      .elog_data        (elog_data),
      .elog_count       (elog_count)
  );

endmodule
