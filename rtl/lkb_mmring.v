// Feed into slot 0, fix bus and ring buffer of the Montgomery array
//
// The schedules' feed and fix words are registered here and leave on the operand lanes of slot 0
// and on the fix bus. T returns from slot NUM_PE-1 to slot 0 through the ring buffer, and words
// pass straight through while it is empty, so a round can follow 2*NUM_PE cycles after the
// previous one. PE 0 resolves its quotient from the head word in the cycle it arrives, so
// everything slot 0 takes from the head comes from flops loaded a cycle ahead, and every such copy
// is compared with the signal it copies.

`include "lkb_defs.vh"

module lkb_mmring #(
    parameter RING_DEPTH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Schedule words, one schedule at a time
    input wire [              1:0] feed_load,
    input wire [2*`LKB_WORD_W-1:0] feed_b,
    input wire [              1:0] feed_b_par,
    input wire [2*`LKB_WORD_W-1:0] feed_nt,
    input wire [              1:0] feed_nt_par,
    input wire [              1:0] fix_on,
    input wire [2*`LKB_WORD_W-1:0] fix_word_in,
    input wire [              1:0] fix_par_in,
    input wire [              1:0] ring_push_window,
    input wire [              1:0] head_act_now,
    input wire [              1:0] head_first_now,
    input wire [              1:0] head_zero_now,
    input wire [              1:0] act_ahead,
    input wire [              1:0] first_ahead,
    input wire [              1:0] zero_ahead,

    // Link words leaving slot NUM_PE-1
    input wire                   s_link_valid,
    input wire [`LKB_WORD_W-1:0] s_link_sum,
    input wire [  `LKB_WORD_W:0] s_link_carry,
    input wire                   s_link_sum_par,
    input wire                   s_link_carry_par,

    // Link and operand words into slot 0
    output wire                   m_link_valid,
    output wire                   m_link_first,
    output wire [`LKB_WORD_W-1:0] m_link_sum,
    output wire [  `LKB_WORD_W:0] m_link_carry,
    output wire                   m_link_sum_par,
    output wire                   m_link_carry_par,
    output wire                   m_op_valid,
    output wire [`LKB_WORD_W-1:0] m_op_b,
    output wire                   m_op_b_par,
    output wire [`LKB_WORD_W-1:0] m_op_nt,
    output wire                   m_op_nt_par,
    output wire                   m_op_chain,

    // Fix bus
    output wire [`LKB_WORD_W-1:0] fix_word,
    output wire                   fix_par,
    output wire                   fix_chain,
    output wire                   fix_live,

    // Checks
    output wire                        feed_par_err,
    output wire                        fix_par_err,
    output wire                        ring_par_err,
    output wire                        ring_ctl_err,
    output wire [$clog2(RING_DEPTH):0] ring_count
);

  localparam WW = `LKB_WORD_W;
  localparam LINK_W = WW + WW + 1 + 2;
  localparam RING_AW = $clog2(RING_DEPTH);
  localparam integer RING_LAST_I = RING_DEPTH - 1;
  localparam [RING_AW-1:0] RING_LAST = RING_LAST_I[RING_AW-1:0];

  // Feed and fix bus registers
  reg feed_valid_reg;
  reg feed_chain_reg;
  reg [WW-1:0] feed_b_reg;
  reg feed_b_par_reg;
  reg [WW-1:0] feed_nt_reg;
  reg feed_nt_par_reg;
  reg fix_chain_reg;
  reg [WW-1:0] fix_word_reg;
  reg fix_par_reg;
  reg fix_live_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      feed_valid_reg  <= 1'b0;
      feed_chain_reg  <= 1'b0;
      feed_b_reg      <= {WW{1'b0}};
      feed_b_par_reg  <= 1'b0;
      feed_nt_reg     <= {WW{1'b0}};
      feed_nt_par_reg <= 1'b0;
      fix_chain_reg   <= 1'b0;
      fix_word_reg    <= {WW{1'b0}};
      fix_par_reg     <= 1'b0;
      fix_live_reg    <= 1'b0;
    end else begin
      feed_valid_reg  <= |feed_load;
      feed_chain_reg  <= feed_load[1];
      feed_b_reg      <= feed_b[0+:WW] | feed_b[WW+:WW];
      feed_b_par_reg  <= |feed_b_par;
      feed_nt_reg     <= feed_nt[0+:WW] | feed_nt[WW+:WW];
      feed_nt_par_reg <= |feed_nt_par;
      fix_chain_reg   <= fix_on[1];
      fix_word_reg    <= fix_word_in[0+:WW] | fix_word_in[WW+:WW];
      fix_par_reg     <= |fix_par_in;
      fix_live_reg    <= |fix_on;
    end
  end

  assign feed_par_err = feed_valid_reg &&
      (((^feed_b_reg) ^ feed_b_par_reg) || ((^feed_nt_reg) ^ feed_nt_par_reg));
  assign fix_par_err = (^fix_word_reg) ^ fix_par_reg;

  // Ring buffer
  wire [LINK_W-1:0] ring_in = {s_link_carry_par, s_link_sum_par, s_link_carry, s_link_sum};
  reg [LINK_W-1:0] ring_mem[0:RING_DEPTH-1];
  reg [RING_AW-1:0] ring_wr_reg;
  reg [RING_AW-1:0] ring_rd_reg;
  reg [RING_AW:0] ring_count_reg;
  reg ring_empty_reg;
  reg [LINK_W-1:0] ring_head_reg;
  reg [1:0] head_act_reg;
  reg [1:0] head_first_reg;
  reg [1:0] head_zero_reg;
  reg head_through_reg;
  reg head_stored_reg;

  wire head_act = |head_act_reg;
  wire head_first = |head_first_reg;
  wire head_zero = head_act_reg[1] ? head_zero_reg[1] : head_zero_reg[0];
  wire head_data = head_act && !head_zero;
  wire ring_pop = head_data;
  wire ring_empty = (ring_count_reg == {(RING_AW + 1) {1'b0}});
  wire ring_one = (ring_count_reg == {{RING_AW{1'b0}}, 1'b1});
  wire ring_window = |ring_push_window;
  wire ring_push = ring_window && !(ring_empty && ring_pop);
  wire ring_pop_mem = ring_pop && !ring_empty;
  wire [RING_AW:0] ring_count_next = ring_count_reg + {{RING_AW{1'b0}}, ring_push} -
      {{RING_AW{1'b0}}, ring_pop_mem};
  wire [RING_AW-1:0] ring_rd_next = (ring_rd_reg == RING_LAST) ? {RING_AW{1'b0}} :
      ring_rd_reg + 1'b1;
  wire ring_empty_next = flush || (ring_count_next == {(RING_AW + 1) {1'b0}});
  wire head_zero_next = act_ahead[1] ? zero_ahead[1] : zero_ahead[0];
  wire head_data_next = (|act_ahead) && !head_zero_next;

  wire [LINK_W-1:0] ring_out = ring_empty_reg ? ring_in : ring_head_reg;

  wire ring_gap_err = ring_window && !s_link_valid;
  wire ring_under_err = ring_pop && ring_empty && !ring_window;
  wire ring_over_err = ring_push && !ring_pop_mem && (ring_count_reg == RING_DEPTH[RING_AW:0]);
  wire ring_copy_err = (ring_empty_reg ^ ring_empty) || (head_act_reg != head_act_now) ||
      (head_first_reg != head_first_now) || (head_zero_reg != head_zero_now) ||
      (head_through_reg ^ (head_data && ring_empty_reg)) ||
      (head_stored_reg ^ (head_data && !ring_empty_reg));
  assign ring_par_err = ring_pop_mem &&
      (((^ring_out[WW-1:0]) ^ ring_out[2*WW+1]) || ((^ring_out[2*WW:WW]) ^ ring_out[2*WW+2]));
  assign ring_ctl_err = ring_gap_err || ring_under_err || ring_over_err || ring_copy_err;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ring_wr_reg    <= {RING_AW{1'b0}};
      ring_rd_reg    <= {RING_AW{1'b0}};
      ring_count_reg <= {(RING_AW + 1) {1'b0}};
    end else begin
      if (ring_push)
        ring_wr_reg <= (ring_wr_reg == RING_LAST) ? {RING_AW{1'b0}} : ring_wr_reg + 1'b1;
      if (ring_pop_mem) ring_rd_reg <= ring_rd_next;
      ring_count_reg <= ring_count_next;
    end
    if (ring_push) ring_mem[ring_wr_reg] <= ring_in;

    // Oldest word: the incoming word when it becomes the oldest, else the next stored one
    if (!rst_n) ring_head_reg <= {LINK_W{1'b0}};
    else if (ring_push && (ring_empty || (ring_one && ring_pop_mem))) ring_head_reg <= ring_in;
    else if (ring_pop_mem) ring_head_reg <= ring_mem[ring_rd_next];
  end

  // Head control, a cycle ahead. A flush empties the buffer but the schedules decide the head.
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_empty_reg   <= 1'b1;
      head_act_reg     <= 2'b00;
      head_first_reg   <= 2'b00;
      head_zero_reg    <= 2'b00;
      head_through_reg <= 1'b0;
      head_stored_reg  <= 1'b0;
    end else begin
      ring_empty_reg   <= ring_empty_next;
      head_act_reg     <= act_ahead;
      head_first_reg   <= first_ahead;
      head_zero_reg    <= zero_ahead;
      head_through_reg <= head_data_next && ring_empty_next;
      head_stored_reg  <= head_data_next && !ring_empty_next;
    end
  end

  // Head word: one AND-OR gate behind slot NUM_PE-1 and the head register
  assign m_link_valid = head_act;
  assign m_link_first = head_first;
  assign m_link_sum = (ring_in[WW-1:0] & {WW{head_through_reg}}) |
      (ring_head_reg[WW-1:0] & {WW{head_stored_reg}});
  assign m_link_carry = (ring_in[2*WW:WW] & {(WW + 1) {head_through_reg}}) |
      (ring_head_reg[2*WW:WW] & {(WW + 1) {head_stored_reg}});
  assign m_link_sum_par = (ring_in[2*WW+1] && head_through_reg) ||
      (ring_head_reg[2*WW+1] && head_stored_reg);
  assign m_link_carry_par = (ring_in[2*WW+2] && head_through_reg) ||
      (ring_head_reg[2*WW+2] && head_stored_reg);

  assign m_op_valid = feed_valid_reg;
  assign m_op_b = feed_b_reg;
  assign m_op_b_par = feed_b_par_reg;
  assign m_op_nt = feed_nt_reg;
  assign m_op_nt_par = feed_nt_par_reg;
  assign m_op_chain = feed_chain_reg;
  assign fix_word = fix_word_reg;
  assign fix_par = fix_par_reg;
  assign fix_chain = fix_chain_reg;
  assign fix_live = fix_live_reg;
  assign ring_count = ring_count_reg;

endmodule
