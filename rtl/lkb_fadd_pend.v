// Pending array results of one vector unit copy, one per chain

`include "lkb_defs.vh"

module lkb_fadd_pend (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                   issue,
    input wire                   issue_chain,
    input wire                   issue_nt,
    input wire [ `LKB_LEN_W-1:0] issue_len_d,
    input wire [`LKB_OPND_W-1:0] issue_dst,

    input wire vec_idle,
    input wire res_valid,
    input wire res_chain,
    input wire res_first,
    input wire res_last,

    input wire done,
    input wire done_chain,
    input wire done_arr,

    output wire [              1:0] pend_valid,
    output wire [ 2*`LKB_LEN_W-1:0] pend_len_d,
    output wire [2*`LKB_OPND_W-1:0] pend_dst,

    // Word of the result stream and where it goes
    output wire                  arr_step,
    output wire                  arr_clash,
    output wire [`LKB_LEN_W-1:0] arr_word,
    output wire                  arr_nt,
    output wire                  arr_count_error,
    output wire                  arr_write,
    output wire [`LKB_LEN_W-1:0] arr_windex,
    output wire                  arr_zero,

    // State under the guard's parity, now and next
    output wire [2+2*`LKB_LEN_W+2*`LKB_OPND_W+2+`LKB_LEN_W-1:0] ctl_now,
    output wire [2+2*`LKB_LEN_W+2*`LKB_OPND_W+2+`LKB_LEN_W-1:0] ctl_next
);

  localparam LW = `LKB_LEN_W;
  localparam OW = `LKB_OPND_W;

  reg  [   1:0] pend_valid_reg;
  reg  [   1:0] pend_valid_next;
  reg  [   1:0] pend_nt_reg;
  reg  [   1:0] pend_nt_next;
  reg  [LW-1:0] pend_len_d_reg                                    [0:1];
  reg  [OW-1:0] pend_dst_reg                                      [0:1];
  reg  [LW-1:0] pend_len_d_next                                   [0:1];
  reg  [OW-1:0] pend_dst_next                                     [0:1];
  reg  [LW-1:0] arr_word_reg;
  reg  [LW-1:0] arr_word_next;

  // Result stream
  wire [LW-1:0] arr_skip = arr_nt ? 8'd2 : 8'd0;
  wire [LW-1:0] arr_expect = pend_len_d_reg[res_chain] + arr_skip;

  assign arr_word = res_first ? {LW{1'b0}} : arr_word_reg;
  assign arr_nt = pend_nt_reg[res_chain];
  assign arr_step = res_valid && pend_valid_reg[res_chain] && vec_idle;
  assign arr_clash = res_valid && pend_valid_reg[res_chain] && !vec_idle;
  assign arr_count_error = res_last ? (arr_word != arr_expect - 1'b1) :
                                      (arr_word >= arr_expect - 1'b1);
  assign arr_write = (arr_word >= arr_skip) && (arr_word - arr_skip < pend_len_d_reg[res_chain]);
  assign arr_windex = arr_word - arr_skip;
  assign arr_zero = arr_word < arr_skip;

  // Valid flags and word count
  always @(*) begin
    pend_valid_next = pend_valid_reg;
    arr_word_next   = arr_word_reg;
    if (arr_step) arr_word_next = arr_word + 1'b1;
    if (done && done_arr) pend_valid_next[done_chain] = 1'b0;
    if (issue) pend_valid_next[issue_chain] = 1'b1;
    if (flush) pend_valid_next = 2'b00;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= 2'b00;
      arr_word_reg   <= {LW{1'b0}};
    end else begin
      pend_valid_reg <= pend_valid_next;
      arr_word_reg   <= arr_word_next;
    end
  end

  // Descriptor fields
  wire    pend_load = issue && !flush;
  integer c;

  always @(*) begin
    for (c = 0; c < 2; c = c + 1) begin
      pend_nt_next[c]    = pend_nt_reg[c];
      pend_len_d_next[c] = pend_len_d_reg[c];
      pend_dst_next[c]   = pend_dst_reg[c];
      if (pend_load && (issue_chain == c[0])) begin
        pend_nt_next[c]    = issue_nt;
        pend_len_d_next[c] = issue_len_d;
        pend_dst_next[c]   = issue_dst;
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < 2; c = c + 1) begin
      if (!rst_n) begin
        pend_nt_reg[c]    <= 1'b0;
        pend_len_d_reg[c] <= {LW{1'b0}};
        pend_dst_reg[c]   <= {OW{1'b0}};
      end else begin
        pend_nt_reg[c]    <= pend_nt_next[c];
        pend_len_d_reg[c] <= pend_len_d_next[c];
        pend_dst_reg[c]   <= pend_dst_next[c];
      end
    end
  end

  assign pend_valid = pend_valid_reg;
  assign pend_len_d = {pend_len_d_reg[1], pend_len_d_reg[0]};
  assign pend_dst = {pend_dst_reg[1], pend_dst_reg[0]};

  assign ctl_now = {
    pend_nt_reg,
    pend_len_d_reg[1],
    pend_len_d_reg[0],
    pend_dst_reg[1],
    pend_dst_reg[0],
    pend_valid_reg,
    arr_word_reg
  };

  assign ctl_next = {
    pend_nt_next,
    pend_len_d_next[1],
    pend_len_d_next[0],
    pend_dst_next[1],
    pend_dst_next[0],
    pend_valid_next,
    arr_word_next
  };

endmodule
