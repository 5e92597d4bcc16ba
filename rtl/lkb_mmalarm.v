// Alarm gather of the Montgomery array
//
// Every check of the PEs, bypasses, feed, fix bus, ring buffer, schedules and result stream
// reports here. We raise one alarm per cycle: the lowest PE with an error names itself, its word
// and iteration, and otherwise the first of RING, FEED, FIXBUS and ARR_CTL is the source.
// alarm_one is set when every error of the cycle checks data of one chain's operation, so that
// lkb_fmgr retries that chain alone.

`include "lkb_defs.vh"

module lkb_mmalarm #(
    parameter NUM_PE = `LKB_NUM_PE
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Schedules and slots
    input wire [              1:0] sched_running,
    input wire [              1:0] sched_placed,
    input wire                     busy_any,
    input wire                     ring_chain,
    input wire [2*`LKB_SLOT_W-1:0] dst_slot,
    input wire                     issue_chain,
    input wire [       NUM_PE-1:0] slot_chain,
    input wire [       NUM_PE-1:0] pe_busy,

    // PE checks
    input wire [            NUM_PE-1:0] pe_err_csa,
    input wire [            NUM_PE-1:0] pe_err_reg,
    input wire [            NUM_PE-1:0] pe_err_qadd,
    input wire [            NUM_PE-1:0] pe_err_pass,
    input wire [            NUM_PE-1:0] pe_err_ctl,
    input wire [            NUM_PE-1:0] pe_err_fix,
    input wire [            NUM_PE-1:0] pe_err_fix_in,
    input wire [            NUM_PE-1:0] pe_err_op,
    input wire [            NUM_PE-1:0] pe_err_op_chain,
    input wire [NUM_PE*`LKB_WIDX_W-1:0] pe_err_word,
    input wire [NUM_PE*`LKB_ITER_W-1:0] pe_err_iter,

    // Bypass checks
    input wire [NUM_PE-1:0] by_err_link,
    input wire [NUM_PE-1:0] by_err_op,
    input wire [NUM_PE-1:0] by_err_op_chain,

    // Feed, fix bus, ring buffer, schedules and result stream
    input wire       feed_par_err,
    input wire       feed_chain,
    input wire       fix_par_err,
    input wire       fix_chain,
    input wire       fix_live,
    input wire       ring_par_err,
    input wire [1:0] sched_feed_err,
    input wire [1:0] sched_ctl_err,
    input wire       res_par_err,
    input wire       res_chain,
    input wire       shared_ctl_err,

    output wire                    alarm_valid,
    output wire [`LKB_ALARM_W-1:0] alarm,
    output wire                    alarm_one,
    output wire                    alarm2_valid,
    output wire [`LKB_ALARM_W-1:0] alarm2
);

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
  //
  // Every PE also checks its fix input register in every cycle. A bus fault past the driver's
  // check spoils the word in all of them at once, so two or more PEs failing together is a bus
  // fault too, and only a lone failure is one PE's own register.
  wire [NUM_PE-1:0] fix_in_low = pe_err_fix_in - {{(NUM_PE - 1) {1'b0}}, 1'b1};
  wire fix_in_multi = |(pe_err_fix_in & fix_in_low);
  wire fix_bus_bad = fix_bus_d2_reg || fix_in_multi;
  wire [NUM_PE-1:0] pe_fix_bus = pe_err_fix & {NUM_PE{fix_bus_bad}};
  wire [NUM_PE-1:0] pe_fix_own = (pe_err_fix | pe_err_fix_in) & ~{NUM_PE{fix_bus_bad}};

  // A lone input register fault outside the PE's own fix pass checks no chain's data. A bus
  // fault is tied like the bus check, by the fix PE's own report.
  wire fix_in_stray = (|(pe_err_fix_in & ~pe_err_fix)) && !fix_bus_bad;

  // Forwarded operand words that no pass will read any more
  //
  // Once a chain has placed every pass, a bad word of that chain matters only if a PE downstream
  // is still busy with the chain, and that PE checks the word itself when it takes it. We drop the
  // other reports, because they would come after the operation has ended and flush the other
  // chain's operation too.
  wire [NUM_PE-1:0] down1;
  wire [NUM_PE-1:0] down0;
  assign down1[NUM_PE-1] = 1'b0;
  assign down0[NUM_PE-1] = 1'b0;
  genvar d;
  generate
    for (d = 0; d < NUM_PE - 1; d = d + 1) begin : g_down
      assign down1[d] = down1[d+1] || (pe_busy[d+1] && slot_chain[d+1]);
      assign down0[d] = down0[d+1] || (pe_busy[d+1] && !slot_chain[d+1]);
    end
  endgenerate
  wire [NUM_PE-1:0] live1 = down1 | {NUM_PE{sched_running[1] && !sched_placed[1]}};
  wire [NUM_PE-1:0] live0 = down0 | {NUM_PE{sched_running[0] && !sched_placed[0]}};
  wire [NUM_PE-1:0] pe_op_stale = pe_err_op & ((pe_err_op_chain & ~live1) | (~pe_err_op_chain & ~live0));
  wire [NUM_PE-1:0] by_op_stale = by_err_op & ((by_err_op_chain & ~live1) | (~by_err_op_chain & ~live0));
  wire [NUM_PE-1:0] pe_reg_live = pe_err_reg & ~pe_op_stale;
  wire [NUM_PE-1:0] pe_op_live = pe_err_op & ~pe_op_stale;
  wire [NUM_PE-1:0] by_op_live = by_err_op & ~by_op_stale;

  // Source selection: the lowest PE with an error, then the sources that name no PE
  reg pe_hit;
  reg [`LKB_PE_W-1:0] pe_sel;
  reg [`LKB_ASRC_W-1:0] pe_src;
  reg pe_chain;
  reg [`LKB_WIDX_W-1:0] pe_word;
  reg [`LKB_ITER_W-1:0] pe_iter;
  integer c;
  always @(*) begin
    pe_hit   = 1'b0;
    pe_sel   = {`LKB_PE_W{1'b0}};
    pe_src   = `LKB_ASRC_NONE;
    pe_chain = 1'b0;
    pe_word  = {`LKB_WIDX_W{1'b0}};
    pe_iter  = {`LKB_ITER_W{1'b0}};
    for (c = NUM_PE - 1; c >= 0; c = c - 1) begin
      if (pe_err_csa[c] || pe_reg_live[c] || pe_err_qadd[c] || pe_err_pass[c] || pe_fix_own[c]) begin
        pe_hit = 1'b1;
        pe_sel = c[`LKB_PE_W-1:0];
        pe_chain = (pe_err_op[c] && !pe_err_csa[c]) ? pe_err_op_chain[c] : slot_chain[c];
        pe_word = pe_err_word[c*`LKB_WIDX_W+:`LKB_WIDX_W];
        pe_iter = pe_err_iter[c*`LKB_ITER_W+:`LKB_ITER_W];
        pe_src   = pe_err_csa[c] ? `LKB_ASRC_PE_CSA :
                   (pe_reg_live[c] || pe_fix_own[c]) ? `LKB_ASRC_PE_REG :
                   pe_err_qadd[c] ? `LKB_ASRC_PE_QADD : `LKB_ASRC_PE_PASS;
      end
    end
  end

  // PE errors of the other chain in the same cycle give a second record for the error log: the
  // lowest PE in error whose slot runs the other chain
  reg pe2_hit;
  reg [`LKB_PE_W-1:0] pe2_sel;
  reg [`LKB_ASRC_W-1:0] pe2_src;
  reg [`LKB_WIDX_W-1:0] pe2_word;
  reg [`LKB_ITER_W-1:0] pe2_iter;
  integer e;
  always @(*) begin
    pe2_hit  = 1'b0;
    pe2_sel  = {`LKB_PE_W{1'b0}};
    pe2_src  = `LKB_ASRC_NONE;
    pe2_word = {`LKB_WIDX_W{1'b0}};
    pe2_iter = {`LKB_ITER_W{1'b0}};
    for (e = NUM_PE - 1; e >= 0; e = e - 1) begin
      if ((pe_err_csa[e] || pe_reg_live[e] || pe_err_qadd[e] || pe_err_pass[e] || pe_fix_own[e]) &&
          (slot_chain[e] != pe_chain)) begin
        pe2_hit = 1'b1;
        pe2_sel = e[`LKB_PE_W-1:0];
        pe2_word = pe_err_word[e*`LKB_WIDX_W+:`LKB_WIDX_W];
        pe2_iter = pe_err_iter[e*`LKB_ITER_W+:`LKB_ITER_W];
        pe2_src  = pe_err_csa[e] ? `LKB_ASRC_PE_CSA :
                   (pe_reg_live[e] || pe_fix_own[e]) ? `LKB_ASRC_PE_REG :
                   pe_err_qadd[e] ? `LKB_ASRC_PE_QADD : `LKB_ASRC_PE_PASS;
      end
    end
  end

  wire bypass_link_err = |by_err_link;
  wire bypass_op_err = |by_op_live;
  wire bypass_link_chain = |(by_err_link & slot_chain);
  wire bypass_op_chain = |(by_op_live & by_err_op_chain);
  wire pe_fix_err = |pe_fix_bus;
  wire pe_fix_chain = |(pe_fix_bus & slot_chain);
  wire pe_ctl_err = |pe_err_ctl;
  wire pe_ctl_chain = |(pe_err_ctl & slot_chain);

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
      src_chain = ring_par_err ? ring_chain : bypass_link_chain;
    end else if (feed_par_err || (|sched_feed_err) || bypass_op_err) begin
      src_sel = `LKB_ASRC_FEED;
      src_chain = feed_par_err ? feed_chain :
          ((|sched_feed_err) ? sched_feed_err[1] : bypass_op_chain);
    end else if (fix_par_err || pe_fix_err || fix_in_multi) begin
      src_sel   = `LKB_ASRC_FIXBUS;
      src_chain = fix_par_err ? fix_chain : pe_fix_chain;
    end else if ((|sched_ctl_err) || pe_ctl_err || shared_ctl_err || res_par_err) begin
      src_sel = `LKB_ASRC_ARR_CTL;
      src_chain = (|sched_ctl_err) ? sched_ctl_err[1] : pe_ctl_err ? pe_ctl_chain :
          (res_par_err && !shared_ctl_err) ? res_chain : issue_chain;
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
  reg [1:0] run_d1_reg;
  reg [1:0] run_d2_reg;
  wire [1:0] run_recent = sched_running | run_d1_reg | run_d2_reg;
  wire lone_run = run_recent[0] != run_recent[1];
  wire lone_chain = run_recent[1];
  wire [NUM_PE-1:0] pe_err_any = pe_err_csa | (pe_err_reg & ~pe_err_op) | pe_err_qadd | pe_err_pass;
  wire [NUM_PE-1:0] pe_err_loose = pe_err_any &
      ~(busy_d1_reg & busy_d2_reg & ~(chain_d1_reg ^ slot_chain));
  wire fix_live_err = fix_par_err && fix_live;
  wire [NUM_PE-1:0] pe_owned_err = pe_err_any | pe_err_fix;
  wire [NUM_PE-1:0] op_err_of1 = (pe_op_live & pe_err_op_chain) | (by_op_live & by_err_op_chain);
  wire [NUM_PE-1:0] op_err_of0 = (pe_op_live & ~pe_err_op_chain) | (by_op_live & ~by_err_op_chain);

  wire forward_err = (|pe_err_loose) || bypass_link_err;
  wire tied_err1 = (|(pe_owned_err & slot_chain)) || (|op_err_of1) ||
      (ring_par_err && ring_chain) || (feed_par_err && feed_chain) || sched_feed_err[1] ||
      (fix_live_err && fix_chain) || (res_par_err && res_chain) ||
      (forward_err && lone_run && lone_chain);
  wire tied_err0 = (|(pe_owned_err & ~slot_chain)) || (|op_err_of0) ||
      (ring_par_err && !ring_chain) || (feed_par_err && !feed_chain) || sched_feed_err[0] ||
      (fix_live_err && !fix_chain) || (res_par_err && !res_chain) ||
      (forward_err && lone_run && !lone_chain);
  wire shared_err = (forward_err && !lone_run) || (fix_par_err && !fix_live) || fix_in_stray ||
      (|sched_ctl_err) || pe_ctl_err || shared_ctl_err;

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
      chain_d1_reg <= slot_chain;
      run_d1_reg   <= sched_running;
      run_d2_reg   <= run_d1_reg;
    end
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
        alarm_chain ? dst_slot[`LKB_SLOT_W+:`LKB_SLOT_W] : dst_slot[0+:`LKB_SLOT_W]
      };
    end
  end

  assign alarm_valid = alarm_valid_reg;
  assign alarm = alarm_reg;
  assign alarm_one = alarm_one_reg;

  reg alarm2_valid_reg;
  reg [`LKB_ALARM_W-1:0] alarm2_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      alarm2_valid_reg <= 1'b0;
      alarm2_reg       <= {`LKB_ALARM_W{1'b0}};
    end else begin
      alarm2_valid_reg <= busy_any && pe_hit && pe2_hit;
      alarm2_reg <= {
        pe2_src,
        !pe_chain,
        pe2_sel,
        pe2_word,
        pe2_iter,
        {(16 - `LKB_SLOT_W) {1'b0}},
        pe_chain ? dst_slot[0+:`LKB_SLOT_W] : dst_slot[`LKB_SLOT_W+:`LKB_SLOT_W]
      };
    end
  end

  assign alarm2_valid = alarm2_valid_reg;
  assign alarm2 = alarm2_reg;

endmodule
