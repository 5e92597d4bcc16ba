// Montgomery array: ring of PE slots, ring buffer, result streams and alarm gather
//
// Every slot holds a PE and a registered bypass, and a registered mask picks one of them, so a
// word never crosses more than one slot in a cycle. Each chain has its own schedule (lkb_mmsched)
// that starts its passes on the active slots of every round, two cycles apart and rounds
// max(2*NUM_PE, W) cycles apart, so an operation of the other chain can follow into the ring as
// soon as the slots it needs are free. T returns from slot NUM_PE-1 to slot 0 through the ring
// buffer, and the two schedules share the ring, the feed into slot 0 and the fix bus in turn.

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
    output wire [  `LKB_ALARM_W-1:0] alarm,
    output wire                      alarm_one
);

  localparam WW = `LKB_WORD_W;
  localparam LW = `LKB_LEN_W;
  localparam RW = `LKB_RES_W;
  localparam CSW = `LKB_CSW_W;
  localparam LINK_W = WW + WW + 1 + 2;
  localparam RING_DEPTH = (MAX_WORDS + 3 > 2 * NUM_PE + 2) ? MAX_WORDS + 3 - 2 * NUM_PE : 2;
  localparam RING_AW = $clog2(RING_DEPTH);
  localparam integer RING_LAST_I = RING_DEPTH - 1;
  localparam [RING_AW-1:0] RING_LAST = RING_LAST_I[RING_AW-1:0];

  // A waiting schedule starts its reads this many cycles before its first pass at slot 0
  localparam [8:0] START_LEAD = 9'd7;

  // Ring shape
  //
  // The mask is registered while both schedules are idle, and ready waits one cycle after a
  // change. It selects PE or bypass in every slot and gives the active count.
  reg [NUM_PE-1:0] mask_reg;
  reg [5:0] active_count_reg;
  reg [5:0] mask_count;
  integer c;
  always @(*) begin
    mask_count = 6'd0;
    for (c = 0; c < NUM_PE; c = c + 1) mask_count = mask_count + {5'd0, !retired_mask[c]};
  end

  wire [1:0] sched_idle;
  wire [1:0] sched_waiting;
  wire [1:0] sched_running;
  wire both_idle = &sched_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg         <= {NUM_PE{1'b0}};
      active_count_reg <= NUM_PE[5:0];
    end else if (both_idle) begin
      mask_reg         <= retired_mask;
      active_count_reg <= mask_count;
    end
  end
  wire mask_settled = (retired_mask == mask_reg);
  wire [NUM_PE-1:0] active = ~mask_reg;

  // Phase and flush drain
  reg phase_reg;
  reg [3:0] drain_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
      drain_reg <= 4'd0;
    end else begin
      phase_reg <= !phase_reg;
      drain_reg <= flush ? 4'd4 : (drain_reg != 4'd0 ? drain_reg - 4'd1 : 4'd0);
    end
  end

  // Acceptance: one operation per chain, each into its own schedule
  wire [`LKB_OPC_W-1:0] issue_opc = op_desc[`LKB_OP_CODE];
  wire issue_arr = op_issue && ((issue_opc == `LKB_OP_MM) || (issue_opc == `LKB_OP_PROD) ||
      (issue_opc == `LKB_OP_PRODNT));
  wire issue_chain = op_desc[`LKB_OP_CHAIN];
  wire [1:0] accept = {
    issue_arr && ready && issue_chain && sched_idle[1],
    issue_arr && ready && !issue_chain && sched_idle[0]
  };

  // An operation for a chain whose schedule is busy is refused and raises ARR_CTL until flushed
  reg issue_err_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) issue_err_reg <= 1'b0;
    else if (issue_arr && ready && !(issue_chain ? sched_idle[1] : sched_idle[0]))
      issue_err_reg <= 1'b1;
  end

  // A waiting schedule goes first when it was accepted first, and otherwise once the other
  // chain's operation has placed every pass and read and slot 0 frees within the start lead. A
  // product operation sends result words from its third pass on, so it also waits for the other
  // chain's last result word to keep the result streams apart.
  reg  [ 1:0] young_reg;
  wire [ 1:0] sched_placed;
  wire [ 1:0] sched_emits_early;
  wire [ 1:0] sched_results_out;
  wire [17:0] sched_free_in;
  wire [ 1:0] go_ok;
  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_go
      localparam OTHER = 1 - h;
      assign go_ok[h] = (!sched_waiting[OTHER] && !sched_running[OTHER]) ||
          (sched_waiting[OTHER] && young_reg[OTHER]) ||
          (sched_placed[OTHER] && (sched_free_in[OTHER*9+:9] <= START_LEAD) &&
           (!sched_emits_early[h] || sched_results_out[OTHER]));
      always @(posedge clk) begin
        if (!rst_n || flush) young_reg[h] <= 1'b0;
        else if (accept[h]) young_reg[h] <= sched_waiting[OTHER];
        else if (!sched_waiting[h]) young_reg[h] <= 1'b0;
      end
    end
  endgenerate

  // Schedules
  wire [1:0] sc_a_req;
  wire [1:0] sc_b_req;
  wire [1:0] sc_nt_req;
  wire [1:0] sc_n_req;
  wire [2*`LKB_BANK_W-1:0] sc_a_bank;
  wire [2*`LKB_BANK_W-1:0] sc_b_bank;
  wire [2*`LKB_ROW_W-1:0] sc_a_row;
  wire [2*`LKB_ROW_W-1:0] sc_b_row;
  wire [2*`LKB_ROW_W-1:0] sc_nt_row;
  wire [2*`LKB_ROW_W-1:0] sc_n_row;
  wire [2*`LKB_SIDE_W-1:0] sc_a_side;
  wire [2*`LKB_SIDE_W-1:0] sc_b_side;
  wire [2*`LKB_SIDE_W-1:0] sc_nt_side;
  wire [2*`LKB_SIDE_W-1:0] sc_n_side;
  wire [1:0] sc_fire;
  wire [2*NUM_PE-1:0] sc_fire_slot;
  wire [3:0] sc_start_mode;
  wire [2*`LKB_ITER_W-1:0] sc_start_iter;
  wire [2*WW-1:0] sc_start_a;
  wire [1:0] sc_start_a_par;
  wire [2*LW-1:0] sc_pass_words;
  wire [2*LW-1:0] sc_emit_words;
  wire [1:0] sc_emit_drop;
  wire [2*RW-1:0] sc_res_b;
  wire [2*RW-1:0] sc_res_nt;
  wire [1:0] sc_feed_load;
  wire [2*WW-1:0] sc_feed_b;
  wire [1:0] sc_feed_b_par;
  wire [2*WW-1:0] sc_feed_nt;
  wire [1:0] sc_feed_nt_par;
  wire [1:0] sc_fix_on;
  wire [2*WW-1:0] sc_fix_word;
  wire [1:0] sc_fix_par;
  wire [1:0] sc_head_act;
  wire [1:0] sc_head_first;
  wire [1:0] sc_head_zero;
  wire [1:0] sc_act_ahead;
  wire [1:0] sc_first_ahead;
  wire [1:0] sc_zero_ahead;
  wire [1:0] sc_ring_push;
  wire [1:0] emit_mine;
  wire [1:0] sc_emit_first;
  wire [1:0] sc_emit_last;
  wire [1:0] chain_quiet;
  wire [2*`LKB_SLOT_W-1:0] sc_dst_slot;
  wire [1:0] sc_feed_err;
  wire [1:0] sc_ctl_err;

  generate
    for (h = 0; h < 2; h = h + 1) begin : g_sched
      lkb_mmsched #(
          .NUM_PE   (NUM_PE),
          .MAX_WORDS(MAX_WORDS),
          .CHAIN    (h)
      ) u_sched (
          .clk         (clk),
          .rst_n       (rst_n),
          .flush       (flush),
          .phase       (phase_reg),
          .accept      (accept[h]),
          .op_desc     (op_desc),
          .go_ok       (go_ok[h]),
          .active      (active),
          .active_count(active_count_reg),
          .ctx_res_b   (ctx_res_b[h*RW+:RW]),
          .ctx_res_nt  (ctx_res_nt[h*RW+:RW]),
          .a_req       (sc_a_req[h]),
          .a_bank      (sc_a_bank[h*`LKB_BANK_W+:`LKB_BANK_W]),
          .a_row       (sc_a_row[h*`LKB_ROW_W+:`LKB_ROW_W]),
          .a_side      (sc_a_side[h*`LKB_SIDE_W+:`LKB_SIDE_W]),
          .b_req       (sc_b_req[h]),
          .b_bank      (sc_b_bank[h*`LKB_BANK_W+:`LKB_BANK_W]),
          .b_row       (sc_b_row[h*`LKB_ROW_W+:`LKB_ROW_W]),
          .b_side      (sc_b_side[h*`LKB_SIDE_W+:`LKB_SIDE_W]),
          .nt_req      (sc_nt_req[h]),
          .nt_row      (sc_nt_row[h*`LKB_ROW_W+:`LKB_ROW_W]),
          .nt_side     (sc_nt_side[h*`LKB_SIDE_W+:`LKB_SIDE_W]),
          .n_req       (sc_n_req[h]),
          .n_row       (sc_n_row[h*`LKB_ROW_W+:`LKB_ROW_W]),
          .n_side      (sc_n_side[h*`LKB_SIDE_W+:`LKB_SIDE_W]),
          .rd_valid    (rd_valid),
          .rd_data     (rd_data),
          .fire        (sc_fire[h]),
          .fire_slot   (sc_fire_slot[h*NUM_PE+:NUM_PE]),
          .start_mode  (sc_start_mode[h*2+:2]),
          .start_iter  (sc_start_iter[h*`LKB_ITER_W+:`LKB_ITER_W]),
          .start_a     (sc_start_a[h*WW+:WW]),
          .start_a_par (sc_start_a_par[h]),
          .pass_words  (sc_pass_words[h*LW+:LW]),
          .emit_words  (sc_emit_words[h*LW+:LW]),
          .emit_drop   (sc_emit_drop[h]),
          .res_b       (sc_res_b[h*RW+:RW]),
          .res_nt      (sc_res_nt[h*RW+:RW]),
          .feed_load   (sc_feed_load[h]),
          .feed_b      (sc_feed_b[h*WW+:WW]),
          .feed_b_par  (sc_feed_b_par[h]),
          .feed_nt     (sc_feed_nt[h*WW+:WW]),
          .feed_nt_par (sc_feed_nt_par[h]),
          .fix_on      (sc_fix_on[h]),
          .fix_word    (sc_fix_word[h*WW+:WW]),
          .fix_par     (sc_fix_par[h]),
          .head_act    (sc_head_act[h]),
          .head_first  (sc_head_first[h]),
          .head_zero   (sc_head_zero[h]),
          .act_ahead   (sc_act_ahead[h]),
          .first_ahead (sc_first_ahead[h]),
          .zero_ahead  (sc_zero_ahead[h]),
          .ring_push   (sc_ring_push[h]),
          .emit_mine   (emit_mine[h]),
          .emit_first  (sc_emit_first[h]),
          .emit_last   (sc_emit_last[h]),
          .quiet       (chain_quiet[h]),
          .waiting     (sched_waiting[h]),
          .running     (sched_running[h]),
          .idle        (sched_idle[h]),
          .placed      (sched_placed[h]),
          .emits_early (sched_emits_early[h]),
          .results_out (sched_results_out[h]),
          .free_in     (sched_free_in[h*9+:9]),
          .dst_slot    (sc_dst_slot[h*`LKB_SLOT_W+:`LKB_SLOT_W]),
          .feed_err    (sc_feed_err[h]),
          .ctl_err     (sc_ctl_err[h])
      );
    end
  endgenerate

  wire run_any = |sched_running;
  wire busy_any = run_any || (|sched_waiting);

  // Read ports; the chains use opposite phases of every port, so at most one requests a port
  assign rd_req = {|sc_n_req, |sc_nt_req, sc_b_req[0] || sc_b_req[1], sc_a_req[0] || sc_a_req[1]};
  assign rd_bank = {
    `LKB_BANK_MD,
    `LKB_BANK_MD,
    sc_b_req[1] ? sc_b_bank[`LKB_BANK_W+:`LKB_BANK_W] : sc_b_bank[0+:`LKB_BANK_W],
    sc_a_req[1] ? sc_a_bank[`LKB_BANK_W+:`LKB_BANK_W] : sc_a_bank[0+:`LKB_BANK_W]
  };
  assign rd_row = {
    sc_n_req[1] ? sc_n_row[`LKB_ROW_W+:`LKB_ROW_W] : sc_n_row[0+:`LKB_ROW_W],
    sc_nt_req[1] ? sc_nt_row[`LKB_ROW_W+:`LKB_ROW_W] : sc_nt_row[0+:`LKB_ROW_W],
    sc_b_req[1] ? sc_b_row[`LKB_ROW_W+:`LKB_ROW_W] : sc_b_row[0+:`LKB_ROW_W],
    sc_a_req[1] ? sc_a_row[`LKB_ROW_W+:`LKB_ROW_W] : sc_a_row[0+:`LKB_ROW_W]
  };
  assign rd_side = {
    sc_n_req[1] ? sc_n_side[`LKB_SIDE_W+:`LKB_SIDE_W] : sc_n_side[0+:`LKB_SIDE_W],
    sc_nt_req[1] ? sc_nt_side[`LKB_SIDE_W+:`LKB_SIDE_W] : sc_nt_side[0+:`LKB_SIDE_W],
    sc_b_req[1] ? sc_b_side[`LKB_SIDE_W+:`LKB_SIDE_W] : sc_b_side[0+:`LKB_SIDE_W],
    sc_a_req[1] ? sc_a_side[`LKB_SIDE_W+:`LKB_SIDE_W] : sc_a_side[0+:`LKB_SIDE_W]
  };

  // Chain of the pass each slot runs, taken at the pass start
  reg  [NUM_PE-1:0] slot_chain_reg;
  wire [NUM_PE-1:0] fire0_slot = sc_fire_slot[0+:NUM_PE];
  wire [NUM_PE-1:0] fire1_slot = sc_fire_slot[NUM_PE+:NUM_PE];
  always @(posedge clk) begin
    if (!rst_n) slot_chain_reg <= {NUM_PE{1'b0}};
    else slot_chain_reg <= (slot_chain_reg & ~fire0_slot) | fire1_slot;
  end

  // Start bundle of the schedule that fires; the two never fire in one cycle
  wire pick1 = sc_fire[1];
  wire [1:0] start_mode = pick1 ? sc_start_mode[3:2] : sc_start_mode[1:0];
  wire [`LKB_ITER_W-1:0] start_iter = pick1 ? sc_start_iter[`LKB_ITER_W+:`LKB_ITER_W] :
      sc_start_iter[0+:`LKB_ITER_W];
  wire [WW-1:0] start_a = pick1 ? sc_start_a[WW+:WW] : sc_start_a[0+:WW];
  wire start_a_par = pick1 ? sc_start_a_par[1] : sc_start_a_par[0];
  wire [LW-1:0] pass_words = pick1 ? sc_pass_words[LW+:LW] : sc_pass_words[0+:LW];
  wire [LW-1:0] emit_words = pick1 ? sc_emit_words[LW+:LW] : sc_emit_words[0+:LW];
  wire emit_drop = pick1 ? sc_emit_drop[1] : sc_emit_drop[0];

  // Feed into slot 0 and the fix bus
  reg feed_valid_reg;
  reg feed_chain_reg;
  reg [WW-1:0] feed_b_reg;
  reg feed_b_par_reg;
  reg [WW-1:0] feed_nt_reg;
  reg feed_nt_par_reg;
  reg fix_chain_reg;
  reg [WW-1:0] fix_word_reg;
  reg fix_par_reg;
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
    end else begin
      feed_valid_reg  <= |sc_feed_load;
      feed_chain_reg  <= sc_feed_load[1];
      feed_b_reg      <= sc_feed_b[0+:WW] | sc_feed_b[WW+:WW];
      feed_b_par_reg  <= |sc_feed_b_par;
      feed_nt_reg     <= sc_feed_nt[0+:WW] | sc_feed_nt[WW+:WW];
      feed_nt_par_reg <= |sc_feed_nt_par;
      fix_chain_reg   <= sc_fix_on[1];
      fix_word_reg    <= sc_fix_word[0+:WW] | sc_fix_word[WW+:WW];
      fix_par_reg     <= |sc_fix_par;
    end
  end

  wire feed_par_err = feed_valid_reg &&
      (((^feed_b_reg) ^ feed_b_par_reg) || ((^feed_nt_reg) ^ feed_nt_par_reg));
  wire fix_par_err = (^fix_word_reg) ^ fix_par_reg;

  // Ring buffer from slot NUM_PE-1 back to slot 0
  //
  // Words pass straight through while the buffer is empty, so a round can follow 2*NUM_PE cycles
  // after the previous one. Everything that slot 0 takes from the head comes from flops loaded a
  // cycle ahead, because PE 0 resolves its quotient from these words in the same cycle: the
  // schedules' head outputs, the oldest stored word and one select each for the fall-through and
  // the stored word. Every copy is compared with the signal it copies.
  wire ring_valid;
  wire [WW-1:0] ring_sum;
  wire [WW:0] ring_carry;
  wire ring_sum_par;
  wire ring_carry_par;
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
  wire ring_window = |sc_ring_push;
  wire ring_push = ring_window && !(ring_empty && ring_pop);
  wire ring_pop_mem = ring_pop && !ring_empty;
  wire [LINK_W-1:0] ring_in = {ring_carry_par, ring_sum_par, ring_carry, ring_sum};
  wire [RING_AW:0] ring_count_next = ring_count_reg + {{RING_AW{1'b0}}, ring_push} -
      {{RING_AW{1'b0}}, ring_pop_mem};
  wire [RING_AW-1:0] ring_rd_next = (ring_rd_reg == RING_LAST) ? {RING_AW{1'b0}} :
      ring_rd_reg + 1'b1;
  wire ring_empty_next = flush || (ring_count_next == {(RING_AW + 1) {1'b0}});
  wire head_zero_next = sc_act_ahead[1] ? sc_zero_ahead[1] : sc_zero_ahead[0];
  wire head_data_next = (|sc_act_ahead) && !head_zero_next;

  wire [LINK_W-1:0] ring_out = ring_empty_reg ? ring_in : ring_head_reg;
  wire ring_gap_err = ring_window && !ring_valid;
  wire ring_under_err = ring_pop && ring_empty && !ring_window;
  wire ring_over_err = ring_push && !ring_pop_mem && (ring_count_reg == RING_DEPTH[RING_AW:0]);
  wire ring_copy_err = (ring_empty_reg ^ ring_empty) || (head_act_reg != sc_head_act) ||
      (head_first_reg != sc_head_first) || (head_zero_reg != sc_head_zero) ||
      (head_through_reg ^ (head_data && ring_empty_reg)) ||
      (head_stored_reg ^ (head_data && !ring_empty_reg));
  wire ring_par_err = ring_pop_mem &&
      (((^ring_out[WW-1:0]) ^ ring_out[2*WW+1]) || ((^ring_out[2*WW:WW]) ^ ring_out[2*WW+2]));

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
    if (ring_push && (ring_empty || (ring_one && ring_pop_mem))) ring_head_reg <= ring_in;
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
      head_act_reg     <= sc_act_ahead;
      head_first_reg   <= sc_first_ahead;
      head_zero_reg    <= sc_zero_ahead;
      head_through_reg <= head_data_next && ring_empty_next;
      head_stored_reg  <= head_data_next && !ring_empty_next;
    end
  end

  wire [WW-1:0] head_sum = (ring_in[WW-1:0] & {WW{head_through_reg}}) |
      (ring_head_reg[WW-1:0] & {WW{head_stored_reg}});
  wire [WW:0] head_carry = (ring_in[2*WW:WW] & {(WW + 1) {head_through_reg}}) |
      (ring_head_reg[2*WW:WW] & {(WW + 1) {head_stored_reg}});
  wire head_sum_par = (ring_in[2*WW+1] && head_through_reg) ||
      (ring_head_reg[2*WW+1] && head_stored_reg);
  wire head_carry_par = (ring_in[2*WW+2] && head_through_reg) ||
      (ring_head_reg[2*WW+2] && head_stored_reg);

  // Slots: the input of slot k is the output of slot k-1, and of the ring head for slot 0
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
  wire [NUM_PE:0] op_chain;
  wire [NUM_PE-1:0] pe_emit_valid;
  wire [NUM_PE*CSW-1:0] pe_emit_word;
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
  wire [NUM_PE-1:0] pe_err_op;
  wire [NUM_PE-1:0] pe_err_op_chain;
  wire [NUM_PE*`LKB_WIDX_W-1:0] pe_err_word;
  wire [NUM_PE*`LKB_ITER_W-1:0] pe_err_iter;
  wire [NUM_PE-1:0] pe_busy;
  wire [NUM_PE-1:0] by_err_link;
  wire [NUM_PE-1:0] by_err_op;
  wire [NUM_PE-1:0] by_err_op_chain;

  assign link_valid[0] = head_act;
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
  assign op_chain[0] = feed_chain_reg;

  genvar k;
  generate
    for (k = 0; k < NUM_PE; k = k + 1) begin : g_pe
      wire pe_link_valid;
      wire pe_link_first;
      wire [WW-1:0] pe_link_sum;
      wire [WW:0] pe_link_carry;
      wire pe_link_sum_par;
      wire pe_link_carry_par;
      wire pe_op_valid;
      wire [WW-1:0] pe_op_b;
      wire pe_op_b_par;
      wire [WW-1:0] pe_op_nt;
      wire pe_op_nt_par;
      wire pe_op_chain;
      wire by_link_valid;
      wire by_link_first;
      wire [WW-1:0] by_link_sum;
      wire [WW:0] by_link_carry;
      wire by_link_sum_par;
      wire by_link_carry_par;
      wire by_op_valid;
      wire [WW-1:0] by_op_b;
      wire by_op_b_par;
      wire [WW-1:0] by_op_nt;
      wire by_op_nt_par;
      wire by_op_chain;
      wire slot_res_chain = slot_chain_reg[k];

      lkb_mmpe u_pe (
          .clk             (clk),
          .rst_n           (rst_n),
          .flush           (flush),
          .retired         (mask_reg[k]),
          .start           (fire0_slot[k] || fire1_slot[k]),
          .start_mode      (start_mode),
          .start_iter      (start_iter),
          .start_a         (start_a),
          .start_a_par     (start_a_par),
          .pass_words      (pass_words),
          .emit_words      (emit_words),
          .emit_drop       (emit_drop),
          .res_b           (slot_res_chain ? sc_res_b[RW+:RW] : sc_res_b[0+:RW]),
          .res_nt          (slot_res_chain ? sc_res_nt[RW+:RW] : sc_res_nt[0+:RW]),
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
          .s_op_chain      (op_chain[k]),
          .fix_word        (fix_word_reg),
          .fix_par         (fix_par_reg),
          .m_link_valid    (pe_link_valid),
          .m_link_first    (pe_link_first),
          .m_link_sum      (pe_link_sum),
          .m_link_carry    (pe_link_carry),
          .m_link_sum_par  (pe_link_sum_par),
          .m_link_carry_par(pe_link_carry_par),
          .m_op_valid      (pe_op_valid),
          .m_op_b          (pe_op_b),
          .m_op_b_par      (pe_op_b_par),
          .m_op_nt         (pe_op_nt),
          .m_op_nt_par     (pe_op_nt_par),
          .m_op_chain      (pe_op_chain),
          .emit_valid      (pe_emit_valid[k]),
          .emit_word       (pe_emit_word[k*CSW+:CSW]),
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
          .err_op          (pe_err_op[k]),
          .err_op_chain    (pe_err_op_chain[k]),
          .err_word        (pe_err_word[k*`LKB_WIDX_W+:`LKB_WIDX_W]),
          .err_iter        (pe_err_iter[k*`LKB_ITER_W+:`LKB_ITER_W]),
          .busy            (pe_busy[k])
      );

      lkb_mmbypass u_bypass (
          .clk             (clk),
          .rst_n           (rst_n),
          .flush           (flush),
          .retired         (mask_reg[k]),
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
          .s_op_chain      (op_chain[k]),
          .m_link_valid    (by_link_valid),
          .m_link_first    (by_link_first),
          .m_link_sum      (by_link_sum),
          .m_link_carry    (by_link_carry),
          .m_link_sum_par  (by_link_sum_par),
          .m_link_carry_par(by_link_carry_par),
          .m_op_valid      (by_op_valid),
          .m_op_b          (by_op_b),
          .m_op_b_par      (by_op_b_par),
          .m_op_nt         (by_op_nt),
          .m_op_nt_par     (by_op_nt_par),
          .m_op_chain      (by_op_chain),
          .err_link        (by_err_link[k]),
          .err_op          (by_err_op[k]),
          .err_op_chain    (by_err_op_chain[k])
      );

      // Slot output
      assign link_valid[k+1] = mask_reg[k] ? by_link_valid : pe_link_valid;
      assign link_first[k+1] = mask_reg[k] ? by_link_first : pe_link_first;
      assign link_sum[(k+1)*WW+:WW] = mask_reg[k] ? by_link_sum : pe_link_sum;
      assign link_carry[(k+1)*(WW+1)+:WW+1] = mask_reg[k] ? by_link_carry : pe_link_carry;
      assign link_sum_par[k+1] = mask_reg[k] ? by_link_sum_par : pe_link_sum_par;
      assign link_carry_par[k+1] = mask_reg[k] ? by_link_carry_par : pe_link_carry_par;
      assign op_valid[k+1] = mask_reg[k] ? by_op_valid : pe_op_valid;
      assign op_b[(k+1)*WW+:WW] = mask_reg[k] ? by_op_b : pe_op_b;
      assign op_b_par[k+1] = mask_reg[k] ? by_op_b_par : pe_op_b_par;
      assign op_nt[(k+1)*WW+:WW] = mask_reg[k] ? by_op_nt : pe_op_nt;
      assign op_nt_par[k+1] = mask_reg[k] ? by_op_nt_par : pe_op_nt_par;
      assign op_chain[k+1] = mask_reg[k] ? by_op_chain : pe_op_chain;
    end
  endgenerate

  // Slot NUM_PE-1 feeds the ring buffer; its operand words and first flag are not used
  assign ring_valid = link_valid[NUM_PE];
  assign ring_sum = link_sum[NUM_PE*WW+:WW];
  assign ring_carry = link_carry[NUM_PE*(WW+1)+:WW+1];
  assign ring_sum_par = link_sum_par[NUM_PE];
  assign ring_carry_par = link_carry_par[NUM_PE];
  /* verilator lint_off UNUSEDSIGNAL */
  wire tail_first = link_first[NUM_PE];
  wire tail_op_valid = op_valid[NUM_PE];
  wire [WW-1:0] tail_op_b = op_b[NUM_PE*WW+:WW];
  wire tail_op_b_par = op_b_par[NUM_PE];
  wire [WW-1:0] tail_op_nt = op_nt[NUM_PE*WW+:WW];
  wire tail_op_nt_par = op_nt_par[NUM_PE];
  wire tail_op_chain = op_chain[NUM_PE];
  /* verilator lint_on UNUSEDSIGNAL */

  // Result and quotient streams, from the one PE that emits in a cycle
  reg [CSW-1:0] emit_or;
  reg [1:0] emit_par_or;
  reg [WW-1:0] q_or;
  reg [WW-1:0] qf_or;
  reg [1:0] emit_hits;
  always @(*) begin
    emit_or     = {CSW{1'b0}};
    emit_par_or = 2'b00;
    q_or        = {WW{1'b0}};
    qf_or       = {WW{1'b0}};
    emit_hits   = 2'd0;
    for (c = 0; c < NUM_PE; c = c + 1) begin
      if (pe_emit_valid[c]) begin
        emit_or     = emit_or | pe_emit_word[c*CSW+:CSW];
        emit_par_or = emit_par_or | pe_emit_par[c*2+:2];
        emit_hits   = (emit_hits == 2'd0) ? 2'd1 : 2'd2;
      end
      if (pe_q_valid[c]) q_or = q_or | pe_q_data[c*WW+:WW];
      if (pe_qf_valid[c]) qf_or = qf_or | pe_qf_data[c*WW+:WW];
    end
  end

  wire emit_any = |pe_emit_valid;
  wire emit_chain = |(pe_emit_valid & slot_chain_reg);
  wire q_any = |pe_q_valid;
  wire q_chain_now = |(pe_q_valid & slot_chain_reg);
  wire qf_any = |pe_qf_valid;
  wire qf_chain_now = |(pe_qf_valid & slot_chain_reg);
  assign emit_mine = {
    emit_any && emit_chain && sched_running[1], emit_any && !emit_chain && sched_running[0]
  };
  assign chain_quiet = {~|(pe_busy & slot_chain_reg), ~|(pe_busy & ~slot_chain_reg)};

  reg res_valid_reg;
  reg res_chain_reg;
  reg [CSW-1:0] res_word_reg;
  reg [1:0] res_par_reg;
  reg res_first_reg;
  reg res_last_reg;
  reg q_valid_reg;
  reg q_chain_reg;
  reg [WW-1:0] q_data_reg;
  reg qf_valid_reg;
  reg qf_chain_reg;
  reg [WW-1:0] qf_data_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      res_valid_reg <= 1'b0;
      res_chain_reg <= 1'b0;
      res_first_reg <= 1'b0;
      res_last_reg  <= 1'b0;
      q_valid_reg   <= 1'b0;
      q_chain_reg   <= 1'b0;
      qf_valid_reg  <= 1'b0;
      qf_chain_reg  <= 1'b0;
    end else begin
      res_valid_reg <= |emit_mine;
      res_chain_reg <= emit_chain;
      res_first_reg <= |sc_emit_first;
      res_last_reg  <= |sc_emit_last;
      q_valid_reg   <= q_any && run_any;
      q_chain_reg   <= q_chain_now;
      qf_valid_reg  <= qf_any && run_any;
      qf_chain_reg  <= qf_chain_now;
    end
    res_word_reg <= emit_or;
    res_par_reg  <= emit_par_or;
    q_data_reg   <= q_or;
    qf_data_reg  <= qf_or;
  end

  wire res_par_err = res_valid_reg &&
      (((^res_word_reg[WW-1:0]) ^ res_par_reg[0]) || ((^res_word_reg[CSW-1:WW]) ^ res_par_reg[1]));
  wire both_fire_err = (&sc_fire) || (&sc_fix_on) || (&sc_head_act);
  wire multi_emit_err = run_any && (emit_hits == 2'd2);
  wire ring_ctl_err = run_any && (ring_gap_err || ring_under_err || ring_over_err || ring_copy_err);
  wire array_shared_err = multi_emit_err || ring_ctl_err || both_fire_err || issue_err_reg;
  wire array_ctl_err = array_shared_err || res_par_err;

  // Fix bus check where the bus is driven, two cycles later when the PEs report the same word
  // from their own input registers. A PE error without it is that PE's own register fault.
  reg fix_bus_d1_reg;
  reg fix_bus_d2_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fix_bus_d1_reg <= 1'b0;
      fix_bus_d2_reg <= 1'b0;
    end else begin
      fix_bus_d1_reg <= fix_par_err;
      fix_bus_d2_reg <= fix_bus_d1_reg;
    end
  end
  wire [NUM_PE-1:0] pe_fix_bus = pe_err_fix & {NUM_PE{fix_bus_d2_reg}};
  wire [NUM_PE-1:0] pe_fix_own = pe_err_fix & ~{NUM_PE{fix_bus_d2_reg}};

  // Alarm selection: the lowest PE with an error, then the sources that name no PE
  reg pe_hit;
  reg [`LKB_PE_W-1:0] pe_sel;
  reg [`LKB_ASRC_W-1:0] pe_src;
  reg pe_chain;
  reg [`LKB_WIDX_W-1:0] pe_word;
  reg [`LKB_ITER_W-1:0] pe_iter;
  always @(*) begin
    pe_hit   = 1'b0;
    pe_sel   = {`LKB_PE_W{1'b0}};
    pe_src   = `LKB_ASRC_NONE;
    pe_chain = 1'b0;
    pe_word  = {`LKB_WIDX_W{1'b0}};
    pe_iter  = {`LKB_ITER_W{1'b0}};
    for (c = NUM_PE - 1; c >= 0; c = c - 1) begin
      if (pe_err_csa[c] || pe_err_reg[c] || pe_err_qadd[c] || pe_err_pass[c] || pe_fix_own[c]) begin
        pe_hit = 1'b1;
        pe_sel = c[`LKB_PE_W-1:0];
        pe_chain = (pe_err_op[c] && !pe_err_csa[c]) ? pe_err_op_chain[c] : slot_chain_reg[c];
        pe_word = pe_err_word[c*`LKB_WIDX_W+:`LKB_WIDX_W];
        pe_iter = pe_err_iter[c*`LKB_ITER_W+:`LKB_ITER_W];
        pe_src   = pe_err_csa[c] ? `LKB_ASRC_PE_CSA :
                   (pe_err_reg[c] || pe_fix_own[c]) ? `LKB_ASRC_PE_REG :
                   pe_err_qadd[c] ? `LKB_ASRC_PE_QADD : `LKB_ASRC_PE_PASS;
      end
    end
  end

  wire bypass_link_err = |by_err_link;
  wire bypass_op_err = |by_err_op;
  wire bypass_link_chain = |(by_err_link & slot_chain_reg);
  wire bypass_op_chain = |(by_err_op & by_err_op_chain);
  wire pe_fix_err = |pe_fix_bus;
  wire pe_fix_chain = |(pe_fix_bus & slot_chain_reg);
  wire pe_ctl_err = |pe_err_ctl;
  wire pe_ctl_chain = |(pe_err_ctl & slot_chain_reg);

  reg [`LKB_ASRC_W-1:0] src_sel;
  reg src_chain;
  always @(*) begin
    src_sel   = `LKB_ASRC_NONE;
    src_chain = 1'b0;
    if (pe_hit) begin
      src_sel   = pe_src;
      src_chain = pe_chain;
    end else if (ring_par_err || bypass_link_err) begin
      src_sel   = `LKB_ASRC_RING;
      src_chain = ring_par_err ? sc_head_act[1] : bypass_link_chain;
    end else if (feed_par_err || (|sc_feed_err) || bypass_op_err) begin
      src_sel = `LKB_ASRC_FEED;
      src_chain = feed_par_err ? feed_chain_reg : ((|sc_feed_err) ? sc_feed_err[1] : bypass_op_chain);
    end else if (fix_par_err || pe_fix_err) begin
      src_sel   = `LKB_ASRC_FIXBUS;
      src_chain = fix_par_err ? fix_chain_reg : pe_fix_chain;
    end else if ((|sc_ctl_err) || pe_ctl_err || array_ctl_err) begin
      src_sel = `LKB_ASRC_ARR_CTL;
      src_chain = (|sc_ctl_err) ? sc_ctl_err[1] : pe_ctl_err ? pe_ctl_chain :
          (res_par_err && !array_shared_err) ? res_chain_reg : issue_chain;
    end
  end

  // An alarm belongs to one chain only when every error of the cycle checks data of that chain's
  // operation: PE errors from PEs that ran a pass of the chain in the two cycles the errors report
  // on, a ring buffer word popped for the chain's round, a feed or A word loaded by its schedule,
  // a fix-bus word of its fix pass, a result word it emitted and an operand word that carries its
  // chain bit down the ring. A PE between passes holds other registers under the chain of its last
  // pass, and a retired slot's link lane has no chain, so their other errors belong to a chain
  // only while no other schedule has run in the cycles they report on. The other control checks
  // steer what both chains share, so any of them flushes both.
  reg [NUM_PE-1:0] busy_d1_reg;
  reg [NUM_PE-1:0] busy_d2_reg;
  reg [NUM_PE-1:0] chain_d1_reg;
  reg fix_live_reg;
  reg [1:0] run_d1_reg;
  reg [1:0] run_d2_reg;
  wire [1:0] run_recent = sched_running | run_d1_reg | run_d2_reg;
  wire lone_run = run_recent[0] != run_recent[1];
  wire lone_chain = run_recent[1];
  wire [NUM_PE-1:0] pe_err_any = pe_err_csa | (pe_err_reg & ~pe_err_op) | pe_err_qadd | pe_err_pass;
  wire [NUM_PE-1:0] pe_err_loose = pe_err_any &
      ~(busy_d1_reg & busy_d2_reg & ~(chain_d1_reg ^ slot_chain_reg));
  wire fix_live_err = fix_par_err && fix_live_reg;
  wire [NUM_PE-1:0] pe_owned_err = pe_err_any | pe_err_fix;

  wire [NUM_PE-1:0] op_err_of1 = (pe_err_op & pe_err_op_chain) | (by_err_op & by_err_op_chain);
  wire [NUM_PE-1:0] op_err_of0 = (pe_err_op & ~pe_err_op_chain) | (by_err_op & ~by_err_op_chain);

  wire forward_err = (|pe_err_loose) || bypass_link_err;
  wire tied_err1 = (|(pe_owned_err & slot_chain_reg)) || (|op_err_of1) ||
      (ring_par_err && sc_head_act[1]) ||
      (feed_par_err && feed_chain_reg) || sc_feed_err[1] || (fix_live_err && fix_chain_reg) ||
      (res_par_err && res_chain_reg) || (forward_err && lone_run && lone_chain);
  wire tied_err0 = (|(pe_owned_err & ~slot_chain_reg)) || (|op_err_of0) ||
      (ring_par_err && !sc_head_act[1]) ||
      (feed_par_err && !feed_chain_reg) || sc_feed_err[0] || (fix_live_err && !fix_chain_reg) ||
      (res_par_err && !res_chain_reg) || (forward_err && lone_run && !lone_chain);
  wire shared_err = (forward_err && !lone_run) || (fix_par_err && !fix_live_reg) ||
      (|sc_ctl_err) || pe_ctl_err || array_shared_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_d1_reg  <= {NUM_PE{1'b0}};
      busy_d2_reg  <= {NUM_PE{1'b0}};
      chain_d1_reg <= {NUM_PE{1'b0}};
      run_d1_reg   <= 2'b00;
      run_d2_reg   <= 2'b00;
    end else begin
      busy_d1_reg  <= pe_busy;
      busy_d2_reg  <= busy_d1_reg;
      chain_d1_reg <= slot_chain_reg;
      run_d1_reg   <= sched_running;
      run_d2_reg   <= run_d1_reg;
    end
  end

  // Beside fix_word_reg: a fix word was loaded for a fix pass
  always @(posedge clk) begin
    if (!rst_n || flush) fix_live_reg <= 1'b0;
    else fix_live_reg <= |sc_fix_on;
  end

  // A tied alarm names the chain it is tied to, which for a forwarded word is not the stale chain
  // of the slot
  wire alarm_one_next = (tied_err0 != tied_err1) && !shared_err;
  wire alarm_chain = alarm_one_next ? tied_err1 : src_chain;

  reg alarm_valid_reg;
  reg [`LKB_ALARM_W-1:0] alarm_reg;
  reg alarm_one_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      alarm_valid_reg <= 1'b0;
      alarm_reg       <= {`LKB_ALARM_W{1'b0}};
      alarm_one_reg   <= 1'b0;
    end else begin
      alarm_one_reg <= alarm_one_next;
      alarm_valid_reg <= busy_any && (src_sel != `LKB_ASRC_NONE);
      alarm_reg <= {
        src_sel,
        alarm_chain,
        pe_hit ? pe_sel : {`LKB_PE_W{1'b0}},
        pe_hit ? pe_word : {`LKB_WIDX_W{1'b0}},
        pe_hit ? pe_iter : {`LKB_ITER_W{1'b0}},
        {(16 - `LKB_SLOT_W) {1'b0}},
        alarm_chain ? sc_dst_slot[`LKB_SLOT_W+:`LKB_SLOT_W] : sc_dst_slot[0+:`LKB_SLOT_W]
      };
    end
  end

  // The array takes an operation while a schedule is free; lkb_seq sends only the other chain
  // while one operation is in flight
  wire all_quiet = ~|pe_busy;
  assign ready = mask_settled && (drain_reg == 4'd0) && !issue_err_reg && (|sched_idle);
  assign idle = both_idle && all_quiet && mask_settled && (drain_reg == 4'd0);
  assign res_valid = res_valid_reg;
  assign res_word = res_word_reg;
  assign res_chain = res_chain_reg;
  assign res_first = res_first_reg;
  assign res_last = res_last_reg;
  assign q_valid = q_valid_reg;
  assign q_data = q_data_reg;
  assign q_chain = q_chain_reg;
  assign qf_valid = qf_valid_reg;
  assign qf_data = qf_data_reg;
  assign qf_chain = qf_chain_reg;
  assign alarm_valid = alarm_valid_reg;
  assign alarm = alarm_reg;
  assign alarm_one = alarm_one_reg;

endmodule
