// Assertions for the held write of lkb_fadd

`include "lkb_defs.vh"

module lkb_fadd_hold_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input logic                    main_wr_req,
    input logic [ `LKB_BANK_W-1:0] main_wr_bank,
    input logic [  `LKB_ROW_W-1:0] main_wr_row,
    input logic [`LKB_DWORD_W-1:0] main_wr_data,
    input logic [ `LKB_SIDE_W-1:0] main_wr_side,
    input logic                    check_wr_req,
    input logic [ `LKB_BANK_W-1:0] check_wr_bank,
    input logic [  `LKB_ROW_W-1:0] check_wr_row,
    input logic [`LKB_DWORD_W-1:0] check_wr_data,
    input logic [ `LKB_SIDE_W-1:0] check_wr_side,
    input logic                    wr_req,
    input logic [ `LKB_BANK_W-1:0] wr_bank,
    input logic [  `LKB_ROW_W-1:0] wr_row,
    input logic [`LKB_DWORD_W-1:0] wr_data,
    input logic [ `LKB_SIDE_W-1:0] wr_side,
    input logic                    main_done,
    input logic                    done,
    input logic                    main_held,
    input logic                    check_held,
    input logic                    alarm_valid
);

  logic copies_agree;

  assign copies_agree = main_wr_req && check_wr_req && (main_wr_bank == check_wr_bank) &&
                        (main_wr_row == check_wr_row) && (main_wr_data == check_wr_data) &&
                        (main_wr_side == check_wr_side);

  // Previous cycle out of reset
  logic past_valid;
  always_ff @(posedge clk) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  // A write reaches lkb_opmem only in the cycle after both copies emitted it
  // alike, and exactly as they emitted it
  a_write_after_compare :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) wr_req |-> $past(
      copies_agree
  ) && !$past(
      flush
  ));
  a_write_as_compared :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) wr_req |-> wr_bank == $past(
      check_wr_bank
  ) && wr_row == $past(
      check_wr_row
  ) && wr_data == $past(
      check_wr_data
  ) && wr_side == $past(
      check_wr_side
  ));

  // A held write of either copy that does not go out raises FADD in its own
  // cycle (compare of the copies) or in the next (split of the held copies)
  a_drop_alarms :
  assert property (@(posedge clk) disable iff (!rst_n) (main_held || check_held) && !wr_req |=>
                   alarm_valid || $past(
      alarm_valid
  ));

  // done is held with the writes, one cycle behind the copies
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$past(
      flush
  ) |-> done == $past(
      main_done
  ));

endmodule

bind lkb_fadd lkb_fadd_hold_chk u_fadd_hold_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .main_wr_req  (main_wr_req),
    .main_wr_bank (main_wr_bank),
    .main_wr_row  (main_wr_row),
    .main_wr_data (main_wr_data),
    .main_wr_side (main_wr_side),
    .check_wr_req (check_wr_req),
    .check_wr_bank(check_wr_bank),
    .check_wr_row (check_wr_row),
    .check_wr_data(check_wr_data),
    .check_wr_side(check_wr_side),
    .wr_req       (wr_req),
    .wr_bank      (wr_bank),
    .wr_row       (wr_row),
    .wr_data      (wr_data),
    .wr_side      (wr_side),
    .main_done    (main_done),
    .done         (done),
    .main_held    (hold_req_reg),
    .check_held   (hold_check_req_reg),
    .alarm_valid  (alarm_valid)
);
