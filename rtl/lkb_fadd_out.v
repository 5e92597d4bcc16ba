// Check stage, write packer, done and alarm of the vector unit

`include "lkb_defs.vh"

module lkb_fadd_out (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                  step,
    input wire                  arr_mode,
    input wire                  chain,
    input wire [`LKB_LEN_W-1:0] word,
    input wire                  extra_error,
    input wire                  write_en,
    input wire [`LKB_LEN_W-1:0] windex,
    input wire                  zero_check,
    input wire                  final_word,

    input wire [`LKB_WORD_W-1:0] sum_main,
    input wire [`LKB_WORD_W-1:0] sum_check,
    input wire [  `LKB_WORD_W:0] carries_main,
    input wire [  `LKB_WORD_W:0] carries_check,
    input wire                   y_top_main,
    input wire                   y_top_check,
    input wire                   parity_main,
    input wire                   parity_check,

    input wire                   vec_chain,
    input wire [ `LKB_LEN_W-1:0] vec_len_d,
    input wire [`LKB_BANK_W-1:0] vec_dst_bank,
    input wire [ `LKB_ROW_W-1:0] vec_dst_row,
    input wire [`LKB_SLOT_W-1:0] vec_dst_slot,

    input wire [ 2*`LKB_LEN_W-1:0] pend_len_d,
    input wire [2*`LKB_BANK_W-1:0] pend_dst_bank,
    input wire [ 2*`LKB_ROW_W-1:0] pend_dst_row,
    input wire [2*`LKB_SLOT_W-1:0] pend_dst_slot,

    input wire                    ninv_write,
    input wire [`LKB_DWORD_W-1:0] ninv_value,
    input wire                    ninv_error,
    input wire [             6:0] ninv_step,

    input wire                  clash,
    input wire                  clash_chain,
    input wire [`LKB_LEN_W-1:0] clash_word,

    input wire guard_error,

    // Residue of the sum words past len_d and of the final carries
    input  wire                  high_en,
    input  wire                  high_clear,
    output wire [`LKB_RES_W-1:0] high_res,

    output wire                    wr_req,
    output wire [ `LKB_BANK_W-1:0] wr_bank,
    output wire [  `LKB_ROW_W-1:0] wr_row,
    output wire [`LKB_DWORD_W-1:0] wr_data,
    output wire [ `LKB_SIDE_W-1:0] wr_side,

    output wire done,
    output wire done_chain,
    output wire done_arr,
    output wire busy,

    output wire                    alarm_valid,
    output wire [`LKB_ALARM_W-1:0] alarm,
    output wire                    alarm_one
);

  localparam W = `LKB_WORD_W;
  localparam DW = `LKB_DWORD_W;
  localparam LW = `LKB_LEN_W;
  localparam RW = `LKB_ROW_W;
  localparam BW = `LKB_BANK_W;
  localparam SW = `LKB_SIDE_W;
  localparam SLW = `LKB_SLOT_W;

  // Check stage: one cycle after the lanes
  reg          chk_valid_reg;
  reg          chk_arr_reg;
  reg          chk_chain_reg;
  reg [LW-1:0] chk_word_reg;
  reg [ W-1:0] chk_sum_reg;
  reg [ W-1:0] chk_sum_check_reg;
  reg [   W:0] chk_carries_main_reg;
  reg [   W:0] chk_carries_check_reg;
  reg [   1:0] chk_y_top_reg;
  reg [   1:0] chk_parity_reg;
  reg          chk_extra_reg;
  reg          chk_write_reg;
  reg [LW-1:0] chk_windex_reg;
  reg          chk_zero_reg;
  reg          chk_final_reg;
  reg          chk_high_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      chk_valid_reg <= 1'b0;
      chk_arr_reg <= 1'b0;
      chk_chain_reg <= 1'b0;
      chk_word_reg <= {LW{1'b0}};
      chk_sum_reg <= {W{1'b0}};
      chk_sum_check_reg <= {W{1'b0}};
      chk_carries_main_reg <= {(W + 1) {1'b0}};
      chk_carries_check_reg <= {(W + 1) {1'b0}};
      chk_y_top_reg <= 2'b00;
      chk_parity_reg <= 2'b00;
      chk_extra_reg <= 1'b0;
      chk_write_reg <= 1'b0;
      chk_windex_reg <= {LW{1'b0}};
      chk_zero_reg <= 1'b0;
      chk_final_reg <= 1'b0;
      chk_high_reg <= 1'b0;
    end else begin
      chk_valid_reg <= step;
      chk_arr_reg <= arr_mode;
      chk_chain_reg <= chain;
      chk_word_reg <= word;
      chk_sum_reg <= sum_main;
      chk_sum_check_reg <= sum_check;
      chk_carries_main_reg <= carries_main;
      chk_carries_check_reg <= carries_check;
      chk_y_top_reg <= {y_top_check, y_top_main};
      chk_parity_reg <= {parity_check, parity_main};
      chk_extra_reg <= extra_error;
      chk_write_reg <= write_en;
      chk_windex_reg <= windex;
      chk_zero_reg <= zero_check;
      chk_final_reg <= final_word;
      chk_high_reg <= high_en;
    end
  end

  // Both lanes must agree, and the sum must have the parity the check lane
  // predicts
  wire chk_mismatch = (chk_sum_reg != chk_sum_check_reg) ||
                      (chk_carries_main_reg != chk_carries_check_reg) ||
                      (chk_y_top_reg[0] != chk_y_top_reg[1]);
  wire chk_parity_error = (^chk_sum_reg != chk_parity_reg[1]) ||
                          (chk_parity_reg[0] != chk_parity_reg[1]);

  // Destination of the word in the check stage
  wire [LW-1:0] chk_len_d;
  wire [BW-1:0] chk_dst_bank;
  wire [RW-1:0] chk_dst_row;
  wire [SLW-1:0] chk_dst_slot;

  assign chk_len_d = chk_arr_reg ? pend_len_d[chk_chain_reg*LW+:LW] : vec_len_d;
  assign chk_dst_bank = chk_arr_reg ? pend_dst_bank[chk_chain_reg*BW+:BW] : vec_dst_bank;
  assign chk_dst_row = chk_arr_reg ? pend_dst_row[chk_chain_reg*RW+:RW] : vec_dst_row;
  assign chk_dst_slot = chk_arr_reg ? pend_dst_slot[chk_chain_reg*SLW+:SLW] : vec_dst_slot;

  // Write rows are filled low word first
  wire          chk_last_word = (chk_windex_reg == chk_len_d - 1'b1);
  wire          chk_emit = chk_valid_reg && chk_write_reg && (chk_windex_reg[0] || chk_last_word);
  wire [LW-1:0] chk_row = chk_windex_reg >> 1;
  wire [LW-1:0] last_row = (chk_len_d - 1'b1) >> 1;

  reg  [ W-1:0] low_word_reg;
  reg           wr_req_reg;
  reg  [BW-1:0] wr_bank_reg;
  reg  [RW-1:0] wr_row_reg;
  reg  [DW-1:0] wr_data_reg;
  reg  [SW-1:0] wr_side_reg;
  reg           wr_req_next;
  reg  [BW-1:0] wr_bank_next;
  reg  [RW-1:0] wr_row_next;
  reg  [DW-1:0] wr_data_next;
  reg  [SW-1:0] wr_side_next;
  reg           fin_reg;
  reg           fin_next;
  reg           fin_chain_reg;
  reg           fin_chain_next;
  reg           fin_arr_reg;
  reg           done_reg;
  reg           done_chain_reg;
  reg           done_arr_reg;

  always @(*) begin
    wr_req_next = 1'b0;
    wr_bank_next = wr_bank_reg;
    wr_row_next = wr_row_reg;
    wr_data_next = wr_data_reg;
    wr_side_next = wr_side_reg;
    fin_next = chk_valid_reg && chk_final_reg;
    fin_chain_next = chk_chain_reg;
    if (chk_emit) begin
      wr_req_next = 1'b1;
      wr_bank_next = chk_dst_bank;
      wr_row_next = chk_dst_row + {{(RW - LW) {1'b0}}, chk_row};
      wr_data_next = chk_windex_reg[0] ? {chk_sum_reg, low_word_reg} : {{W{1'b0}}, chk_sum_reg};
      wr_side_next = {
        chk_chain_reg,
        chk_dst_slot,
        chk_row == {LW{1'b0}},
        chk_row == last_row,
        chk_windex_reg[0] ? 2'b11 : 2'b01
      };
    end else if (ninv_write) begin
      wr_req_next = 1'b1;
      wr_bank_next = vec_dst_bank;
      wr_row_next = vec_dst_row;
      wr_data_next = ninv_value;
      wr_side_next = {vec_chain, vec_dst_slot, 4'b1111};
      fin_next = 1'b1;
      fin_chain_next = vec_chain;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      low_word_reg <= {W{1'b0}};
      wr_req_reg <= 1'b0;
      wr_bank_reg <= {BW{1'b0}};
      wr_row_reg <= {RW{1'b0}};
      wr_data_reg <= {DW{1'b0}};
      wr_side_reg <= {SW{1'b0}};
      fin_reg <= 1'b0;
      fin_chain_reg <= 1'b0;
      fin_arr_reg <= 1'b0;
      done_reg <= 1'b0;
      done_chain_reg <= 1'b0;
      done_arr_reg <= 1'b0;
    end else begin
      if (chk_valid_reg && chk_write_reg && !chk_windex_reg[0]) low_word_reg <= chk_sum_reg;
      wr_req_reg <= wr_req_next;
      wr_bank_reg <= wr_bank_next;
      wr_row_reg <= wr_row_next;
      wr_data_reg <= wr_data_next;
      wr_side_reg <= wr_side_next;
      fin_reg <= fin_next;
      fin_chain_reg <= fin_chain_next;
      fin_arr_reg <= chk_arr_reg;
      done_reg <= fin_reg;
      done_chain_reg <= fin_chain_reg;
      done_arr_reg <= fin_arr_reg;
    end
  end

  assign wr_req = wr_req_reg;
  assign wr_bank = wr_bank_reg;
  assign wr_row = wr_row_reg;
  assign wr_data = wr_data_reg;
  assign wr_side = wr_side_reg;
  assign done = done_reg;
  assign done_chain = done_chain_reg;
  assign done_arr = done_arr_reg;
  assign busy = chk_valid_reg || wr_req_reg || fin_reg || done_reg;

  // High residue: the sum words that are not written and, at the final word,
  // both carries out of it, folded in one stage and accumulated in the next
  localparam RSW = `LKB_RES_W;

  wire high_take = chk_valid_reg && !chk_arr_reg;
  wire [W-1:0] high_word = (high_take && chk_high_reg) ? chk_sum_reg : {W{1'b0}};
  wire [   1:0] high_carry = (high_take && chk_final_reg) ?
                             {1'b0, chk_carries_main_reg[W]} + {1'b0, chk_y_top_reg[0]} : 2'd0;
  wire [RSW-1:0] fold_sum = high_word[RSW-1:0] ^ high_word[W-1:RSW] ^ {{(RSW - 2) {1'b0}}, high_carry};
  wire [RSW-1:0] fold_major = (high_word[RSW-1:0] & high_word[W-1:RSW]) |
                             (high_word[RSW-1:0] & {{(RSW - 2) {1'b0}}, high_carry}) |
                             (high_word[W-1:RSW] & {{(RSW - 2) {1'b0}}, high_carry});
  wire [RSW-1:0] fold_res;
  wire [RSW-1:0] high_acc_sum;
  reg [RSW-1:0] high_fold_reg;
  reg [RSW-1:0] high_acc_reg;

  lkb_res_add u_high_fold (
      .a  (fold_sum),
      .b  ({fold_major[RSW-2:0], fold_major[RSW-1]}),
      .sum(fold_res)
  );

  lkb_res_add u_high_acc (
      .a  (high_acc_reg),
      .b  (high_fold_reg),
      .sum(high_acc_sum)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      high_fold_reg <= {RSW{1'b0}};
      high_acc_reg  <= {RSW{1'b0}};
    end else begin
      high_fold_reg <= fold_res;
      high_acc_reg  <= high_clear ? {RSW{1'b0}} : high_acc_sum;
    end
  end

  assign high_res = high_acc_reg;

  // Alarm
  reg                    alarm_valid_reg;
  reg [`LKB_ALARM_W-1:0] alarm_reg;
  reg                    alarm_valid_next;
  reg [`LKB_ALARM_W-1:0] alarm_next;

  function automatic [`LKB_ALARM_W-1:0] fadd_record;
    input record_chain;
    input [LW-1:0] record_word;
    input [SLW-1:0] slot;
    begin
      fadd_record = {
        `LKB_ASRC_FADD,
        record_chain,
        {`LKB_PE_W{1'b0}},
        record_word,
        {`LKB_ITER_W{1'b0}},
        {(16 - SLW) {1'b0}},
        slot
      };
    end
  endfunction

  always @(*) begin
    alarm_valid_next = 1'b0;
    alarm_next = alarm_reg;
    if (chk_valid_reg && (chk_mismatch || chk_parity_error || chk_extra_reg ||
                          (chk_zero_reg && (chk_sum_reg != {W{1'b0}})))) begin
      alarm_valid_next = 1'b1;
      alarm_next = fadd_record(chk_chain_reg, chk_word_reg, chk_dst_slot);
    end else if (ninv_error) begin
      alarm_valid_next = 1'b1;
      alarm_next = fadd_record(vec_chain, {1'b0, ninv_step}, vec_dst_slot);
    end else if (clash) begin
      alarm_valid_next = 1'b1;
      alarm_next = fadd_record(clash_chain, clash_word, pend_dst_slot[clash_chain*SLW+:SLW]);
    end else if (guard_error) begin
      alarm_valid_next = 1'b1;
      alarm_next = fadd_record(vec_chain, word, vec_dst_slot);
    end
  end

  // Only the lane compare and parity of a result word belong to the chain of that word. The
  // other errors come from control that both chains share.
  reg alarm_one_reg;
  wire word_error = chk_valid_reg && (chk_mismatch || chk_parity_error);
  wire shared_error = (chk_valid_reg && (chk_extra_reg ||
      (chk_zero_reg && (chk_sum_reg != {W{1'b0}})))) || ninv_error || clash || guard_error;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      alarm_valid_reg <= 1'b0;
      alarm_reg <= {`LKB_ALARM_W{1'b0}};
      alarm_one_reg <= 1'b0;
    end else begin
      alarm_valid_reg <= alarm_valid_next;
      alarm_reg <= alarm_next;
      alarm_one_reg <= word_error && !shared_error;
    end
  end

  assign alarm_valid = alarm_valid_reg;
  assign alarm = alarm_reg;
  assign alarm_one = alarm_one_reg;

endmodule
