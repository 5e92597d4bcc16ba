// Schedule and operand feed of one array operation
//
// The array holds one of these per chain. It walks the physical slots of the ring two cycles apart,
// starts a pass on every active slot until the iterations and the fix pass are placed, and reads A,
// B, N tilde, N' and N for its own passes on its chain's phases. An operation accepted while the
// other chain's operation runs waits here until that operation has placed its last pass, issued
// its last read and will have left slot 0 by the time this one's first pass would start there.

`include "lkb_defs.vh"

module lkb_mmsched #(
    parameter NUM_PE    = `LKB_NUM_PE,
    parameter MAX_WORDS = `LKB_MAX_WORDS,
    parameter CHAIN     = 0
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire phase,

    // Operation and ring shape
    input wire                  accept,
    input wire [ `LKB_OP_W-1:0] op_desc,
    input wire                  go_ok,
    input wire [    NUM_PE-1:0] active,
    input wire [           5:0] active_count,
    input wire [`LKB_RES_W-1:0] ctx_res_b,
    input wire [`LKB_RES_W-1:0] ctx_res_nt,

    // Read ports A, B, N tilde and N
    output wire                      a_req,
    output wire [   `LKB_BANK_W-1:0] a_bank,
    output wire [    `LKB_ROW_W-1:0] a_row,
    output wire [   `LKB_SIDE_W-1:0] a_side,
    output wire                      b_req,
    output wire [   `LKB_BANK_W-1:0] b_bank,
    output wire [    `LKB_ROW_W-1:0] b_row,
    output wire [   `LKB_SIDE_W-1:0] b_side,
    output wire                      nt_req,
    output wire [    `LKB_ROW_W-1:0] nt_row,
    output wire [   `LKB_SIDE_W-1:0] nt_side,
    output wire                      n_req,
    output wire [    `LKB_ROW_W-1:0] n_row,
    output wire [   `LKB_SIDE_W-1:0] n_side,
    input  wire [               3:0] rd_valid,
    input  wire [4*`LKB_DWORD_W-1:0] rd_data,

    // Pass starts
    output wire                   fire,
    output wire [     NUM_PE-1:0] fire_slot,
    output wire [            1:0] start_mode,
    output wire [`LKB_ITER_W-1:0] start_iter,
    output wire [`LKB_WORD_W-1:0] start_a,
    output wire                   start_a_par,
    output wire [ `LKB_LEN_W-1:0] pass_words,
    output wire [ `LKB_LEN_W-1:0] emit_words,
    output wire                   emit_drop,
    output wire [ `LKB_RES_W-1:0] res_b,
    output wire [ `LKB_RES_W-1:0] res_nt,

    // Operand words into slot 0 and the fix bus, registered by the array
    output wire                   feed_load,
    output wire [`LKB_WORD_W-1:0] feed_b,
    output wire                   feed_b_par,
    output wire [`LKB_WORD_W-1:0] feed_nt,
    output wire                   feed_nt_par,
    output wire                   fix_on,
    output wire [`LKB_WORD_W-1:0] fix_word,
    output wire                   fix_par,

    // Ring head and ring buffer
    output wire head_act,
    output wire head_first,
    output wire head_zero,
    output wire act_ahead,
    output wire first_ahead,
    output wire zero_ahead,
    output wire ring_push,

    // Result words of this operation
    input  wire emit_mine,
    output wire emit_first,
    output wire emit_last,
    input  wire quiet,

    // State
    output wire                   waiting,
    output wire                   running,
    output wire                   idle,
    output wire                   placed,
    output wire                   emits_early,
    output wire                   results_out,
    output wire [            8:0] free_in,
    output wire [`LKB_SLOT_W-1:0] dst_slot,
    output wire                   feed_err,
    output wire                   ctl_err,
    output wire                   state_err
);

  localparam WW = `LKB_WORD_W;
  localparam DW = `LKB_DWORD_W;
  localparam LW = `LKB_LEN_W;
  localparam RW = `LKB_RES_W;
  localparam CW = 16;
  localparam SLOT_W = (NUM_PE > 1) ? $clog2(NUM_PE) : 1;
  localparam integer LAST_SLOT_I = NUM_PE - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_I[SLOT_W-1:0];
  localparam FIRST_START = 16'd6;
  localparam FIFO_ROWS = 4;
  localparam ROWQ_W = DW + 2;
  localparam integer TWO_P_I = 2 * NUM_PE;
  localparam [LW-1:0] TWO_P = TWO_P_I[LW-1:0];
  localparam [CW-1:0] RING_LAG = TWO_P_I[CW-1:0];

  // Cycles after its start that a pass keeps its PE: the words, then the residue check of a
  // normal pass or the quotient and delay steps of the fix pass
  localparam [8:0] PASS_TAIL = 9'd3;
  localparam [8:0] FIX_TAIL = 9'd8;

  localparam [`LKB_ADDR_W-1:0] MD_OFF_NT = `LKB_MD_OFF_NT;
  localparam [`LKB_ADDR_W-1:0] MD_OFF_NP = `LKB_MD_OFF_NP;
  localparam [`LKB_ROW_W-1:0] ROW_OFF_NT = MD_OFF_NT[`LKB_ADDR_W-1:1];
  localparam [`LKB_ROW_W-1:0] ROW_OFF_NP = MD_OFF_NP[`LKB_ADDR_W-1:1];

  localparam [1:0] MODE_MM = 2'd0;
  localparam [1:0] MODE_PROD = 2'd1;
  localparam [1:0] MODE_FIX = 2'd2;

  // Operation states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;

  localparam [0:0] MY_CHAIN = CHAIN;

  // Operation registers
  reg  [            1:0] state_reg;
  reg                    prod_reg;
  reg  [ `LKB_CTX_W-1:0] ctx_reg;
  reg  [         LW-1:0] len_a_reg;
  reg  [         LW-1:0] len_b_reg;
  reg  [         LW-1:0] len_n_reg;
  reg  [         LW-1:0] words_reg;
  reg  [         LW-1:0] iters_reg;
  reg  [         LW-1:0] passes_reg;
  reg  [         LW-1:0] res_words_reg;
  reg  [         LW-1:0] period_reg;
  reg                    len_err_reg;
  reg  [`LKB_OPND_W-1:0] src_a_reg;
  reg  [`LKB_OPND_W-1:0] src_b_reg;
  reg  [`LKB_SLOT_W-1:0] dst_slot_reg;
  reg  [         RW-1:0] res_b_reg;
  reg  [         RW-1:0] res_nt_reg;
  reg  [            1:0] accept_age_reg;
  reg  [         CW-1:0] cyc_reg;

  wire                   run = (state_reg == ST_RUN);
  wire                   go = (accept || (state_reg == ST_WAIT)) && go_ok && !flush;

  // Everything that carries the operation is cleared while it does not run, so nothing of a
  // flushed operation leaves on the streams afterwards
  wire                   halt = !run || flush;

  // Issue decode
  wire [ `LKB_OPC_W-1:0] issue_opc = op_desc[`LKB_OP_CODE];
  wire [         LW-1:0] issue_len_a = op_desc[`LKB_OP_LEN_A];
  wire [         LW-1:0] issue_len_b = op_desc[`LKB_OP_LEN_B];
  wire [         LW-1:0] issue_len_n = op_desc[`LKB_OP_LEN_N];
  wire                   issue_prod = (issue_opc != `LKB_OP_MM);
  // The array never writes memory, so only the slot of D is kept for alarms, and the chain is
  // this schedule's own
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`LKB_OPND_W-1:0] issue_dst = op_desc[`LKB_OP_DST];
  wire [         LW-1:0] issue_len_d = op_desc[`LKB_OP_LEN_D];
  wire                   issue_chain = op_desc[`LKB_OP_CHAIN];
  /* verilator lint_on UNUSEDSIGNAL */

  // Lengths outside the contract would wrap the 8-bit counts, so such an operation, or one that
  // finds no active PE, runs no pass and raises ARR_CTL until it is flushed
  localparam [LW:0] LEN_A_MAX = MAX_WORDS + 2;
  localparam [LW:0] LEN_B_MAX = MAX_WORDS + 1;
  localparam [LW:0] LEN_N_MAX = MAX_WORDS;
  wire issue_len_a_bad = (issue_len_a == 8'd0) || ({1'b0, issue_len_a} > LEN_A_MAX);
  wire issue_len_b_bad = (issue_len_b == 8'd0) || ({1'b0, issue_len_b} > LEN_B_MAX);
  wire issue_len_n_bad = !issue_prod && ((issue_len_n == 8'd0) || ({1'b0, issue_len_n} > LEN_N_MAX));
  wire issue_bad = issue_len_a_bad || issue_len_b_bad || issue_len_n_bad || (active_count == 6'd0);

  wire [LW-1:0] issue_words = issue_prod ? issue_len_b + 8'd2 : issue_len_n + 8'd3;
  wire [LW-1:0] issue_period = (TWO_P > issue_words) ? TWO_P : issue_words;

  // Pass schedule by physical slot
  reg [CW-1:0] next_start_reg;
  reg [CW-1:0] round_start_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [LW-1:0] iter_reg;
  reg [LW-1:0] iter_inv_reg;
  reg round0_reg;

  // Slot events are decoded a cycle ahead into registers, so a PE takes its pass start straight
  // from a flop. Two events are at least two cycles apart and the slot, iteration and mask hold
  // in between, so the registered decode sees the same state the event itself will see.
  wire done;
  wire event_ahead = run && !flush && !done && (cyc_reg + 16'd1 == next_start_reg) &&
      (iter_reg < passes_reg);
  wire [NUM_PE-1:0] slot_bit = {{(NUM_PE - 1) {1'b0}}, 1'b1} << slot_reg;
  wire slot_active = |(active & slot_bit);
  wire fire_ahead = event_ahead && slot_active;
  wire fire_fix_ahead = fire_ahead && !prod_reg && (iter_reg == iters_reg);
  wire a_use_ahead = fire_ahead && (iter_reg < len_a_reg);

  reg slot_event_reg;
  reg fire_reg;
  reg fire_fix_reg;
  reg [NUM_PE-1:0] fire_slot_reg;
  reg [1:0] start_mode_reg;
  reg emit_drop_reg;
  reg [LW-1:0] emit_words_reg;
  reg a_use_reg;
  reg a_empty_reg;
  reg [WW-1:0] start_a_reg;
  reg start_a_par_reg;

  wire slot_event = slot_event_reg;
  wire round_event = slot_event && (slot_reg == {SLOT_W{1'b0}});
  wire fire_now = fire_reg;
  wire fire_fix = fire_fix_reg;
  wire round_feed = round_event && (iter_reg < iters_reg);
  wire round_more = round_event && ({1'b0, iter_reg} + {3'd0, active_count} < {1'b0, passes_reg});

  // A words
  reg [ROWQ_W-1:0] a_q_reg[0:FIFO_ROWS-1];
  reg [1:0] a_wr_reg;
  reg [1:0] a_rd_reg;
  reg [2:0] a_count_reg;
  reg [LW-1:0] a_rows_sent_reg;
  reg a_half_reg;
  reg [`LKB_RD_LAT-1:0] lat_a_reg;
  reg [`LKB_RD_LAT-1:0] lat_b_reg;
  reg [`LKB_RD_LAT-1:0] lat_nt_reg;
  reg [`LKB_RD_LAT-1:0] lat_n_reg;
  wire [2:0] a_inflight = {2'd0, lat_a_reg[0]} + {2'd0, lat_a_reg[1]} + {2'd0, lat_a_reg[2]};
  wire [LW-1:0] a_rows = (len_a_reg + 8'd1) >> 1;
  wire a_phase = (phase != MY_CHAIN);
  wire bn_phase = (phase == MY_CHAIN);
  wire a_want = run && a_phase && (a_rows_sent_reg < a_rows) &&
      ({1'b0, a_count_reg} + {1'b0, a_inflight} < FIFO_ROWS);
  wire a_ret = rd_valid[`LKB_RD_ARR_A] && lat_a_reg[0] && run;
  wire [ROWQ_W-1:0] a_head = a_q_reg[a_rd_reg];
  wire [WW-1:0] a_head_word = a_half_reg ? a_head[DW-1:WW] : a_head[WW-1:0];
  wire a_head_par = a_half_reg ? a_head[DW+1] : a_head[DW];
  wire a_use = a_use_reg;
  wire a_pop = a_use && (a_half_reg || (iter_reg == len_a_reg - 8'd1));

  // The A word is taken from the queue head in the cycle before the pass starts
  wire a_empty_err = a_empty_reg;
  wire a_par_err = a_use && ((^start_a_reg) ^ start_a_par_reg);

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      a_wr_reg        <= 2'd0;
      a_rd_reg        <= 2'd0;
      a_count_reg     <= 3'd0;
      a_half_reg      <= 1'b0;
      a_rows_sent_reg <= 8'd0;
    end else begin
      if (a_want) a_rows_sent_reg <= a_rows_sent_reg + 8'd1;
      if (a_ret) a_wr_reg <= a_wr_reg + 2'd1;
      if (a_pop) a_rd_reg <= a_rd_reg + 2'd1;
      a_count_reg <= a_count_reg + {2'd0, a_ret} - {2'd0, a_pop};
      if (a_use) a_half_reg <= !a_half_reg;
    end
    if (a_ret) begin
      a_q_reg[a_wr_reg] <= {
        ^rd_data[`LKB_RD_ARR_A*DW+WW+:WW],
        ^rd_data[`LKB_RD_ARR_A*DW+:WW],
        rd_data[`LKB_RD_ARR_A*DW+:DW]
      };
    end
  end

  // B and N tilde, re-read for every round that has iterations
  reg [ROWQ_W-1:0] b_q_reg[0:FIFO_ROWS-1];
  reg [ROWQ_W-1:0] n_q_reg[0:FIFO_ROWS-1];
  reg [1:0] fq_wr_reg;
  reg [1:0] fq_rd_reg;
  reg [1:0] nq_wr_reg;
  reg [1:0] nq_rd_reg;
  reg [2:0] fq_count_reg;
  reg [2:0] nq_count_reg;
  reg [CW-1:0] feed_round_reg;
  reg [LW-1:0] feed_base_reg;
  reg feed_rd_on_reg;
  reg [LW-1:0] feed_row_reg;
  wire [LW-1:0] b_rows = (len_b_reg + 8'd1) >> 1;
  wire [LW-1:0] nt_len = prod_reg ? 8'd0 : len_n_reg;
  wire [LW-1:0] nt_rows = (nt_len + 8'd1) >> 1;
  wire [LW-1:0] feed_rows = (b_rows > nt_rows) ? b_rows : nt_rows;
  wire feed_round_due = run && (feed_base_reg < iters_reg) &&
      ((cyc_reg + 16'd5 == feed_round_reg) || (cyc_reg + 16'd4 == feed_round_reg)) && bn_phase &&
      !feed_rd_on_reg;
  wire feed_rd = (feed_round_due || feed_rd_on_reg) && bn_phase;
  wire [LW-1:0] feed_row = feed_round_due ? 8'd0 : feed_row_reg;
  wire b_want = feed_rd && (feed_row < b_rows);
  wire nt_want = feed_rd && (feed_row < nt_rows);
  wire b_ret = rd_valid[`LKB_RD_ARR_B] && lat_b_reg[0] && run;
  wire nt_ret = rd_valid[`LKB_RD_ARR_NT] && lat_nt_reg[0] && run;

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      feed_rd_on_reg <= 1'b0;
      feed_row_reg   <= 8'd0;
      feed_round_reg <= FIRST_START;
      feed_base_reg  <= 8'd0;
    end else begin
      if (feed_rd) begin
        feed_row_reg   <= feed_row + 8'd1;
        feed_rd_on_reg <= (feed_row + 8'd1 < feed_rows);
      end
      if (feed_round_due) begin
        feed_round_reg <= feed_round_reg + {8'd0, period_reg};
        feed_base_reg  <= feed_base_reg + {2'd0, active_count};
      end
    end
    if (b_ret) begin
      b_q_reg[fq_wr_reg] <= {
        ^rd_data[`LKB_RD_ARR_B*DW+WW+:WW],
        ^rd_data[`LKB_RD_ARR_B*DW+:WW],
        rd_data[`LKB_RD_ARR_B*DW+:DW]
      };
    end
    if (nt_ret) begin
      n_q_reg[nq_wr_reg] <= {
        ^rd_data[`LKB_RD_ARR_NT*DW+WW+:WW],
        ^rd_data[`LKB_RD_ARR_NT*DW+:WW],
        rd_data[`LKB_RD_ARR_NT*DW+:DW]
      };
    end
  end

  // Operand words of a round, word j presented one cycle after the round start plus j
  reg feed_on_reg;
  reg [LW-1:0] feed_j_reg;
  wire feed_go = round_feed || feed_on_reg;
  wire [LW-1:0] feed_j = round_feed ? 8'd0 : feed_j_reg;
  wire [ROWQ_W-1:0] b_head = b_q_reg[fq_rd_reg];
  wire [ROWQ_W-1:0] n_head = n_q_reg[nq_rd_reg];
  wire b_take = feed_go && (feed_j < len_b_reg);
  wire nt_take = feed_go && (feed_j < nt_len);
  wire b_pop = b_take && (feed_j[0] || (feed_j == len_b_reg - 8'd1));
  wire nt_pop = nt_take && (feed_j[0] || (feed_j == nt_len - 8'd1));
  wire feed_empty_err = (b_take && (fq_count_reg == 3'd0)) || (nt_take && (nq_count_reg == 3'd0));

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      fq_wr_reg    <= 2'd0;
      fq_rd_reg    <= 2'd0;
      nq_wr_reg    <= 2'd0;
      nq_rd_reg    <= 2'd0;
      fq_count_reg <= 3'd0;
      nq_count_reg <= 3'd0;
      feed_on_reg  <= 1'b0;
      feed_j_reg   <= 8'd0;
    end else begin
      if (b_ret) fq_wr_reg <= fq_wr_reg + 2'd1;
      if (b_pop) fq_rd_reg <= fq_rd_reg + 2'd1;
      if (nt_ret) nq_wr_reg <= nq_wr_reg + 2'd1;
      if (nt_pop) nq_rd_reg <= nq_rd_reg + 2'd1;
      fq_count_reg <= fq_count_reg + {2'd0, b_ret} - {2'd0, b_pop};
      nq_count_reg <= nq_count_reg + {2'd0, nt_ret} - {2'd0, nt_pop};
      feed_on_reg  <= feed_go && (feed_j + 8'd1 < words_reg);
      feed_j_reg   <= feed_j + 8'd1;
    end
  end

  assign feed_load = feed_go;
  assign feed_b = b_take ? (feed_j[0] ? b_head[DW-1:WW] : b_head[WW-1:0]) : {WW{1'b0}};
  assign feed_b_par = b_take && (feed_j[0] ? b_head[DW+1] : b_head[DW]);
  assign feed_nt = nt_take ? (feed_j[0] ? n_head[DW-1:WW] : n_head[WW-1:0]) : {WW{1'b0}};
  assign feed_nt_par = nt_take && (feed_j[0] ? n_head[DW+1] : n_head[DW]);

  // Fix bus: N' once per operation, then the N stream when the fix pass starts
  reg np_sent_reg;
  reg [DW-1:0] np_reg;
  reg [1:0] np_par_reg;
  reg np_got_reg;
  reg fix_rd_on_reg;
  reg [LW-1:0] fix_row_reg;
  reg [ROWQ_W-1:0] f_q_reg[0:FIFO_ROWS-1];
  reg [1:0] xq_wr_reg;
  reg [1:0] xq_rd_reg;
  reg [2:0] xq_count_reg;
  reg fix_on_reg;
  reg [LW-1:0] fix_f_reg;
  wire [LW-1:0] n_rows = (len_n_reg + 8'd1) >> 1;
  wire np_want = run && !prod_reg && !np_sent_reg && a_phase;

  // The first N row goes out in the fix start cycle when the phase allows, to meet word 0
  wire fix_go = fire_fix || fix_rd_on_reg;
  wire fix_want = fix_go && a_phase && !np_want && (fix_row_reg < n_rows);
  wire n_ret = rd_valid[`LKB_RD_ARR_N] && lat_n_reg[0] && run;
  wire n_ret_np = n_ret && !np_got_reg;
  wire n_ret_stream = n_ret && np_got_reg;

  // Fix bus words: f = 0, 1 carry N', f >= 5 carry N
  wire [LW-1:0] fix_f_now = fire_fix ? 8'd0 : fix_f_reg;
  wire [LW-1:0] fix_n_j = fix_f_now - 8'd5;
  wire fix_n_take = (fire_fix || fix_on_reg) && (fix_f_now >= 8'd5) && (fix_n_j < len_n_reg);
  wire fix_n_pop = fix_n_take && (fix_n_j[0] || (fix_n_j == len_n_reg - 8'd1));
  wire [ROWQ_W-1:0] fix_head = f_q_reg[xq_rd_reg];
  wire fix_empty_err = fix_n_take && (xq_count_reg == 3'd0);
  reg [WW-1:0] fix_word_next;
  reg fix_par_next;
  always @(*) begin
    fix_word_next = {WW{1'b0}};
    fix_par_next  = 1'b0;
    if ((fire_fix || fix_on_reg) && fix_f_now == 8'd0) begin
      fix_word_next = np_reg[WW-1:0];
      fix_par_next  = np_par_reg[0];
    end else if (fix_on_reg && fix_f_now == 8'd1) begin
      fix_word_next = np_reg[DW-1:WW];
      fix_par_next  = np_par_reg[1];
    end else if (fix_n_take) begin
      fix_word_next = fix_n_j[0] ? fix_head[DW-1:WW] : fix_head[WW-1:0];
      fix_par_next  = fix_n_j[0] ? fix_head[DW+1] : fix_head[DW];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      np_sent_reg   <= 1'b0;
      np_got_reg    <= 1'b0;
      fix_rd_on_reg <= 1'b0;
      fix_row_reg   <= 8'd0;
      xq_wr_reg     <= 2'd0;
      xq_rd_reg     <= 2'd0;
      xq_count_reg  <= 3'd0;
      fix_on_reg    <= 1'b0;
      fix_f_reg     <= 8'd0;
    end else begin
      if (np_want) np_sent_reg <= 1'b1;
      if (n_ret_np) np_got_reg <= 1'b1;
      fix_rd_on_reg <= fix_go && !(fix_want && (fix_row_reg + 8'd1 >= n_rows));
      if (fix_want) fix_row_reg <= fix_row_reg + 8'd1;
      if (n_ret_stream) xq_wr_reg <= xq_wr_reg + 2'd1;
      if (fix_n_pop) xq_rd_reg <= xq_rd_reg + 2'd1;
      xq_count_reg <= xq_count_reg + {2'd0, n_ret_stream} - {2'd0, fix_n_pop};
      fix_on_reg   <= (fire_fix || fix_on_reg) && (fix_f_now < len_n_reg + 8'd6);
      fix_f_reg    <= fix_f_now + 8'd1;
    end
    if (n_ret_np) begin
      np_reg     <= rd_data[`LKB_RD_ARR_N*DW+:DW];
      np_par_reg <= {^rd_data[`LKB_RD_ARR_N*DW+WW+:WW], ^rd_data[`LKB_RD_ARR_N*DW+:WW]};
    end
    if (n_ret_stream) begin
      f_q_reg[xq_wr_reg] <= {
        ^rd_data[`LKB_RD_ARR_N*DW+WW+:WW],
        ^rd_data[`LKB_RD_ARR_N*DW+:WW],
        rd_data[`LKB_RD_ARR_N*DW+:DW]
      };
    end
  end

  assign fix_on   = fire_fix || fix_on_reg;
  assign fix_word = fix_word_next;
  assign fix_par  = fix_par_next;

  // Ring head and the ring buffer window
  //
  // Word j of a round leaves slot NUM_PE-1 exactly 2*NUM_PE + j cycles after the round start, so
  // the buffer takes words in that window of every round that a later round reads.
  reg head_on_reg;
  reg [LW-1:0] head_j_reg;
  reg push_armed_reg;
  reg [CW-1:0] push_at_reg;
  reg [LW-1:0] push_left_reg;
  wire head_go = round_event || head_on_reg;
  wire [LW-1:0] head_j = round_event ? 8'd0 : head_j_reg;
  wire head_is_zero = round_event ? (iter_reg == 8'd0) : round0_reg;
  wire push_start = push_armed_reg && (cyc_reg == push_at_reg);

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      head_on_reg    <= 1'b0;
      head_j_reg     <= 8'd0;
      round0_reg     <= 1'b0;
      push_armed_reg <= 1'b0;
      push_at_reg    <= {CW{1'b0}};
      push_left_reg  <= 8'd0;
    end else begin
      head_on_reg <= head_go && (head_j + 8'd1 < words_reg);
      head_j_reg  <= head_j + 8'd1;
      if (round_event) round0_reg <= (iter_reg == 8'd0);
      if (round_more) begin
        push_armed_reg <= 1'b1;
        push_at_reg    <= cyc_reg + RING_LAG;
      end else if (push_start) begin
        push_armed_reg <= 1'b0;
      end
      if (push_start) push_left_reg <= words_reg - 8'd1;
      else if (push_left_reg != 8'd0) push_left_reg <= push_left_reg - 8'd1;
    end
  end

  assign head_act   = head_go;
  assign head_first = head_go && (head_j == 8'd0);
  assign head_zero  = head_is_zero;
  assign ring_push  = push_start || (push_left_reg != 8'd0);

  // Head outputs of the next cycle, which the array registers for slot 0
  wire round_ahead = event_ahead && (slot_reg == {SLOT_W{1'b0}});
  wire head_on_next = !halt && head_go && (head_j + 8'd1 < words_reg);
  wire [LW-1:0] head_j_next = head_j + 8'd1;
  wire round0_next = !halt && (round_event ? (iter_reg == 8'd0) : round0_reg);
  assign act_ahead   = round_ahead || head_on_next;
  assign first_ahead = round_ahead || (head_on_next && (head_j_next == 8'd0));
  assign zero_ahead  = round_ahead ? (iter_reg == 8'd0) : round0_next;

  // Slot 0 is free for the other chain once every pass placed so far has left its PE. A pass
  // started now on slot k with tail t frees slot k after words + t cycles, which is slot 0 time
  // words + t - 2k for a schedule that starts at slot 0 with the same slot offsets.
  reg [8:0] free_in_reg;
  wire [8:0] occupancy = {1'b0, words_reg} + (fire_fix ? FIX_TAIL : PASS_TAIL);
  wire [9:0] slot_twice = {{(9 - SLOT_W) {1'b0}}, slot_reg, 1'b0} + 10'd1;
  wire [9:0] fire_free = {1'b0, occupancy} - slot_twice;
  wire [8:0] free_count = (free_in_reg != 9'd0) ? free_in_reg - 9'd1 : 9'd0;
  wire fire_later = fire_now && !fire_free[9] && (fire_free[8:0] > free_count);

  always @(posedge clk) begin
    if (!rst_n || (state_reg == ST_IDLE)) free_in_reg <= 9'd0;
    else free_in_reg <= fire_later ? fire_free[8:0] : free_count;
  end

  // Pass start bundle, registered a cycle ahead
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_event_reg  <= 1'b0;
      fire_reg        <= 1'b0;
      fire_fix_reg    <= 1'b0;
      fire_slot_reg   <= {NUM_PE{1'b0}};
      start_mode_reg  <= MODE_MM;
      emit_drop_reg   <= 1'b0;
      emit_words_reg  <= 8'd0;
      a_use_reg       <= 1'b0;
      a_empty_reg     <= 1'b0;
      start_a_reg     <= {WW{1'b0}};
      start_a_par_reg <= 1'b0;
    end else begin
      slot_event_reg  <= event_ahead;
      fire_reg        <= fire_ahead;
      fire_fix_reg    <= fire_fix_ahead;
      fire_slot_reg   <= fire_ahead ? slot_bit : {NUM_PE{1'b0}};
      start_mode_reg  <= fire_fix_ahead ? MODE_FIX : (prod_reg ? MODE_PROD : MODE_MM);
      emit_drop_reg   <= prod_reg && (iter_reg >= 8'd2);
      emit_words_reg  <= (prod_reg && (iter_reg == iters_reg - 8'd1)) ? len_b_reg : 8'd0;
      a_use_reg       <= a_use_ahead;
      a_empty_reg     <= a_use_ahead && (a_count_reg == 3'd0);
      start_a_reg     <= a_use_ahead ? a_head_word : {WW{1'b0}};
      start_a_par_reg <= a_use_ahead && a_head_par;
    end
  end

  // Schedule state; the iteration count is kept a second time in complement
  always @(posedge clk) begin
    if (!rst_n || halt) begin
      next_start_reg  <= FIRST_START;
      round_start_reg <= FIRST_START;
      slot_reg        <= {SLOT_W{1'b0}};
      iter_reg        <= 8'd0;
      iter_inv_reg    <= 8'hFF;
    end else if (slot_event) begin
      if (fire_now) begin
        iter_reg     <= iter_reg + 8'd1;
        iter_inv_reg <= iter_inv_reg - 8'd1;
      end
      if (slot_reg == LAST_SLOT) begin
        slot_reg        <= {SLOT_W{1'b0}};
        next_start_reg  <= round_start_reg + {8'd0, period_reg};
        round_start_reg <= round_start_reg + {8'd0, period_reg};
      end else begin
        slot_reg       <= slot_reg + 1'b1;
        next_start_reg <= next_start_reg + 16'd2;
      end
    end
  end

  // Result words; the count is kept a second time in complement
  reg [LW-1:0] res_count_reg;
  reg [LW-1:0] res_count_inv_reg;
  reg res_done_reg;
  wire emit_end = emit_mine && (res_count_reg == res_words_reg - 8'd1);

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      res_count_reg     <= 8'd0;
      res_count_inv_reg <= 8'hFF;
      res_done_reg      <= 1'b0;
    end else begin
      if (emit_mine) begin
        res_count_reg     <= res_count_reg + 8'd1;
        res_count_inv_reg <= res_count_inv_reg - 8'd1;
      end
      if (emit_end) res_done_reg <= 1'b1;
    end
  end

  assign emit_first = emit_mine && (res_count_reg == 8'd0);
  assign emit_last  = emit_end;

  // Control checks
  wire dup_err = run && ((iter_reg != ~iter_inv_reg) || (res_count_reg != ~res_count_inv_reg));
  wire end_count_err = emit_end && ((iter_reg != passes_reg) || (~iter_inv_reg != passes_reg));
  wire late_emit_err = emit_mine && res_done_reg;
  assign ctl_err = dup_err || end_count_err || late_emit_err || a_empty_err || feed_empty_err ||
      fix_empty_err || (run && len_err_reg) || state_err;
  assign feed_err = a_par_err;

  // Operation state
  assign done = run && res_done_reg && quiet && !fix_on_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: if (accept) state_reg <= go ? ST_RUN : ST_WAIT;
        ST_WAIT: if (go) state_reg <= ST_RUN;
        ST_RUN:  if (done) state_reg <= ST_IDLE;
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // The state is kept a second time in complement, stepped from its own value. A flip of either
  // copy, also between legal codes, leaves the two apart until the next flush, so the alarm holds
  // even after the operation has been dropped.
  reg [1:0] state_inv_reg;
  wire [1:0] state_copy = ~state_inv_reg;
  wire copy_done = (state_copy == ST_RUN) && res_done_reg && quiet && !fix_on_reg;
  wire copy_go = (accept || (state_copy == ST_WAIT)) && go_ok && !flush;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_inv_reg <= ~ST_IDLE;
    end else begin
      case (state_copy)
        ST_IDLE: if (accept) state_inv_reg <= copy_go ? ~ST_RUN : ~ST_WAIT;
        ST_WAIT: if (copy_go) state_inv_reg <= ~ST_RUN;
        ST_RUN:  if (copy_done) state_inv_reg <= ~ST_IDLE;
        default: state_inv_reg <= ~ST_IDLE;
      endcase
    end
  end

  assign state_err = (state_reg == 2'd3) || (state_copy == 2'd3) || (state_reg != state_copy);

  always @(posedge clk) begin
    if (!rst_n) begin
      cyc_reg        <= {CW{1'b0}};
      accept_age_reg <= 2'd0;
    end else begin
      cyc_reg        <= run ? cyc_reg + 16'd1 : {CW{1'b0}};
      accept_age_reg <= {accept_age_reg[0], accept};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_reg      <= 1'b0;
      ctx_reg       <= `LKB_CTX_N;
      len_a_reg     <= 8'd0;
      len_b_reg     <= 8'd0;
      len_n_reg     <= 8'd0;
      words_reg     <= 8'd0;
      iters_reg     <= 8'd0;
      passes_reg    <= 8'd0;
      res_words_reg <= 8'd0;
      period_reg    <= 8'd0;
      len_err_reg   <= 1'b0;
      dst_slot_reg  <= {`LKB_SLOT_W{1'b0}};
    end else if (accept) begin
      prod_reg      <= issue_prod;
      ctx_reg       <= op_desc[`LKB_OP_CTX];
      len_a_reg     <= issue_bad ? 8'd0 : issue_len_a;
      len_b_reg     <= issue_len_b;
      len_n_reg     <= issue_len_n;
      words_reg     <= issue_words;
      iters_reg     <= issue_bad ? 8'd0 : issue_len_a + 8'd2;
      passes_reg    <= issue_bad ? 8'd0 : (issue_prod ? issue_len_a + 8'd2 : issue_len_a + 8'd3);
      res_words_reg <= issue_prod ? issue_len_a + issue_len_b : issue_len_n + 8'd1;
      period_reg    <= issue_period;
      len_err_reg   <= issue_bad;
      dst_slot_reg  <= issue_dst[`LKB_OPND_SLOT];
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      src_a_reg <= op_desc[`LKB_OP_SRC_A];
      src_b_reg <= op_desc[`LKB_OP_SRC_B];
    end
    // Context residues are valid two cycles after the issue
    if (accept_age_reg[1]) begin
      res_b_reg  <= ctx_res_b;
      res_nt_reg <= ctx_res_nt;
    end
  end

  // Read requests and their return slots
  wire n_want = fix_want || np_want;
  always @(posedge clk) begin
    if (!rst_n) begin
      lat_a_reg  <= {`LKB_RD_LAT{1'b0}};
      lat_b_reg  <= {`LKB_RD_LAT{1'b0}};
      lat_nt_reg <= {`LKB_RD_LAT{1'b0}};
      lat_n_reg  <= {`LKB_RD_LAT{1'b0}};
    end else begin
      lat_a_reg  <= {a_want, lat_a_reg[`LKB_RD_LAT-1:1]};
      lat_b_reg  <= {b_want, lat_b_reg[`LKB_RD_LAT-1:1]};
      lat_nt_reg <= {nt_want, lat_nt_reg[`LKB_RD_LAT-1:1]};
      lat_n_reg  <= {n_want, lat_n_reg[`LKB_RD_LAT-1:1]};
    end
  end
  wire lat_clear = (lat_a_reg == {`LKB_RD_LAT{1'b0}}) && (lat_b_reg == {`LKB_RD_LAT{1'b0}}) &&
      (lat_nt_reg == {`LKB_RD_LAT{1'b0}}) && (lat_n_reg == {`LKB_RD_LAT{1'b0}});

  wire [`LKB_CTX_W+1:0] ctx3 = {2'b00, ctx_reg} + {1'b0, ctx_reg, 1'b0};
  wire [`LKB_SLOT_W-1:0] slot_n = `LKB_SLOT_MOD + {2'b00, ctx3};
  wire [`LKB_SLOT_W-1:0] slot_nt = slot_n + 6'd1;
  wire [`LKB_SLOT_W-1:0] slot_np = slot_n + 6'd2;
  wire [`LKB_ROW_W-1:0] md_base_row = {ctx_reg, 9'd0};
  // Slots start on even words, so bit 0 of an operand address is not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`LKB_ADDR_W-1:0] addr_a = src_a_reg[`LKB_OPND_ADDR];
  wire [`LKB_ADDR_W-1:0] addr_b = src_b_reg[`LKB_OPND_ADDR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`LKB_ROW_W-1:0] row_a = addr_a[`LKB_ADDR_W-1:1];
  wire [`LKB_ROW_W-1:0] row_b = addr_b[`LKB_ADDR_W-1:1];

  wire [1:0] a_mask = (a_rows_sent_reg == a_rows - 8'd1) && len_a_reg[0] ? 2'b01 : 2'b11;
  wire [1:0] b_mask = (feed_row == b_rows - 8'd1) && len_b_reg[0] ? 2'b01 : 2'b11;
  wire [1:0] nt_mask = (feed_row == nt_rows - 8'd1) && nt_len[0] ? 2'b01 : 2'b11;
  wire [1:0] n_mask = (fix_row_reg == n_rows - 8'd1) && len_n_reg[0] ? 2'b01 : 2'b11;

  assign a_req = a_want;
  assign a_bank = src_a_reg[`LKB_OPND_BANK];
  assign a_row = row_a + {3'd0, a_rows_sent_reg};
  assign a_side = {
    MY_CHAIN,
    src_a_reg[`LKB_OPND_SLOT],
    a_rows_sent_reg == 8'd0,
    a_rows_sent_reg == a_rows - 8'd1,
    a_mask
  };
  assign b_req = b_want;
  assign b_bank = src_b_reg[`LKB_OPND_BANK];
  assign b_row = row_b + {3'd0, feed_row};
  assign b_side = {
    MY_CHAIN, src_b_reg[`LKB_OPND_SLOT], feed_row == 8'd0, feed_row == b_rows - 8'd1, b_mask
  };
  assign nt_req = nt_want;
  assign nt_row = md_base_row + ROW_OFF_NT + {3'd0, feed_row};
  assign nt_side = {MY_CHAIN, slot_nt, feed_row == 8'd0, feed_row == nt_rows - 8'd1, nt_mask};
  assign n_req = n_want;
  assign n_row = np_want ? md_base_row + ROW_OFF_NP : md_base_row + {3'd0, fix_row_reg};
  assign n_side = np_want ? {MY_CHAIN, slot_np, 1'b1, 1'b1, 2'b11} :
      {MY_CHAIN, slot_n, fix_row_reg == 8'd0, fix_row_reg == n_rows - 8'd1, n_mask};

  // Pass start bundle
  assign fire = fire_now;
  assign fire_slot = fire_slot_reg;
  assign start_mode = start_mode_reg;
  assign start_iter = iter_reg;
  assign start_a = start_a_reg;
  assign start_a_par = start_a_par_reg;
  assign pass_words = words_reg;
  assign emit_words = emit_words_reg;
  assign emit_drop = emit_drop_reg;
  assign res_b = res_b_reg;
  assign res_nt = res_nt_reg;

  // Every pass placed and every read issued by the end of this cycle. The other chain's first B
  // and N tilde reads come at least two cycles after it goes, so its reads never meet these.
  wire n_last_now = fix_want && (fix_row_reg + 8'd1 >= n_rows);
  wire reads_done = len_err_reg || ((a_rows_sent_reg >= a_rows) && (feed_base_reg >= iters_reg) &&
      !feed_rd_on_reg && (prod_reg || (np_sent_reg && ((fix_row_reg >= n_rows) || n_last_now))));

  assign waiting = (state_reg == ST_WAIT);
  assign running = run;
  assign idle = (state_reg == ST_IDLE) && lat_clear;
  assign placed = run && (iter_reg >= passes_reg) && reads_done;
  assign emits_early = prod_reg;
  assign results_out = res_done_reg;
  assign free_in = free_in_reg;
  assign dst_slot = dst_slot_reg;

endmodule
