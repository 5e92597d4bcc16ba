// Montgomery array: ring of PEs, operand feed, ring buffer, fix bus and result stream
//
// Iteration i of an MM, PROD or PRODNT runs as one pass on the i-th active PE in ring order, with
// passes two cycles apart and rounds max(2P, W) cycles apart. B and N tilde are re-read every round
// and enter at the first active PE, T returns from the last active PE through the ring buffer, and
// the pass after the last iteration is the fix pass fed with N' and N on the fix bus. This build
// accepts one operation at a time.

`include "lkb_defs.vh"

module lkb_mmarray #(
    parameter NUM_PE    = `LKB_NUM_PE,
    parameter MAX_WORDS = `LKB_MAX_WORDS
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      op_issue,
    input  wire [     `LKB_OP_W-1:0] op_desc,
    output wire                      ready,
    input  wire                      flush,
    output wire                      idle,
    input  wire [        NUM_PE-1:0] retired_mask,
    input  wire [  2*`LKB_RES_W-1:0] ctx_res_b,
    input  wire [  2*`LKB_RES_W-1:0] ctx_res_nt,
    output wire [               3:0] rd_req,
    output wire [ 4*`LKB_BANK_W-1:0] rd_bank,
    output wire [  4*`LKB_ROW_W-1:0] rd_row,
    output wire [ 4*`LKB_SIDE_W-1:0] rd_side,
    input  wire [               3:0] rd_valid,
    input  wire [4*`LKB_DWORD_W-1:0] rd_data,
    output wire                      res_valid,
    output wire [    `LKB_CSW_W-1:0] res_word,
    output wire                      res_chain,
    output wire                      res_first,
    output wire                      res_last,
    output wire                      q_valid,
    output wire [   `LKB_WORD_W-1:0] q_data,
    output wire                      q_chain,
    output wire                      qf_valid,
    output wire [   `LKB_WORD_W-1:0] qf_data,
    output wire                      qf_chain,
    output wire                      alarm_valid,
    output wire [  `LKB_ALARM_W-1:0] alarm
);

  localparam WW = `LKB_WORD_W;
  localparam DW = `LKB_DWORD_W;
  localparam LW = `LKB_LEN_W;
  localparam RW = `LKB_RES_W;
  localparam CW = 16;
  localparam FIRST_START = 16'd6;
  localparam FIFO_ROWS = 4;
  localparam integer ALL_ACTIVE_I = NUM_PE;
  localparam [5:0] ALL_ACTIVE = ALL_ACTIVE_I[5:0];
  localparam MIN_ACTIVE = (NUM_PE > 4) ? NUM_PE - 4 : 1;
  localparam RING_DEPTH = (MAX_WORDS + 3 > 2 * MIN_ACTIVE + 2) ? MAX_WORDS + 3 - 2 * MIN_ACTIVE : 2;
  localparam RING_AW = $clog2(RING_DEPTH);
  localparam integer RING_LAST_I = RING_DEPTH - 1;
  localparam [RING_AW-1:0] RING_LAST = RING_LAST_I[RING_AW-1:0];
  localparam LINK_W = WW + WW + 1 + 2;
  localparam ROWQ_W = DW + 2;
  localparam [`LKB_ADDR_W-1:0] MD_OFF_NT = `LKB_MD_OFF_NT;
  localparam [`LKB_ADDR_W-1:0] MD_OFF_NP = `LKB_MD_OFF_NP;
  localparam [`LKB_ROW_W-1:0] ROW_OFF_NT = MD_OFF_NT[`LKB_ADDR_W-1:1];
  localparam [`LKB_ROW_W-1:0] ROW_OFF_NP = MD_OFF_NP[`LKB_ADDR_W-1:1];

  localparam [1:0] MODE_MM = 2'd0;
  localparam [1:0] MODE_PROD = 2'd1;
  localparam [1:0] MODE_FIX = 2'd2;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;

  // Operation registers
  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg chain_reg;
  reg prod_reg;
  reg [`LKB_CTX_W-1:0] ctx_reg;
  reg [LW-1:0] len_a_reg;
  reg [LW-1:0] len_b_reg;
  reg [LW-1:0] len_n_reg;
  reg [`LKB_OPND_W-1:0] src_a_reg;
  reg [`LKB_OPND_W-1:0] src_b_reg;
  reg [`LKB_SLOT_W-1:0] dst_slot_reg;
  reg [LW-1:0] words_reg;
  reg [LW-1:0] iters_reg;
  reg [LW-1:0] passes_reg;
  reg len_err_reg;
  reg [LW-1:0] res_words_reg;
  reg [LW-1:0] period_reg;
  reg [RW-1:0] res_b_reg;
  reg [RW-1:0] res_nt_reg;
  reg [CW-1:0] cyc_reg;
  reg phase_reg;

  wire [`LKB_OPC_W-1:0] issue_opc = op_desc[`LKB_OP_CODE];
  wire issue_arr = (issue_opc == `LKB_OP_MM) || (issue_opc == `LKB_OP_PROD) ||
      (issue_opc == `LKB_OP_PRODNT);
  wire accept = op_issue && issue_arr && (state_reg == ST_IDLE);
  wire run = (state_reg == ST_RUN);

  // Everything that carries an operation is cleared in the flush cycle itself, so nothing from the
  // dropped operation leaves on the result, quotient or operand streams afterwards
  wire halt = !run || flush;

  // Active PEs
  //
  // The ring shape is registered from retired_mask while the array is idle, to keep the scans
  // below off the schedule paths. The mask changes only while the array is idle, and ready waits
  // one cycle after a change.
  reg [NUM_PE-1:0] mask_reg;
  reg [NUM_PE-1:0] first_pe_reg;
  reg [NUM_PE-1:0] last_pe_reg;
  reg [5:0] active_count_reg;
  wire [NUM_PE-1:0] active = ~mask_reg;
  wire [NUM_PE-1:0] first_pe = first_pe_reg;
  wire [5:0] active_count = active_count_reg;
  wire [NUM_PE-1:0] mask_active = ~retired_mask;
  wire [NUM_PE-1:0] mask_first = mask_active & (~mask_active + {{(NUM_PE - 1) {1'b0}}, 1'b1});
  reg [NUM_PE-1:0] mask_last;
  reg [5:0] mask_count;
  integer c;
  always @(*) begin
    mask_count = 6'd0;
    mask_last  = {NUM_PE{1'b0}};
    for (c = 0; c < NUM_PE; c = c + 1) begin
      mask_count = mask_count + {5'd0, mask_active[c]};
      if (mask_active[c]) mask_last = {{(NUM_PE - 1) {1'b0}}, 1'b1} << c;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg         <= {NUM_PE{1'b0}};
      first_pe_reg     <= {{(NUM_PE - 1) {1'b0}}, 1'b1};
      last_pe_reg      <= {1'b1, {(NUM_PE - 1) {1'b0}}};
      active_count_reg <= ALL_ACTIVE;
    end else if (state_reg == ST_IDLE) begin
      mask_reg         <= retired_mask;
      first_pe_reg     <= mask_first;
      last_pe_reg      <= mask_last;
      active_count_reg <= mask_count;
    end
  end
  wire mask_settled = (retired_mask == mask_reg);

  // Issue decode
  wire [LW-1:0] issue_len_a = op_desc[`LKB_OP_LEN_A];
  wire [LW-1:0] issue_len_b = op_desc[`LKB_OP_LEN_B];
  wire [LW-1:0] issue_len_n = op_desc[`LKB_OP_LEN_N];
  wire issue_prod = (issue_opc != `LKB_OP_MM);

  // The array never writes memory, so only the slot of D is kept for alarms
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`LKB_OPND_W-1:0] issue_dst = op_desc[`LKB_OP_DST];
  wire [LW-1:0] issue_len_d = op_desc[`LKB_OP_LEN_D];
  /* verilator lint_on UNUSEDSIGNAL */
  // Lengths outside the contract would wrap the 8-bit counts, so such an operation runs no pass and
  // raises ARR_CTL until it is flushed
  localparam [LW:0] LEN_A_MAX = MAX_WORDS + 2;
  localparam [LW:0] LEN_B_MAX = MAX_WORDS + 1;
  localparam [LW:0] LEN_N_MAX = MAX_WORDS;
  wire issue_len_a_bad = (issue_len_a == 8'd0) || ({1'b0, issue_len_a} > LEN_A_MAX);
  wire issue_len_b_bad = issue_prod && ((issue_len_b == 8'd0) || ({1'b0, issue_len_b} > LEN_B_MAX));
  wire issue_len_n_bad = !issue_prod && ((issue_len_n == 8'd0) || ({1'b0, issue_len_n} > LEN_N_MAX));
  wire issue_len_bad = issue_len_a_bad || issue_len_b_bad || issue_len_n_bad;

  wire [LW-1:0] issue_words = issue_prod ? issue_len_b + 8'd2 : issue_len_n + 8'd3;
  wire [LW-1:0] issue_two_p = {1'b0, active_count, 1'b0};
  wire [LW-1:0] issue_period = (issue_two_p > issue_words) ? issue_two_p : issue_words;

  // Pass schedule
  reg [CW-1:0] next_start_reg;
  reg [CW-1:0] round_start_reg;
  reg [NUM_PE-1:0] cur_pe_reg;
  reg [LW-1:0] iter_reg;
  reg [LW-1:0] iter_dup_reg;
  reg round0_reg;

  wire [NUM_PE-1:0] above_cur = active & ~((cur_pe_reg << 1) -{{(NUM_PE - 1) {1'b0}}, 1'b1});
  wire [NUM_PE-1:0] above_low = above_cur & (~above_cur + {{(NUM_PE - 1) {1'b0}}, 1'b1});
  wire wrap = ~|above_cur;
  wire [NUM_PE-1:0] next_pe = wrap ? first_pe : above_low;

  wire fire = run && (cyc_reg == next_start_reg) && (iter_reg < passes_reg);
  wire fire_first = fire && (cur_pe_reg == first_pe);
  wire fire_fix = fire && !prod_reg && (iter_reg == iters_reg);
  wire [1:0] fire_mode = fire_fix ? MODE_FIX : (prod_reg ? MODE_PROD : MODE_MM);
  wire fire_needs_feed = fire_first && (iter_reg < iters_reg);

  // A words
  reg [ROWQ_W-1:0] a_q_reg[0:FIFO_ROWS-1];
  reg [1:0] a_wr_reg;
  reg [1:0] a_rd_reg;
  reg [2:0] a_count_reg;
  reg [2:0] a_inflight;
  reg [LW-1:0] a_rows_sent_reg;
  reg a_half_reg;
  wire [LW-1:0] a_rows = (len_a_reg + 8'd1) >> 1;
  wire a_phase = (phase_reg != chain_reg);
  wire a_req = run && a_phase && (a_rows_sent_reg < a_rows) &&
      ({1'b0, a_count_reg} + {1'b0, a_inflight} < FIFO_ROWS);
  wire a_ret = rd_valid[`LKB_RD_ARR_A] && run;
  wire [ROWQ_W-1:0] a_head = a_q_reg[a_rd_reg];
  wire [WW-1:0] a_head_word = a_half_reg ? a_head[DW-1:WW] : a_head[WW-1:0];
  wire a_head_par = a_half_reg ? a_head[DW+1] : a_head[DW];
  wire a_use = fire && (iter_reg < len_a_reg);
  wire a_pop = a_use && (a_half_reg || (iter_reg == len_a_reg - 8'd1));
  wire a_empty_err = a_use && (a_count_reg == 3'd0);
  wire a_par_err = a_use && ((^a_head_word) ^ a_head_par);

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      a_wr_reg        <= 2'd0;
      a_rd_reg        <= 2'd0;
      a_count_reg     <= 3'd0;
      a_half_reg      <= 1'b0;
      a_rows_sent_reg <= 8'd0;
    end else begin
      if (a_req) a_rows_sent_reg <= a_rows_sent_reg + 8'd1;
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

  // Read-latency tracking per port
  reg [`LKB_RD_LAT-1:0] lat_a_reg;
  reg [`LKB_RD_LAT-1:0] lat_any_reg;
  always @(*) begin
    a_inflight = {2'd0, lat_a_reg[0]} + {2'd0, lat_a_reg[1]} + {2'd0, lat_a_reg[2]};
  end

  // Feed of B and N tilde, one stream each per round
  reg [ROWQ_W-1:0] b_q_reg[0:FIFO_ROWS-1];
  reg [ROWQ_W-1:0] n_q_reg[0:FIFO_ROWS-1];
  reg [1:0] fq_wr_reg;
  reg [1:0] fq_rd_reg;
  reg [1:0] nq_wr_reg;
  reg [1:0] nq_rd_reg;
  reg [CW-1:0] feed_round_reg;
  reg [LW-1:0] feed_base_reg;
  reg feed_rd_on_reg;
  reg [LW-1:0] feed_row_reg;
  wire [LW-1:0] b_rows = (len_b_reg + 8'd1) >> 1;
  wire [LW-1:0] nt_len = prod_reg ? 8'd0 : len_n_reg;
  wire [LW-1:0] nt_rows = (nt_len + 8'd1) >> 1;
  wire [LW-1:0] feed_rows = (b_rows > nt_rows) ? b_rows : nt_rows;
  wire bn_phase = (phase_reg == chain_reg);
  wire feed_round_due = run && (feed_base_reg < iters_reg) &&
      ((cyc_reg + 16'd5 == feed_round_reg) || (cyc_reg + 16'd4 == feed_round_reg)) && bn_phase &&
      !feed_rd_on_reg;
  wire feed_rd = (feed_round_due || feed_rd_on_reg) && bn_phase;
  wire [LW-1:0] feed_row = feed_round_due ? 8'd0 : feed_row_reg;
  wire b_req = feed_rd && (feed_row < b_rows);
  wire nt_req = feed_rd && (feed_row < nt_rows);
  wire b_ret = rd_valid[`LKB_RD_ARR_B] && run;
  wire nt_ret = rd_valid[`LKB_RD_ARR_NT] && run;

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      feed_rd_on_reg <= 1'b0;
      feed_row_reg   <= 8'd0;
    end else if (feed_rd) begin
      feed_row_reg   <= feed_row + 8'd1;
      feed_rd_on_reg <= (feed_row + 8'd1 < feed_rows);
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

  // Feed output register, word j of a round presented one cycle after the pass start plus j
  reg feed_on_reg;
  reg [LW-1:0] feed_j_reg;
  reg feed_valid_reg;
  reg [WW-1:0] feed_b_reg;
  reg feed_b_par_reg;
  reg [WW-1:0] feed_nt_reg;
  reg feed_nt_par_reg;
  wire feed_load = fire_needs_feed || feed_on_reg;
  wire [LW-1:0] feed_j = fire_needs_feed ? 8'd0 : feed_j_reg;
  wire [ROWQ_W-1:0] b_head = b_q_reg[fq_rd_reg];
  wire [ROWQ_W-1:0] n_head = n_q_reg[nq_rd_reg];
  wire b_take = feed_load && (feed_j < len_b_reg);
  wire nt_take = feed_load && (feed_j < nt_len);
  wire b_pop = b_take && (feed_j[0] || (feed_j == len_b_reg - 8'd1));
  wire nt_pop = nt_take && (feed_j[0] || (feed_j == nt_len - 8'd1));
  wire [WW-1:0] b_word = b_take ? (feed_j[0] ? b_head[DW-1:WW] : b_head[WW-1:0]) : {WW{1'b0}};
  wire b_word_par = b_take && (feed_j[0] ? b_head[DW+1] : b_head[DW]);
  wire [WW-1:0] nt_word = nt_take ? (feed_j[0] ? n_head[DW-1:WW] : n_head[WW-1:0]) : {WW{1'b0}};
  wire nt_word_par = nt_take && (feed_j[0] ? n_head[DW+1] : n_head[DW]);
  reg [2:0] fq_count_reg;
  reg [2:0] nq_count_reg;
  wire feed_empty_err = (b_take && (fq_count_reg == 3'd0)) || (nt_take && (nq_count_reg == 3'd0));

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      fq_wr_reg       <= 2'd0;
      fq_rd_reg       <= 2'd0;
      nq_wr_reg       <= 2'd0;
      nq_rd_reg       <= 2'd0;
      fq_count_reg    <= 3'd0;
      nq_count_reg    <= 3'd0;
      feed_on_reg     <= 1'b0;
      feed_j_reg      <= 8'd0;
      feed_valid_reg  <= 1'b0;
      feed_b_reg      <= {WW{1'b0}};
      feed_b_par_reg  <= 1'b0;
      feed_nt_reg     <= {WW{1'b0}};
      feed_nt_par_reg <= 1'b0;
    end else begin
      if (b_ret) fq_wr_reg <= fq_wr_reg + 2'd1;
      if (b_pop) fq_rd_reg <= fq_rd_reg + 2'd1;
      if (nt_ret) nq_wr_reg <= nq_wr_reg + 2'd1;
      if (nt_pop) nq_rd_reg <= nq_rd_reg + 2'd1;
      fq_count_reg    <= fq_count_reg + {2'd0, b_ret} - {2'd0, b_pop};
      nq_count_reg    <= nq_count_reg + {2'd0, nt_ret} - {2'd0, nt_pop};
      feed_on_reg     <= feed_load && (feed_j + 8'd1 < words_reg);
      feed_j_reg      <= feed_j + 8'd1;
      feed_valid_reg  <= feed_load;
      feed_b_reg      <= b_word;
      feed_b_par_reg  <= b_word_par;
      feed_nt_reg     <= nt_word;
      feed_nt_par_reg <= nt_word_par;
    end
  end

  wire feed_par_err = feed_valid_reg &&
      (((^feed_b_reg) ^ feed_b_par_reg) || ((^feed_nt_reg) ^ feed_nt_par_reg));

  // Round schedule of the feed reads
  always @(posedge clk) begin
    if (!rst_n || halt) begin
      feed_round_reg <= FIRST_START;
      feed_base_reg  <= 8'd0;
    end else if (feed_round_due) begin
      feed_round_reg <= feed_round_reg + {8'd0, period_reg};
      feed_base_reg  <= feed_base_reg + {2'd0, active_count};
    end
  end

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
  reg [WW-1:0] fix_word_reg;
  reg fix_par_reg;
  wire [LW-1:0] n_rows = (len_n_reg + 8'd1) >> 1;
  wire np_req = run && !prod_reg && !np_sent_reg && a_phase;

  // The first N row goes out in the fix start cycle when the phase allows, to meet word 0
  wire fix_go = fire_fix || fix_rd_on_reg;
  wire fix_req = fix_go && a_phase && !np_req && (fix_row_reg < n_rows);
  wire n_ret = rd_valid[`LKB_RD_ARR_N] && run;
  wire n_ret_np = n_ret && !np_got_reg;
  wire n_ret_stream = n_ret && np_got_reg;

  // Fix bus words: f = 1, 2 carry N', f >= 6 carry N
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
    end else begin
      if (np_req) np_sent_reg <= 1'b1;
      if (n_ret_np) np_got_reg <= 1'b1;
      fix_rd_on_reg <= fix_go && !(fix_req && (fix_row_reg + 8'd1 >= n_rows));
      if (fix_req) fix_row_reg <= fix_row_reg + 8'd1;
      if (n_ret_stream) xq_wr_reg <= xq_wr_reg + 2'd1;
      if (fix_n_pop) xq_rd_reg <= xq_rd_reg + 2'd1;
      xq_count_reg <= xq_count_reg + {2'd0, n_ret_stream} - {2'd0, fix_n_pop};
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

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      fix_on_reg   <= 1'b0;
      fix_f_reg    <= 8'd0;
      fix_word_reg <= {WW{1'b0}};
      fix_par_reg  <= 1'b0;
    end else begin
      fix_on_reg   <= (fire_fix || fix_on_reg) && (fix_f_now < len_n_reg + 8'd6);
      fix_f_reg    <= fix_f_now + 8'd1;
      fix_word_reg <= fix_word_next;
      fix_par_reg  <= fix_par_next;
    end
  end

  wire fix_par_err = run && ((^fix_word_reg) ^ fix_par_reg);

  // Ring buffer from the last active PE back to the first
  wire last_valid;
  wire [WW-1:0] last_sum;
  wire [WW:0] last_carry;
  wire last_sum_par;
  wire last_carry_par;
  reg [LINK_W-1:0] ring_mem[0:RING_DEPTH-1];
  reg [RING_AW-1:0] ring_wr_reg;
  reg [RING_AW-1:0] ring_rd_reg;
  reg [RING_AW:0] ring_count_reg;
  reg head_on_reg;
  reg [LW-1:0] head_j_reg;
  wire head_start = fire_first;
  wire head_act = head_start || head_on_reg;
  wire [LW-1:0] head_j = head_start ? 8'd0 : head_j_reg;
  wire head_zero = head_start ? (iter_reg == 8'd0) : round0_reg;
  wire ring_pop = head_act && !head_zero;
  wire ring_empty = (ring_count_reg == {(RING_AW + 1) {1'b0}});
  // Only words that a later round will read enter the buffer
  reg [CW-1:0] ring_credit_reg;
  wire ring_push = run && last_valid && (ring_credit_reg != {CW{1'b0}}) && !(ring_empty && ring_pop);
  wire ring_grant = fire && wrap && (iter_reg + 8'd1 < passes_reg);
  wire ring_take = run && last_valid && (ring_credit_reg != {CW{1'b0}});
  always @(posedge clk) begin
    if (!rst_n || halt) ring_credit_reg <= {CW{1'b0}};
    else
      ring_credit_reg <= ring_credit_reg + (ring_grant ? {8'd0, words_reg} : {CW{1'b0}}) -
        {{(CW - 1) {1'b0}}, ring_take};
  end
  wire ring_pop_mem = ring_pop && !ring_empty;
  wire [LINK_W-1:0] ring_in = {last_carry_par, last_sum_par, last_carry, last_sum};
  // Words pass straight through while the buffer is empty, so a round can follow 2P cycles
  // after the previous one
  wire [LINK_W-1:0] ring_out = ring_empty ? ring_in : ring_mem[ring_rd_reg];
  wire ring_under_err = ring_pop && ring_empty && !last_valid;
  wire ring_over_err = ring_push && !ring_pop_mem && (ring_count_reg == RING_DEPTH[RING_AW:0]);
  wire ring_par_err = ring_pop_mem &&
      (((^ring_out[WW-1:0]) ^ ring_out[2*WW+1]) || ((^ring_out[2*WW:WW]) ^ ring_out[2*WW+2]));

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      ring_wr_reg    <= {RING_AW{1'b0}};
      ring_rd_reg    <= {RING_AW{1'b0}};
      ring_count_reg <= {(RING_AW + 1) {1'b0}};
      head_on_reg    <= 1'b0;
      head_j_reg     <= 8'd0;
      round0_reg     <= 1'b0;
    end else begin
      if (ring_push)
        ring_wr_reg <= (ring_wr_reg == RING_LAST) ? {RING_AW{1'b0}} : ring_wr_reg + 1'b1;
      if (ring_pop_mem)
        ring_rd_reg <= (ring_rd_reg == RING_LAST) ? {RING_AW{1'b0}} : ring_rd_reg + 1'b1;
      ring_count_reg <= ring_count_reg + {{RING_AW{1'b0}}, ring_push} - {{RING_AW{1'b0}}, ring_pop_mem};
      head_on_reg <= head_act && (head_j + 8'd1 < words_reg);
      head_j_reg <= head_j + 8'd1;
      if (head_start) round0_reg <= (iter_reg == 8'd0);
    end
    if (ring_push) ring_mem[ring_wr_reg] <= ring_in;
  end

  wire head_valid = head_act;
  wire head_first = head_act && (head_j == 8'd0);
  wire [WW-1:0] head_sum = (head_act && !head_zero) ? ring_out[WW-1:0] : {WW{1'b0}};
  wire [WW:0] head_carry = (head_act && !head_zero) ? ring_out[2*WW:WW] : {(WW + 1) {1'b0}};
  wire head_sum_par = head_act && !head_zero && ring_out[2*WW+1];
  wire head_carry_par = head_act && !head_zero && ring_out[2*WW+2];

  // PE ring
  wire [NUM_PE:0] link_valid;
  wire [NUM_PE:0] link_first;
  wire [(NUM_PE+1)*WW-1:0] link_sum;
  wire [(NUM_PE+1)*(WW+1)-1:0] link_carry;
  wire [NUM_PE:0] link_sum_par;
  wire [NUM_PE:0] link_carry_par;
  wire [NUM_PE:0] op_valid;
  wire [(NUM_PE+1)*WW-1:0] op_b;
  wire [NUM_PE:0] op_b_par;
  wire [(NUM_PE+1)*WW-1:0] op_nt;
  wire [NUM_PE:0] op_nt_par;
  wire [NUM_PE-1:0] pe_emit_valid;
  wire [NUM_PE*`LKB_CSW_W-1:0] pe_emit_word;
  wire [NUM_PE*2-1:0] pe_emit_par;
  wire [NUM_PE-1:0] pe_q_valid;
  wire [NUM_PE*WW-1:0] pe_q_data;
  wire [NUM_PE-1:0] pe_qf_valid;
  wire [NUM_PE*WW-1:0] pe_qf_data;
  wire [NUM_PE-1:0] pe_err_csa;
  wire [NUM_PE-1:0] pe_err_reg;
  wire [NUM_PE-1:0] pe_err_qadd;
  wire [NUM_PE-1:0] pe_err_pass;
  wire [NUM_PE-1:0] pe_err_ctl;
  wire [NUM_PE-1:0] pe_err_fix;
  wire [NUM_PE-1:0] pe_m_link_valid;
  wire [NUM_PE-1:0] pe_m_link_first;
  wire [NUM_PE*WW-1:0] pe_m_link_sum;
  wire [NUM_PE*(WW+1)-1:0] pe_m_link_carry;
  wire [NUM_PE-1:0] pe_m_link_sum_par;
  wire [NUM_PE-1:0] pe_m_link_carry_par;
  wire [NUM_PE-1:0] pe_m_op_valid;
  wire [NUM_PE*WW-1:0] pe_m_op_b;
  wire [NUM_PE-1:0] pe_m_op_b_par;
  wire [NUM_PE*WW-1:0] pe_m_op_nt;
  wire [NUM_PE-1:0] pe_m_op_nt_par;
  wire [NUM_PE*`LKB_WIDX_W-1:0] pe_err_word;
  wire [NUM_PE*`LKB_ITER_W-1:0] pe_err_iter;
  wire [NUM_PE-1:0] pe_busy;
  wire [NUM_PE*(LINK_W+1)-1:0] pe_link_raw;

  assign link_valid[0] = head_valid;
  assign link_first[0] = head_first;
  assign link_sum[WW-1:0] = head_sum;
  assign link_carry[WW:0] = head_carry;
  assign link_sum_par[0] = head_sum_par;
  assign link_carry_par[0] = head_carry_par;
  assign op_valid[0] = feed_valid_reg;
  assign op_b[WW-1:0] = feed_b_reg;
  assign op_b_par[0] = feed_b_par_reg;
  assign op_nt[WW-1:0] = feed_nt_reg;
  assign op_nt_par[0] = feed_nt_par_reg;

  wire [LW-1:0] start_emit_words = (prod_reg && (iter_reg == iters_reg - 8'd1)) ? len_b_reg : 8'd0;
  wire start_emit_drop = prod_reg && (iter_reg >= 8'd2);
  wire [WW-1:0] start_a = a_use ? a_head_word : {WW{1'b0}};
  wire start_a_par = a_use && a_head_par;

  genvar k;
  generate
    for (k = 0; k < NUM_PE; k = k + 1) begin : g_pe
      lkb_mmpe u_pe (
          .clk             (clk),
          .rst_n           (rst_n),
          .flush           (flush),
          .retired         (retired_mask[k]),
          .start           (fire && cur_pe_reg[k]),
          .start_mode      (fire_mode),
          .start_iter      (iter_reg),
          .start_a         (start_a),
          .start_a_par     (start_a_par),
          .pass_words      (words_reg),
          .emit_words      (start_emit_words),
          .emit_drop       (start_emit_drop),
          .res_b           (res_b_reg),
          .res_nt          (res_nt_reg),
          .s_link_valid    (link_valid[k]),
          .s_link_first    (link_first[k]),
          .s_link_sum      (link_sum[k*WW+:WW]),
          .s_link_carry    (link_carry[k*(WW+1)+:WW+1]),
          .s_link_sum_par  (link_sum_par[k]),
          .s_link_carry_par(link_carry_par[k]),
          .s_op_valid      (op_valid[k]),
          .s_op_b          (op_b[k*WW+:WW]),
          .s_op_b_par      (op_b_par[k]),
          .s_op_nt         (op_nt[k*WW+:WW]),
          .s_op_nt_par     (op_nt_par[k]),
          .fix_word        (fix_word_reg),
          .fix_par         (fix_par_reg),
          .m_link_valid    (pe_m_link_valid[k]),
          .m_link_first    (pe_m_link_first[k]),
          .m_link_sum      (pe_m_link_sum[k*WW+:WW]),
          .m_link_carry    (pe_m_link_carry[k*(WW+1)+:WW+1]),
          .m_link_sum_par  (pe_m_link_sum_par[k]),
          .m_link_carry_par(pe_m_link_carry_par[k]),
          .m_op_valid      (pe_m_op_valid[k]),
          .m_op_b          (pe_m_op_b[k*WW+:WW]),
          .m_op_b_par      (pe_m_op_b_par[k]),
          .m_op_nt         (pe_m_op_nt[k*WW+:WW]),
          .m_op_nt_par     (pe_m_op_nt_par[k]),
          .emit_valid      (pe_emit_valid[k]),
          .emit_word       (pe_emit_word[k*`LKB_CSW_W+:`LKB_CSW_W]),
          .emit_par        (pe_emit_par[k*2+:2]),
          .q_valid         (pe_q_valid[k]),
          .q_data          (pe_q_data[k*WW+:WW]),
          .qf_valid        (pe_qf_valid[k]),
          .qf_data         (pe_qf_data[k*WW+:WW]),
          .err_csa         (pe_err_csa[k]),
          .err_reg         (pe_err_reg[k]),
          .err_qadd        (pe_err_qadd[k]),
          .err_pass        (pe_err_pass[k]),
          .err_ctl         (pe_err_ctl[k]),
          .err_fix         (pe_err_fix[k]),
          .err_word        (pe_err_word[k*`LKB_WIDX_W+:`LKB_WIDX_W]),
          .err_iter        (pe_err_iter[k*`LKB_ITER_W+:`LKB_ITER_W]),
          .busy            (pe_busy[k])
      );

      // Combinational retirement bypass, kept here until the registered bypass replaces it
      assign link_valid[k+1] = retired_mask[k] ? link_valid[k] : pe_m_link_valid[k];
      assign link_first[k+1] = retired_mask[k] ? link_first[k] : pe_m_link_first[k];
      assign link_sum[(k+1)*WW+:WW] = retired_mask[k] ? link_sum[k*WW+:WW] :
          pe_m_link_sum[k*WW+:WW];
      assign link_carry[(k+1)*(WW+1)+:WW+1] = retired_mask[k] ? link_carry[k*(WW+1)+:WW+1] :
          pe_m_link_carry[k*(WW+1)+:WW+1];
      assign link_sum_par[k+1] = retired_mask[k] ? link_sum_par[k] : pe_m_link_sum_par[k];
      assign link_carry_par[k+1] = retired_mask[k] ? link_carry_par[k] : pe_m_link_carry_par[k];
      assign op_valid[k+1] = retired_mask[k] ? op_valid[k] : pe_m_op_valid[k];
      assign op_b[(k+1)*WW+:WW] = retired_mask[k] ? op_b[k*WW+:WW] : pe_m_op_b[k*WW+:WW];
      assign op_b_par[k+1] = retired_mask[k] ? op_b_par[k] : pe_m_op_b_par[k];
      assign op_nt[(k+1)*WW+:WW] = retired_mask[k] ? op_nt[k*WW+:WW] : pe_m_op_nt[k*WW+:WW];
      assign op_nt_par[k+1] = retired_mask[k] ? op_nt_par[k] : pe_m_op_nt_par[k];
      assign pe_link_raw[k*(LINK_W+1)+:LINK_W+1] = {
        pe_m_link_valid[k],
        pe_m_link_carry_par[k],
        pe_m_link_sum_par[k],
        pe_m_link_carry[k*(WW+1)+:WW+1],
        pe_m_link_sum[k*WW+:WW]
      };
    end
  endgenerate

  // Operand words and the first flag leave the last PE unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire tail_first = link_first[NUM_PE];
  wire tail_valid = link_valid[NUM_PE];
  wire [WW-1:0] tail_sum = link_sum[NUM_PE*WW+:WW];
  wire [WW:0] tail_carry = link_carry[NUM_PE*(WW+1)+:WW+1];
  wire tail_sum_par = link_sum_par[NUM_PE];
  wire tail_carry_par = link_carry_par[NUM_PE];
  wire tail_op_valid = op_valid[NUM_PE];
  wire [WW-1:0] tail_op_b = op_b[NUM_PE*WW+:WW];
  wire tail_op_b_par = op_b_par[NUM_PE];
  wire [WW-1:0] tail_op_nt = op_nt[NUM_PE*WW+:WW];
  wire tail_op_nt_par = op_nt_par[NUM_PE];
  /* verilator lint_on UNUSEDSIGNAL */

  // The ring input is taken from the last active PE's own register, not through the bypass
  // chain, so that the fall-through path has no structural loop
  reg [LINK_W:0] last_raw;
  always @(*) begin
    last_raw = {(LINK_W + 1) {1'b0}};
    for (c = 0; c < NUM_PE; c = c + 1) begin
      if (last_pe_reg[c]) last_raw = last_raw | pe_link_raw[c*(LINK_W+1)+:LINK_W+1];
    end
  end

  assign last_valid = last_raw[LINK_W];
  assign last_sum = last_raw[WW-1:0];
  assign last_carry = last_raw[2*WW:WW];
  assign last_sum_par = last_raw[2*WW+1];
  assign last_carry_par = last_raw[2*WW+2];

  // Result and quotient streams, gathered from the one PE that emits in a cycle
  reg emit_any;
  reg [`LKB_CSW_W-1:0] emit_or;
  reg [1:0] emit_par_or;
  reg q_any;
  reg [WW-1:0] q_or;
  reg qf_any;
  reg [WW-1:0] qf_or;
  reg [1:0] emit_hits;
  always @(*) begin
    emit_any    = 1'b0;
    emit_or     = {`LKB_CSW_W{1'b0}};
    emit_par_or = 2'b00;
    q_any       = 1'b0;
    q_or        = {WW{1'b0}};
    qf_any      = 1'b0;
    qf_or       = {WW{1'b0}};
    emit_hits   = 2'd0;
    for (c = 0; c < NUM_PE; c = c + 1) begin
      if (pe_emit_valid[c]) begin
        emit_or     = emit_or | pe_emit_word[c*`LKB_CSW_W+:`LKB_CSW_W];
        emit_par_or = emit_par_or | pe_emit_par[c*2+:2];
        emit_hits   = (emit_hits == 2'd0) ? 2'd1 : 2'd2;
      end
      if (pe_q_valid[c]) q_or = q_or | pe_q_data[c*WW+:WW];
      if (pe_qf_valid[c]) qf_or = qf_or | pe_qf_data[c*WW+:WW];
    end
    emit_any = |pe_emit_valid;
    q_any    = |pe_q_valid;
    qf_any   = |pe_qf_valid;
  end

  reg res_valid_reg;
  reg [`LKB_CSW_W-1:0] res_word_reg;
  reg [1:0] res_par_reg;
  reg res_first_reg;
  reg res_last_reg;
  reg [LW-1:0] res_count_reg;
  reg [LW-1:0] res_count_dup_reg;
  reg q_valid_reg;
  reg [WW-1:0] q_data_reg;
  reg qf_valid_reg;
  reg [WW-1:0] qf_data_reg;
  wire emit_take = run && emit_any;
  wire emit_last = emit_take && (res_count_reg == res_words_reg - 8'd1);

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      res_valid_reg     <= 1'b0;
      res_first_reg     <= 1'b0;
      res_last_reg      <= 1'b0;
      res_count_reg     <= 8'd0;
      res_count_dup_reg <= 8'd0;
      q_valid_reg       <= 1'b0;
      qf_valid_reg      <= 1'b0;
    end else begin
      res_valid_reg <= emit_take;
      res_first_reg <= emit_take && (res_count_reg == 8'd0);
      res_last_reg  <= emit_last;
      if (emit_take) begin
        res_count_reg     <= res_count_reg + 8'd1;
        res_count_dup_reg <= res_count_dup_reg + 8'd1;
      end
      q_valid_reg  <= q_any;
      qf_valid_reg <= qf_any;
    end
    res_word_reg <= emit_or;
    res_par_reg  <= emit_par_or;
    q_data_reg   <= q_or;
    qf_data_reg  <= qf_or;
  end

  wire res_par_err = res_valid_reg &&
      (((^res_word_reg[WW-1:0]) ^ res_par_reg[0]) || ((^res_word_reg[`LKB_CSW_W-1:WW]) ^ res_par_reg[1]));

  // Control checks: duplicated counters, end counts, feed and ring underflow
  wire dup_err = run && ((iter_reg != iter_dup_reg) || (res_count_reg != res_count_dup_reg));
  wire end_count_err = emit_last && ((iter_reg != passes_reg) || (iter_dup_reg != passes_reg));
  wire multi_emit_err = run && (emit_hits == 2'd2);
  wire ctl_err = dup_err || end_count_err || multi_emit_err || a_empty_err || feed_empty_err ||
      fix_empty_err || ring_under_err || ring_over_err || res_par_err || (run && len_err_reg);

  // Schedule state
  always @(posedge clk) begin
    if (!rst_n || halt) begin
      next_start_reg  <= FIRST_START;
      round_start_reg <= FIRST_START;
      cur_pe_reg      <= first_pe;
      iter_reg        <= 8'd0;
      iter_dup_reg    <= 8'd0;
    end else if (fire) begin
      iter_reg     <= iter_reg + 8'd1;
      iter_dup_reg <= iter_dup_reg + 8'd1;
      cur_pe_reg   <= next_pe;
      if (wrap) begin
        next_start_reg  <= round_start_reg + {8'd0, period_reg};
        round_start_reg <= round_start_reg + {8'd0, period_reg};
      end else begin
        next_start_reg <= next_start_reg + 16'd2;
      end
    end
  end

  // Operation state
  wire all_quiet = ~|pe_busy && !fix_on_reg;
  reg  res_done_reg;
  always @(posedge clk) begin
    if (!rst_n || halt) res_done_reg <= 1'b0;
    else if (res_last_reg) res_done_reg <= 1'b1;
  end
  wire done = run && (res_last_reg || res_done_reg) && all_quiet;
  reg [3:0] drain_reg;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:  if (accept) state_next = ST_RUN;
      ST_RUN:   if (done) state_next = ST_IDLE;
      ST_DRAIN: if (drain_reg == 4'd0) state_next = ST_IDLE;
      default:  state_next = ST_IDLE;
    endcase
    if (flush) state_next = ST_DRAIN;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      phase_reg <= 1'b0;
      cyc_reg   <= {CW{1'b0}};
      drain_reg <= 4'd0;
    end else begin
      state_reg <= state_next;
      phase_reg <= !phase_reg;
      cyc_reg   <= run ? cyc_reg + 16'd1 : {CW{1'b0}};
      drain_reg <= flush ? 4'd4 : (drain_reg != 4'd0 ? drain_reg - 4'd1 : 4'd0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_reg     <= 1'b0;
      prod_reg      <= 1'b0;
      ctx_reg       <= `LKB_CTX_N;
      len_a_reg     <= 8'd0;
      len_b_reg     <= 8'd0;
      len_n_reg     <= 8'd0;
      words_reg     <= 8'd0;
      iters_reg     <= 8'd0;
      len_err_reg   <= 1'b0;
      passes_reg    <= 8'd0;
      res_words_reg <= 8'd0;
      period_reg    <= 8'd0;
    end else if (accept) begin
      chain_reg <= op_desc[`LKB_OP_CHAIN];
      prod_reg <= issue_prod;
      ctx_reg <= op_desc[`LKB_OP_CTX];
      len_a_reg <= issue_len_bad ? 8'd0 : issue_len_a;
      len_b_reg <= issue_len_b;
      len_n_reg <= issue_len_n;
      words_reg <= issue_words;
      iters_reg <= issue_len_bad ? 8'd0 : issue_len_a + 8'd2;
      len_err_reg <= issue_len_bad;
      passes_reg <= issue_len_bad ? 8'd0 : (issue_prod ? issue_len_a + 8'd2 : issue_len_a + 8'd3);
      res_words_reg <= issue_prod ? issue_len_a + issue_len_b : issue_len_n + 8'd1;
      period_reg <= issue_period;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      src_a_reg    <= op_desc[`LKB_OP_SRC_A];
      src_b_reg    <= op_desc[`LKB_OP_SRC_B];
      dst_slot_reg <= issue_dst[`LKB_OPND_SLOT];
    end
    // Context residues are valid two cycles after the issue
    if (run && cyc_reg == 16'd1) begin
      res_b_reg  <= chain_reg ? ctx_res_b[2*RW-1:RW] : ctx_res_b[RW-1:0];
      res_nt_reg <= chain_reg ? ctx_res_nt[2*RW-1:RW] : ctx_res_nt[RW-1:0];
    end
  end

  // Read ports
  wire [3:0] req_vec = {fix_req || np_req, nt_req, b_req, a_req};
  always @(posedge clk) begin
    if (!rst_n) begin
      lat_a_reg   <= {`LKB_RD_LAT{1'b0}};
      lat_any_reg <= {`LKB_RD_LAT{1'b0}};
    end else begin
      lat_a_reg   <= {a_req, lat_a_reg[`LKB_RD_LAT-1:1]};
      lat_any_reg <= {|req_vec, lat_any_reg[`LKB_RD_LAT-1:1]};
    end
  end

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

  assign rd_req = req_vec;
  assign rd_bank = {
    `LKB_BANK_MD, `LKB_BANK_MD, src_b_reg[`LKB_OPND_BANK], src_a_reg[`LKB_OPND_BANK]
  };
  assign rd_row = {
    np_req ? md_base_row + ROW_OFF_NP : md_base_row + {3'd0, fix_row_reg},
    md_base_row + ROW_OFF_NT + {3'd0, feed_row},
    row_b + {3'd0, feed_row},
    row_a + {3'd0, a_rows_sent_reg}
  };
  assign rd_side = {
    np_req ? {chain_reg, slot_np, 1'b1, 1'b1, 2'b11} :
        {chain_reg, slot_n, fix_row_reg == 8'd0, fix_row_reg == n_rows - 8'd1, n_mask},
    {chain_reg, slot_nt, feed_row == 8'd0, feed_row == nt_rows - 8'd1, nt_mask},
    {chain_reg, src_b_reg[`LKB_OPND_SLOT], feed_row == 8'd0, feed_row == b_rows - 8'd1, b_mask},
    {
      chain_reg,
      src_a_reg[`LKB_OPND_SLOT],
      a_rows_sent_reg == 8'd0,
      a_rows_sent_reg == a_rows - 8'd1,
      a_mask
    }
  };

  // Alarm selection: the lowest PE with an error, then the array sources
  reg pe_hit;
  reg [`LKB_PE_W-1:0] pe_sel;
  reg [`LKB_ASRC_W-1:0] pe_src;
  reg [`LKB_WIDX_W-1:0] pe_word;
  reg [`LKB_ITER_W-1:0] pe_iter;
  always @(*) begin
    pe_hit  = 1'b0;
    pe_sel  = {`LKB_PE_W{1'b0}};
    pe_src  = `LKB_ASRC_NONE;
    pe_word = {`LKB_WIDX_W{1'b0}};
    pe_iter = {`LKB_ITER_W{1'b0}};
    for (c = NUM_PE - 1; c >= 0; c = c - 1) begin
      if (pe_err_csa[c] || pe_err_reg[c] || pe_err_qadd[c] || pe_err_pass[c] || pe_err_ctl[c]) begin
        pe_hit = 1'b1;
        pe_sel = c[`LKB_PE_W-1:0];
        pe_word = pe_err_word[c*`LKB_WIDX_W+:`LKB_WIDX_W];
        pe_iter = pe_err_iter[c*`LKB_ITER_W+:`LKB_ITER_W];
        pe_src  = pe_err_csa[c] ? `LKB_ASRC_PE_CSA :
                  pe_err_reg[c] ? `LKB_ASRC_PE_REG :
                  pe_err_qadd[c] ? `LKB_ASRC_PE_QADD :
                  pe_err_pass[c] ? `LKB_ASRC_PE_PASS : `LKB_ASRC_ARR_CTL;
      end
    end
  end

  reg alarm_valid_reg;
  reg [`LKB_ALARM_W-1:0] alarm_reg;
  reg [`LKB_ASRC_W-1:0] src_sel;
  always @(*) begin
    src_sel = `LKB_ASRC_NONE;
    if (pe_hit) src_sel = pe_src;
    else if (ring_par_err) src_sel = `LKB_ASRC_RING;
    else if (feed_par_err || a_par_err) src_sel = `LKB_ASRC_FEED;
    else if (fix_par_err || (|pe_err_fix)) src_sel = `LKB_ASRC_FIXBUS;
    else if (ctl_err) src_sel = `LKB_ASRC_ARR_CTL;
  end

  wire pe_named = pe_hit && (pe_src != `LKB_ASRC_ARR_CTL);
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      alarm_valid_reg <= 1'b0;
      alarm_reg       <= {`LKB_ALARM_W{1'b0}};
    end else begin
      alarm_valid_reg <= run && (src_sel != `LKB_ASRC_NONE);
      alarm_reg <= {
        src_sel,
        chain_reg,
        pe_named ? pe_sel : {`LKB_PE_W{1'b0}},
        pe_named ? pe_word : {`LKB_WIDX_W{1'b0}},
        pe_named ? pe_iter : {`LKB_ITER_W{1'b0}},
        {(16 - `LKB_SLOT_W) {1'b0}},
        dst_slot_reg
      };
    end
  end

  assign ready = (state_reg == ST_IDLE) && (lat_any_reg == {`LKB_RD_LAT{1'b0}}) && all_quiet &&
      mask_settled;
  assign idle = ready;
  assign res_valid = res_valid_reg;
  assign res_word = res_word_reg;
  assign res_chain = chain_reg;
  assign res_first = res_first_reg;
  assign res_last = res_last_reg;
  assign q_valid = q_valid_reg;
  assign q_data = q_data_reg;
  assign q_chain = chain_reg;
  assign qf_valid = qf_valid_reg;
  assign qf_data = qf_data_reg;
  assign qf_chain = chain_reg;
  assign alarm_valid = alarm_valid_reg;
  assign alarm = alarm_reg;

endmodule
