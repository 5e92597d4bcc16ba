// lkb_fmgr unit test interface

`include "lkb_defs.vh"

interface lkb_fmgr_if #(
    parameter int NUM_PE = `LKB_NUM_PE
) (
    input logic clk
);
  logic                    rst_n;
  logic [             4:0] alarm_valid;
  logic [`LKB_ALARM_W-1:0] alarm           [5];
  logic [             4:0] alarm_one;
  logic                    alarm2_valid;
  logic [`LKB_ALARM_W-1:0] alarm2;
  logic                    op_issue;
  logic [   `LKB_OP_W-1:0] op_desc;
  logic                    op_end;
  logic                    op_end_chain;
  logic                    op_end_ok;
  logic                    job_start;
  logic                    job_end;
  logic [  `LKB_TAG_W-1:0] job_tag;
  logic                    arr_idle;
  logic                    fadd_idle;
  logic                    resid_idle;
  logic                    op_commit;
  logic                    op_retry;
  logic                    op_abort;
  logic                    commit_chain;
  logic                    retry_one;
  logic                    dp_flush;
  logic [      NUM_PE-1:0] retired_mask;
  logic                    zeroize_cmd;
  logic [             7:0] abort_thresh;
  logic                    sweep_busy;
  logic                    sweep_req;
  logic                    seq_stop;
  logic                    cancel;
  logic                    locked;
  logic [             7:0] abort_count;
  logic [             3:0] elog_sel;
  logic [ `LKB_ELOG_W-1:0] elog_data;
  logic [             4:0] elog_count;

  // Set while a test drives the datapath past the flush limit on purpose
  logic                    flush_check_off;

  // Set while a test lets a job stall up to the progress limit on purpose
  logic                    progress_check_off;
endinterface
