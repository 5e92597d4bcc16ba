// Port bundle of lkb_opmem for the unit testbench

`include "lkb_defs.vh"

interface lkb_opmem_if (
    input logic clk
);
  logic                                rst_n;
  logic [             `LKB_NUM_RD-1:0] rd_req;
  logic [ `LKB_NUM_RD*`LKB_BANK_W-1:0] rd_bank;
  logic [  `LKB_NUM_RD*`LKB_ROW_W-1:0] rd_row;
  logic [ `LKB_NUM_RD*`LKB_SIDE_W-1:0] rd_side;
  logic [             `LKB_NUM_RD-1:0] rd_valid;
  logic [`LKB_NUM_RD*`LKB_DWORD_W-1:0] rd_data;
  logic [ `LKB_NUM_RD*`LKB_SIDE_W-1:0] rd_side_out;
  logic                                wr_req;
  logic [             `LKB_BANK_W-1:0] wr_bank;
  logic [              `LKB_ROW_W-1:0] wr_row;
  logic [            `LKB_DWORD_W-1:0] wr_data;
  logic [             `LKB_SIDE_W-1:0] wr_side;
  logic                                host_req;
  logic                                host_we;
  logic [              `LKB_ROW_W-1:0] host_row;
  logic [            `LKB_DWORD_W-1:0] host_wdata;
  logic                                host_gnt;
  logic                                host_rvalid;
  logic [            `LKB_DWORD_W-1:0] host_rdata;
  logic                                host_rerr;
  logic                                clr_req;
  logic [             `LKB_BANK_W-1:0] clr_bank;
  logic [              `LKB_ROW_W-1:0] clr_row;
  logic [              `LKB_LEN_W-1:0] clr_rows;
  logic                                clr_busy;
  logic                                sweep_req;
  logic                                sweep_busy;
  logic [              `LKB_CYC_W-1:0] ecc_corr_count;
  logic [              `LKB_CYC_W-1:0] ecc_uncorr_count;
  logic                                alarm_valid;
  logic [            `LKB_ALARM_W-1:0] alarm;
  logic                                alarm_one;
endinterface
