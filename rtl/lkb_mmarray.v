// Montgomery array: ring of PE slots with their schedules and retirement mask
//
// Every slot holds a PE and a registered bypass, and a registered mask picks one of them, so a
// word never crosses more than one slot in a cycle. Each chain has its own schedule (lkb_mmsched)
// that starts its passes on the active slots of every round, two cycles apart and rounds
// max(2*NUM_PE, W) cycles apart, so an operation of the other chain can follow into the ring as
// soon as the slots it needs are free. T returns from slot NUM_PE-1 to slot 0 through the ring
// buffer (lkb_mmring), and the two schedules share the ring, the feed into slot 0 and the fix bus
// in turn. The result streams (lkb_mmstream) and the alarm gather (lkb_mmalarm) sit beside it.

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
    output wire                      alarm_one,
    output wire                      alarm2_valid,
    output wire [  `LKB_ALARM_W-1:0] alarm2
);

  localparam WW = `LKB_WORD_W;
  localparam LW = `LKB_LEN_W;
  localparam RW = `LKB_RES_W;
  localparam CSW = `LKB_CSW_W;
  localparam RING_DEPTH = (MAX_WORDS + 3 > 2 * NUM_PE + 2) ? MAX_WORDS + 3 - 2 * NUM_PE : 2;
  localparam RING_AW = $clog2(RING_DEPTH);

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
  wire [1:0] sc_state_err;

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
          .ctl_err     (sc_ctl_err[h]),
          .state_err   (sc_state_err[h])
      );
    end
  endgenerate

  wire run_any = |sched_running;
  // A schedule whose state copies disagree may have dropped its operation, so its alarm must not
  // wait for a running or waiting schedule
  wire busy_any = run_any || (|sched_waiting) || (|sc_state_err);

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
  wire [NUM_PE-1:0] pe_err_fix_in;
  wire [NUM_PE-1:0] pe_err_op;
  wire [NUM_PE-1:0] pe_err_op_chain;
  wire [NUM_PE*`LKB_WIDX_W-1:0] pe_err_word;
  wire [NUM_PE*`LKB_ITER_W-1:0] pe_err_iter;
  wire [NUM_PE-1:0] pe_busy;
  wire [NUM_PE-1:0] by_err_link;
  wire [NUM_PE-1:0] by_err_op;
  wire [NUM_PE-1:0] by_err_op_chain;

  // Feed, fix bus and ring buffer
  wire feed_par_err;
  wire fix_par_err;
  wire ring_par_err;
  wire ring_err;
  wire [WW-1:0] fix_word;
  wire fix_par;
  wire fix_chain;
  wire fix_live;
  // Watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RING_AW:0] ring_count;
  /* verilator lint_on UNUSEDSIGNAL */

  lkb_mmring #(
      .RING_DEPTH(RING_DEPTH)
  ) u_ring (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .feed_load       (sc_feed_load),
      .feed_b          (sc_feed_b),
      .feed_b_par      (sc_feed_b_par),
      .feed_nt         (sc_feed_nt),
      .feed_nt_par     (sc_feed_nt_par),
      .fix_on          (sc_fix_on),
      .fix_word_in     (sc_fix_word),
      .fix_par_in      (sc_fix_par),
      .ring_push_window(sc_ring_push),
      .head_act_now    (sc_head_act),
      .head_first_now  (sc_head_first),
      .head_zero_now   (sc_head_zero),
      .act_ahead       (sc_act_ahead),
      .first_ahead     (sc_first_ahead),
      .zero_ahead      (sc_zero_ahead),
      .s_link_valid    (link_valid[NUM_PE]),
      .s_link_sum      (link_sum[NUM_PE*WW+:WW]),
      .s_link_carry    (link_carry[NUM_PE*(WW+1)+:WW+1]),
      .s_link_sum_par  (link_sum_par[NUM_PE]),
      .s_link_carry_par(link_carry_par[NUM_PE]),
      .m_link_valid    (link_valid[0]),
      .m_link_first    (link_first[0]),
      .m_link_sum      (link_sum[WW-1:0]),
      .m_link_carry    (link_carry[WW:0]),
      .m_link_sum_par  (link_sum_par[0]),
      .m_link_carry_par(link_carry_par[0]),
      .m_op_valid      (op_valid[0]),
      .m_op_b          (op_b[WW-1:0]),
      .m_op_b_par      (op_b_par[0]),
      .m_op_nt         (op_nt[WW-1:0]),
      .m_op_nt_par     (op_nt_par[0]),
      .m_op_chain      (op_chain[0]),
      .fix_word        (fix_word),
      .fix_par         (fix_par),
      .fix_chain       (fix_chain),
      .fix_live        (fix_live),
      .feed_par_err    (feed_par_err),
      .fix_par_err     (fix_par_err),
      .ring_par_err    (ring_par_err),
      .ring_ctl_err    (ring_err),
      .ring_count      (ring_count)
  );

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
          .fix_word        (fix_word),
          .fix_par         (fix_par),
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
          .err_fix_in      (pe_err_fix_in[k]),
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

  // The operand words and first flag leaving slot NUM_PE-1 are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire tail_first = link_first[NUM_PE];
  wire tail_op_valid = op_valid[NUM_PE];
  wire [WW-1:0] tail_op_b = op_b[NUM_PE*WW+:WW];
  wire tail_op_b_par = op_b_par[NUM_PE];
  wire [WW-1:0] tail_op_nt = op_nt[NUM_PE*WW+:WW];
  wire tail_op_nt_par = op_nt_par[NUM_PE];
  wire tail_op_chain = op_chain[NUM_PE];
  /* verilator lint_on UNUSEDSIGNAL */

  // Result and quotient streams
  wire res_par_err;
  wire multi_emit_err;

  lkb_mmstream #(
      .NUM_PE(NUM_PE)
  ) u_stream (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .pe_emit_valid (pe_emit_valid),
      .pe_emit_word  (pe_emit_word),
      .pe_emit_par   (pe_emit_par),
      .pe_q_valid    (pe_q_valid),
      .pe_q_data     (pe_q_data),
      .pe_qf_valid   (pe_qf_valid),
      .pe_qf_data    (pe_qf_data),
      .pe_busy       (pe_busy),
      .slot_chain    (slot_chain_reg),
      .sched_running (sched_running),
      .emit_first    (sc_emit_first),
      .emit_last     (sc_emit_last),
      .emit_mine     (emit_mine),
      .chain_quiet   (chain_quiet),
      .res_valid     (res_valid),
      .res_word      (res_word),
      .res_chain     (res_chain),
      .res_first     (res_first),
      .res_last      (res_last),
      .q_valid       (q_valid),
      .q_data        (q_data),
      .q_chain       (q_chain),
      .qf_valid      (qf_valid),
      .qf_data       (qf_data),
      .qf_chain      (qf_chain),
      .res_par_err   (res_par_err),
      .multi_emit_err(multi_emit_err)
  );

  // Alarm gather. The shared control checks steer what both chains share.
  wire both_fire_err = (&sc_fire) || (&sc_fix_on) || (&sc_head_act);
  wire shared_ctl_err = multi_emit_err || (run_any && ring_err) || both_fire_err || issue_err_reg;

  lkb_mmalarm #(
      .NUM_PE(NUM_PE)
  ) u_alarm (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .sched_running  (sched_running),
      .sched_placed   (sched_placed),
      .busy_any       (busy_any),
      .ring_chain     (sc_head_act[1]),
      .dst_slot       (sc_dst_slot),
      .issue_chain    (issue_chain),
      .slot_chain     (slot_chain_reg),
      .pe_busy        (pe_busy),
      .pe_err_csa     (pe_err_csa),
      .pe_err_reg     (pe_err_reg),
      .pe_err_qadd    (pe_err_qadd),
      .pe_err_pass    (pe_err_pass),
      .pe_err_ctl     (pe_err_ctl),
      .pe_err_fix     (pe_err_fix),
      .pe_err_fix_in  (pe_err_fix_in),
      .pe_err_op      (pe_err_op),
      .pe_err_op_chain(pe_err_op_chain),
      .pe_err_word    (pe_err_word),
      .pe_err_iter    (pe_err_iter),
      .by_err_link    (by_err_link),
      .by_err_op      (by_err_op),
      .by_err_op_chain(by_err_op_chain),
      .feed_par_err   (feed_par_err),
      .feed_chain     (op_chain[0]),
      .fix_par_err    (fix_par_err),
      .fix_chain      (fix_chain),
      .fix_live       (fix_live),
      .ring_par_err   (ring_par_err),
      .sched_feed_err (sc_feed_err),
      .sched_ctl_err  (sc_ctl_err),
      .res_par_err    (res_par_err),
      .res_chain      (res_chain),
      .shared_ctl_err (shared_ctl_err),
      .alarm_valid    (alarm_valid),
      .alarm          (alarm),
      .alarm_one      (alarm_one),
      .alarm2_valid   (alarm2_valid),
      .alarm2         (alarm2)
  );

  // The array takes an operation while a schedule is free; lkb_seq sends only the other chain
  // while one operation is in flight
  wire all_quiet = ~|pe_busy;
  assign ready = mask_settled && (drain_reg == 4'd0) && !issue_err_reg && (|sched_idle);
  assign idle  = both_idle && all_quiet && mask_settled && (drain_reg == 4'd0);

endmodule
