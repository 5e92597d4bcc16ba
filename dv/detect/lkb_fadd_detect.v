// lkb_fadd with the units that check its results, for the detection-coverage netlist

`include "lkb_defs.vh"

module lkb_fadd_detect (
    input wire clk,
    input wire rst_n,

    // Issue, flush and commit
    input wire                 op_issue,
    input wire [`LKB_OP_W-1:0] op_desc,
    input wire                 flush,
    input wire                 tags_clear,
    input wire                 commit,
    input wire                 commit_chain,

    // Array results and quotients
    input wire                   res_valid,
    input wire [ `LKB_CSW_W-1:0] res_word,
    input wire                   res_chain,
    input wire                   res_first,
    input wire                   res_last,
    input wire                   q_valid,
    input wire [`LKB_WORD_W-1:0] q_data,
    input wire                   q_chain,
    input wire                   qf_valid,
    input wire [`LKB_WORD_W-1:0] qf_data,
    input wire                   qf_chain,

    // Array read ports
    input  wire [               3:0] arr_rd_req,
    input  wire [ 4*`LKB_BANK_W-1:0] arr_rd_bank,
    input  wire [  4*`LKB_ROW_W-1:0] arr_rd_row,
    input  wire [ 4*`LKB_SIDE_W-1:0] arr_rd_side,
    output wire [               3:0] arr_rd_valid,
    output wire [4*`LKB_DWORD_W-1:0] arr_rd_data,
    output wire [ 4*`LKB_SIDE_W-1:0] arr_rd_side_out,

    // Exponent read port
    input  wire                    seq_rd_req,
    input  wire [ `LKB_BANK_W-1:0] seq_rd_bank,
    input  wire [  `LKB_ROW_W-1:0] seq_rd_row,
    input  wire [ `LKB_SIDE_W-1:0] seq_rd_side,
    output wire                    seq_rd_valid,
    output wire [`LKB_DWORD_W-1:0] seq_rd_data,

    // Host port
    input  wire                    host_req,
    input  wire                    host_we,
    input  wire [  `LKB_ROW_W-1:0] host_row,
    input  wire [`LKB_DWORD_W-1:0] host_wdata,
    output wire                    host_gnt,
    output wire                    host_rvalid,
    output wire [`LKB_DWORD_W-1:0] host_rdata,
    output wire                    host_rerr,

    // Slot clear and sweep
    input  wire                   clr_req,
    input  wire [`LKB_BANK_W-1:0] clr_bank,
    input  wire [ `LKB_ROW_W-1:0] clr_row,
    input  wire [ `LKB_LEN_W-1:0] clr_rows,
    output wire                   clr_busy,
    input  wire                   sweep_req,
    output wire                   sweep_busy,
    output wire [ `LKB_CYC_W-1:0] ecc_corr_count,
    output wire [ `LKB_CYC_W-1:0] ecc_uncorr_count,

    // lkb_fadd to lkb_seq and lkb_fmgr
    output wire fadd_ready,
    output wire fadd_idle,
    output wire fadd_done,
    output wire fadd_done_chain,
    output wire flag_lt,
    output wire flag_eq,
    output wire flag_neg,

    // lkb_resid to lkb_mmarray and lkb_fmgr
    output wire                    resid_idle,
    output wire [2*`LKB_RES_W-1:0] ctx_res_b,
    output wire [2*`LKB_RES_W-1:0] ctx_res_nt,
    output wire                    op_end,
    output wire                    op_end_chain,
    output wire                    op_end_ok,

    // Alarms
    output wire                    fadd_alarm_valid,
    output wire [`LKB_ALARM_W-1:0] fadd_alarm,
    output wire                    fadd_alarm_one,
    output wire                    resid_alarm_valid,
    output wire [`LKB_ALARM_W-1:0] resid_alarm,
    output wire                    resid_alarm_one,
    output wire                    mem_alarm_valid,
    output wire [`LKB_ALARM_W-1:0] mem_alarm
);

  localparam NRD = `LKB_NUM_RD;
  localparam SW = `LKB_SIDE_W;

  // Engine memory ports, in the order of lkb_top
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
  wire [                 2:0] fadd_rd_req;
  wire [   3*`LKB_BANK_W-1:0] fadd_rd_bank;
  wire [    3*`LKB_ROW_W-1:0] fadd_rd_row;
  wire [            3*SW-1:0] fadd_rd_side;

  // lkb_fadd to lkb_resid
  wire                        vec_branch;
  wire [      `LKB_RES_W-1:0] vec_high;

  assign rd_req          = {seq_rd_req, fadd_rd_req, arr_rd_req};
  assign rd_bank         = {seq_rd_bank, fadd_rd_bank, arr_rd_bank};
  assign rd_row          = {seq_rd_row, fadd_rd_row, arr_rd_row};
  assign rd_side         = {seq_rd_side, fadd_rd_side, arr_rd_side};

  assign arr_rd_valid    = rd_valid[3:0];
  assign arr_rd_data     = rd_data[4*`LKB_DWORD_W-1:0];
  assign arr_rd_side_out = rd_side_out[4*SW-1:0];
  assign seq_rd_valid    = rd_valid[`LKB_RD_SEQ_E];
  assign seq_rd_data     = rd_data[`LKB_RD_SEQ_E*`LKB_DWORD_W+:`LKB_DWORD_W];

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
      .alarm           (mem_alarm)
  );

  lkb_fadd u_fadd (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_issue   (op_issue),
      .op_desc    (op_desc),
      .ready      (fadd_ready),
      .flush      (flush),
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
      .flush       (flush),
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
      .commit      (commit),
      .commit_chain(commit_chain),
      .alarm_valid (resid_alarm_valid),
      .alarm       (resid_alarm),
      .alarm_one   (resid_alarm_one)
  );

endmodule
