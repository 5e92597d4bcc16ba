// Lakebed-PKA fault manager
//
// We track the operation in flight on each chain and commit them in issue order at a clean
// op_end. An alarm that names one chain of two in flight lets that chain's operation run to its
// op_end, drops it and re-issues it alone while the other chain goes on. Any other alarm flushes
// the datapath and, once it is idle, the flushed operations are re-issued, a PE that failed in
// both the original and the first retry of one operation is retired first, or the job is aborted
// after its third failure. Aborts are counted towards the lock, and every alarm and action goes
// into lkb_elog.

`include "lkb_defs.vh"

module lkb_fmgr #(
    parameter NUM_PE = `LKB_NUM_PE
) (
    input wire clk,
    input wire rst_n,

    // Alarms
    input wire                    arr_alarm_valid,
    input wire [`LKB_ALARM_W-1:0] arr_alarm,
    input wire                    arr_alarm_one,
    input wire                    arr_alarm2_valid,
    input wire [`LKB_ALARM_W-1:0] arr_alarm2,
    input wire                    fadd_alarm_valid,
    input wire [`LKB_ALARM_W-1:0] fadd_alarm,
    input wire                    fadd_alarm_one,
    input wire                    resid_alarm_valid,
    input wire [`LKB_ALARM_W-1:0] resid_alarm,
    input wire                    resid_alarm_one,
    input wire                    seq_alarm_valid,
    input wire [`LKB_ALARM_W-1:0] seq_alarm,
    input wire                    mem_alarm_valid,
    input wire [`LKB_ALARM_W-1:0] mem_alarm,
    input wire                    mem_alarm_one,

    // Operations and jobs
    input  wire                  op_issue,
    input  wire [ `LKB_OP_W-1:0] op_desc,
    input  wire                  op_end,
    input  wire                  op_end_chain,
    input  wire                  op_end_ok,
    input  wire                  job_start,
    input  wire                  job_end,
    input  wire [`LKB_TAG_W-1:0] job_tag,
    input  wire                  arr_idle,
    input  wire                  fadd_idle,
    input  wire                  resid_idle,
    output wire                  op_commit,
    output wire                  op_retry,
    output wire                  op_abort,
    output wire                  commit_chain,
    output wire                  retry_one,
    output wire                  dp_flush,
    output wire [    NUM_PE-1:0] retired_mask,

    // Escalation
    input  wire       zeroize_cmd,
    input  wire [7:0] abort_thresh,
    input  wire       sweep_busy,
    output wire       sweep_req,
    output wire       seq_stop,
    output wire       cancel,
    output wire       locked,
    output wire [7:0] abort_count,

    // Error log
    input  wire [            3:0] elog_sel,
    output wire [`LKB_ELOG_W-1:0] elog_data,
    output wire [            4:0] elog_count
);

  localparam AW = `LKB_ALARM_W;
  localparam PW = `LKB_PE_W;
  localparam EW = `LKB_ELOG_W;
  localparam NUM_SRC = 5;
  localparam [`LKB_ASRC_W-1:0] SRC_NONE = `LKB_ASRC_NONE;

  // Alarm record fields
  localparam AL_PE = 32;
  localparam AL_SRC = 38;

  localparam NUM_LOG_IN = NUM_SRC + 2;
  localparam [5:0] FLUSH_LIMIT = 6'd40;
  localparam [1:0] LAST_RETRY = 2'd2;
  localparam [2:0] RETIRE_LIMIT = (NUM_PE - 1 < 4) ? NUM_PE[2:0] - 3'd1 : 3'd4;
  localparam [NUM_PE-1:0] PE_ONE = 1;

  // The longest operation, waiting behind another one, ends well inside this limit
  localparam [11:0] DEAD_LIMIT = 12'd4095;

  // Cycles of a job with no issue, end, commit, retry or alarm before it is aborted
  localparam [12:0] STALL_LIMIT = 13'd8191;

  localparam [2:0] ST_RUN = 3'd0;
  localparam [2:0] ST_FLUSH = 3'd1;
  localparam [2:0] ST_RETRY = 3'd2;
  localparam [2:0] ST_LOCK = 3'd3;
  localparam [2:0] ST_CHAIN = 3'd4;

  // Control state
  reg     [            2:0] state_reg;
  reg     [            2:0] state_next;
  reg     [            5:0] wait_reg;
  reg     [            5:0] wait_next;
  reg                       job_active_reg;
  reg                       job_active_next;
  reg     [            1:0] inflight_reg;
  reg     [            1:0] inflight_next;

  // Issue order, commits held for the older operation, chain flush
  reg                       oldest_reg;
  reg                       oldest_next;
  reg     [            1:0] held_reg;
  reg     [            1:0] held_next;
  reg     [            1:0] alone_reg;
  reg     [            1:0] alone_next;
  reg     [            1:0] reissue_reg;
  reg     [            1:0] reissue_next;
  reg                       drop_chain_reg;
  reg                       drop_chain_next;
  reg                       drop_end_reg;
  reg                       drop_end_next;
  reg     [           11:0] drop_wait_reg;
  reg     [           11:0] drop_wait_next;

  // Progress limit of a job
  reg     [           12:0] stall_reg;
  reg     [           12:0] stall_next;
  reg                       stall_abort_reg;
  reg                       stall_abort_next;

  // Per chain failure count and first alarm of the original attempt
  reg     [            3:0] fail_count_reg;
  reg     [            3:0] fail_count_next;
  reg     [            1:0] orig_pe_src_reg;
  reg     [            1:0] orig_pe_src_next;
  reg     [       2*PW-1:0] orig_pe_reg;
  reg     [       2*PW-1:0] orig_pe_next;

  // Current event: failing chains, first alarm per chain, VERIFY
  reg                       event_open_reg;
  reg                       event_open_next;
  reg                       event_id_reg;
  reg                       event_id_next;
  reg     [            1:0] event_fail_reg;
  reg     [            1:0] event_fail_next;
  reg     [            1:0] event_pe_src_reg;
  reg     [            1:0] event_pe_src_next;
  reg     [       2*PW-1:0] event_pe_reg;
  reg     [       2*PW-1:0] event_pe_next;
  reg                       event_verify_reg;
  reg                       event_verify_next;

  // Retirement, abort count and lock
  reg     [     NUM_PE-1:0] retired_mask_reg;
  reg     [     NUM_PE-1:0] retired_mask_next;
  reg     [            2:0] retired_count_reg;
  reg     [            2:0] retired_count_next;
  reg     [            7:0] abort_count_reg;
  reg     [            7:0] abort_count_next;
  reg                       locked_reg;
  reg                       locked_next;

  // Output pulses
  reg                       op_commit_reg;
  reg                       op_commit_next;
  reg                       op_retry_reg;
  reg                       op_retry_next;
  reg                       op_abort_reg;
  reg                       op_abort_next;
  reg                       commit_chain_reg;
  reg                       commit_chain_next;
  reg                       retry_one_reg;
  reg                       retry_one_next;
  reg                       dp_flush_reg;
  reg                       dp_flush_next;
  reg                       sweep_req_reg;
  reg                       sweep_req_next;
  reg                       seq_stop_reg;
  reg                       seq_stop_next;
  reg                       cancel_reg;
  reg                       cancel_next;

  // Log stage
  reg     [    NUM_SRC-1:0] stage_valid_reg;
  reg     [    NUM_SRC-1:0] stage_valid_next;
  reg     [ NUM_SRC*AW-1:0] stage_alarm_reg;
  reg                       stage_flush_reg;
  reg                       stage_alarm2_valid_reg;
  reg     [         AW-1:0] stage_alarm2_reg;
  reg                       stage_id_reg;
  reg                       stage_extra_reg;
  reg                       stage_extra_next;
  reg     [ `LKB_ACT_W-1:0] stage_extra_action_reg;
  reg     [ `LKB_ACT_W-1:0] stage_extra_action_next;

  // Log patch
  reg                       patch_valid_reg;
  reg                       patch_valid_next;
  reg                       patch_id_reg;
  reg                       patch_fixed_reg;
  reg                       patch_fixed_next;
  reg     [ `LKB_ACT_W-1:0] patch_action_reg;
  reg     [ `LKB_ACT_W-1:0] patch_action_next;
  reg     [            1:0] patch_retire_reg;
  reg     [            1:0] patch_retire_next;
  reg     [       2*PW-1:0] patch_pe_reg;

  // Alarm inputs in priority order
  wire                      end_fail;
  wire                      end_fail_other;
  wire    [    NUM_SRC-1:0] alarm_valid;
  wire    [    NUM_SRC-1:0] alarm_one;
  wire    [ NUM_SRC*AW-1:0] alarm_all;
  wire    [         AW-1:0] end_fail_alarm;
  wire                      alarm_now;
  reg     [            1:0] fail_now;
  reg     [            1:0] hit_pe_src;
  reg     [       2*PW-1:0] hit_pe;
  reg                       verify_now;
  reg     [`LKB_ASRC_W-1:0] source;
  integer                   j;
  integer                   hit_chain;
  integer                   c;

  // Decision
  wire                      issue_chain;
  wire                      all_idle;
  wire                      void_now;
  wire                      decide;
  wire                      timeout;
  wire                      progress;
  wire                      stall_hit;
  wire    [            1:0] over_limit;
  wire    [            1:0] need_retire;
  wire    [     NUM_PE-1:0] pe_onehot0;
  wire    [     NUM_PE-1:0] pe_onehot1;
  wire                      retire_usable;
  wire    [            2:0] retire_total;
  wire                      retire_ok;
  wire                      do_abort;
  wire    [     NUM_PE-1:0] retire_bits;
  wire    [            1:0] retry_set;
  wire    [            7:0] abort_count_inc;
  wire                      lock_hit;
  wire                      resolve;
  wire                      one_now;
  wire                      one_chain;
  wire                      chain_start;
  wire                      chain_stay;
  wire                      chain_plain;
  wire                      chain_decide;
  wire                      end_ok;
  reg     [            1:0] commit_bits;
  reg     [            1:0] keep;

  // Descriptor fields other than the chain are not needed here
  wire                      unused_desc;
  assign unused_desc = &{1'b0, op_desc[`LKB_OP_W-1:`LKB_OP_CHAIN+1], op_desc[`LKB_OP_CHAIN-1:0]};

  // A failed end check with no alarm of its own still counts as a residue failure. The end of
  // the operation that a chain flush drops is not one.
  assign end_fail = (state_reg == ST_RUN) && op_end && !op_end_ok &&
                    inflight_reg[op_end_chain] && !resid_alarm_valid;
  assign end_fail_other = (state_reg == ST_CHAIN) && (op_end_chain != drop_chain_reg) && op_end &&
                          !op_end_ok && inflight_reg[op_end_chain] && !resid_alarm_valid;
  assign end_fail_alarm = {`LKB_ASRC_RES_MUL, op_end_chain, {(AW - `LKB_ASRC_W - 1) {1'b0}}};

  assign alarm_valid = {
    mem_alarm_valid,
    seq_alarm_valid,
    resid_alarm_valid | end_fail | end_fail_other,
    fadd_alarm_valid,
    arr_alarm_valid
  };
  assign alarm_all = {
    mem_alarm, seq_alarm, resid_alarm_valid ? resid_alarm : end_fail_alarm, fadd_alarm, arr_alarm
  };
  assign alarm_now = (state_reg != ST_LOCK) && !zeroize_cmd && (|alarm_valid);

  // Sources that can tie their alarm to the one chain it names
  assign alarm_one = {
    mem_alarm_one, 1'b0, resid_alarm_valid && resid_alarm_one, fadd_alarm_one, arr_alarm_one
  };

  // First alarm of each chain this cycle
  always @* begin
    fail_now   = 2'b00;
    hit_pe_src = 2'b00;
    hit_pe     = {(2 * PW) {1'b0}};
    verify_now = 1'b0;
    source     = `LKB_ASRC_NONE;
    hit_chain  = 0;
    for (j = NUM_SRC - 1; j >= 0; j = j - 1) begin
      if (alarm_valid[j]) begin
        source = alarm_all[j*AW+AL_SRC+:`LKB_ASRC_W];
        hit_chain = alarm_all[j*AW+`LKB_AL_CHAIN] ? 1 : 0;
        fail_now[hit_chain] = 1'b1;
        hit_pe_src[hit_chain] = (source >= `LKB_ASRC_PE_CSA) && (source <= `LKB_ASRC_PE_PASS);
        hit_pe[hit_chain*PW+:PW] = alarm_all[j*AW+AL_PE+:PW];
        if (source == `LKB_ASRC_VERIFY) verify_now = 1'b1;
      end
    end
    if (!alarm_now) begin
      fail_now   = 2'b00;
      verify_now = 1'b0;
    end
  end

  // Every alarm of this cycle names the same one chain
  assign one_now = alarm_now && ((alarm_valid & ~alarm_one) == {NUM_SRC{1'b0}}) &&
                   (fail_now[0] != fail_now[1]) && !verify_now;
  assign one_chain = fail_now[1];

  // A chain flush starts with two operations in flight and ends when the dropped one has
  // reached op_end. More alarms of that chain before then belong to it.
  assign chain_start = (state_reg == ST_RUN) && one_now && !event_open_reg && job_active_reg &&
                       (inflight_reg == 2'b11) && !held_reg[one_chain] &&
                       (reissue_reg == 2'b00) && !void_now;
  assign chain_stay = !alarm_now || (one_now && (one_chain == drop_chain_reg) && !drop_end_reg);
  assign chain_plain = job_active_reg && !event_verify_reg && !(|over_limit) && !(|need_retire);
  assign end_ok = op_end && op_end_ok && inflight_reg[op_end_chain] &&
                  !reissue_reg[op_end_chain] && !fail_now[op_end_chain] &&
                  !((state_reg == ST_CHAIN) && (op_end_chain == drop_chain_reg));

  // A commit due in the same cycle goes first, so that no retry meets a commit
  assign chain_decide = (state_reg == ST_CHAIN) && drop_end_reg && !alarm_now && !void_now &&
                        chain_plain && !end_ok && !held_reg[oldest_reg];

  // Retry policy
  assign issue_chain = op_desc[`LKB_OP_CHAIN];
  assign all_idle = arr_idle && fadd_idle && resid_idle;
  assign void_now = zeroize_cmd || job_start || job_end;
  assign timeout = (wait_reg >= FLUSH_LIMIT) && !all_idle;

  // A job that stops making progress outside a flush is flushed and then aborted
  assign progress = op_issue || op_end || alarm_now || op_commit_reg || op_retry_reg || job_start;
  assign stall_hit = job_active_reg && (stall_reg == STALL_LIMIT);

  // We decide once the datapath is idle and the alarms have stopped, or at the flush limit in
  // any case, so that a stuck alarm cannot hold the decision. Alarms of the deciding cycle then
  // open the next event.
  assign decide = (state_reg == ST_FLUSH) && !op_issue && !void_now &&
                  ((!alarm_now && (event_verify_reg || (all_idle && wait_reg != 6'd0))) ||
                   wait_reg >= FLUSH_LIMIT);

  assign over_limit[0] = event_fail_reg[0] && (fail_count_reg[1:0] >= LAST_RETRY);
  assign over_limit[1] = event_fail_reg[1] && (fail_count_reg[3:2] >= LAST_RETRY);

  // The PE alone decides. A permanent fault that appears in the middle of a pass fails at a later
  // word in the original than in the retry, so the word is not compared.
  assign need_retire[0] = event_fail_reg[0] && fail_count_reg[1:0] == 2'd1 &&
                          orig_pe_reg[0+:PW] == event_pe_reg[0+:PW] &&
                          orig_pe_src_reg[0] && event_pe_src_reg[0];
  assign need_retire[1] = event_fail_reg[1] && fail_count_reg[3:2] == 2'd1 &&
                          orig_pe_reg[PW+:PW] == event_pe_reg[PW+:PW] &&
                          orig_pe_src_reg[1] && event_pe_src_reg[1];

  // A PE number past the array decodes to no bit, so it cannot be retired
  assign pe_onehot0 = PE_ONE << event_pe_reg[0+:PW];
  assign pe_onehot1 = PE_ONE << event_pe_reg[PW+:PW];
  assign retire_usable = (!need_retire[0] || (|(pe_onehot0 & ~retired_mask_reg))) &&
                         (!need_retire[1] || (|(pe_onehot1 & ~retired_mask_reg)));
  assign retire_total = retired_count_reg + {2'b00, need_retire[0]} +
                        {2'b00, need_retire[1] &&
                                !(need_retire[0] && event_pe_reg[0+:PW] == event_pe_reg[PW+:PW])};
  assign retire_ok = retire_usable && (retire_total <= RETIRE_LIMIT);
  assign retire_bits = (need_retire[0] ? pe_onehot0 : {NUM_PE{1'b0}}) |
                       (need_retire[1] ? pe_onehot1 : {NUM_PE{1'b0}});

  assign do_abort = event_verify_reg || timeout || stall_abort_reg || (|over_limit) ||
                    ((|need_retire) && !retire_ok);
  assign retry_set = inflight_reg | event_fail_reg;
  assign abort_count_inc = (abort_count_reg == 8'hFF) ? 8'hFF : abort_count_reg + 8'd1;

  // A threshold of zero behaves like one and locks at the first abort
  assign lock_hit = abort_count_inc >= abort_thresh;

  // Events resolved this cycle give their alarms a new event id
  assign resolve = (decide || chain_decide ||
                    (event_open_reg && (void_now || state_reg == ST_LOCK)));

  always @* begin
    c                       = 0;
    state_next              = state_reg;
    wait_next               = wait_reg;
    job_active_next         = job_active_reg;
    inflight_next           = inflight_reg;
    oldest_next             = oldest_reg;
    held_next               = held_reg;
    alone_next              = alone_reg;
    reissue_next            = reissue_reg;
    drop_chain_next         = drop_chain_reg;
    drop_end_next           = drop_end_reg;
    drop_wait_next          = drop_wait_reg;
    stall_next              = 13'd0;
    stall_abort_next        = stall_abort_reg;
    retry_one_next          = 1'b0;
    commit_bits             = 2'b00;
    keep                    = 2'b00;
    fail_count_next         = fail_count_reg;
    orig_pe_src_next        = orig_pe_src_reg;
    orig_pe_next            = orig_pe_reg;
    retired_mask_next       = retired_mask_reg;
    retired_count_next      = retired_count_reg;
    abort_count_next        = abort_count_reg;
    locked_next             = locked_reg;
    op_commit_next          = 1'b0;
    op_retry_next           = 1'b0;
    op_abort_next           = 1'b0;
    commit_chain_next       = commit_chain_reg;
    dp_flush_next           = 1'b0;
    sweep_req_next          = 1'b0;
    seq_stop_next           = 1'b0;
    cancel_next             = 1'b0;
    stage_extra_next        = 1'b0;
    stage_extra_action_next = `LKB_ACT_FLUSH;
    patch_valid_next        = 1'b0;
    patch_fixed_next        = 1'b1;
    patch_action_next       = `LKB_ACT_FLUSH;
    patch_retire_next       = 2'b00;

    // Event bookkeeping
    event_id_next           = event_id_reg ^ resolve;
    if (resolve) begin
      patch_valid_next  = 1'b1;
      event_open_next   = alarm_now;
      event_fail_next   = fail_now;
      event_pe_src_next = hit_pe_src;
      event_pe_next     = hit_pe;
      event_verify_next = verify_now;
    end else begin
      event_open_next   = event_open_reg || alarm_now;
      event_fail_next   = event_fail_reg | fail_now;
      event_pe_src_next = event_pe_src_reg;
      event_pe_next     = event_pe_reg;
      event_verify_next = event_verify_reg || verify_now;
      for (c = 0; c < 2; c = c + 1) begin
        if (fail_now[c] && !event_fail_reg[c]) begin
          event_pe_src_next[c]    = hit_pe_src[c];
          event_pe_next[c*PW+:PW] = hit_pe[c*PW+:PW];
        end
      end
    end

    // Progress count
    if (job_active_reg && !progress && (state_reg == ST_RUN || state_reg == ST_CHAIN) &&
        (stall_reg != STALL_LIMIT)) begin
      stall_next = stall_reg + 13'd1;
    end

    // Job boundaries
    if (job_start || job_end || sweep_busy) begin
      stall_abort_next = 1'b0;
      job_active_next  = job_start && !sweep_busy;
      inflight_next    = 2'b00;
      held_next        = 2'b00;
      alone_next       = 2'b00;
      reissue_next     = 2'b00;
      fail_count_next  = 4'd0;
      orig_pe_src_next = 2'b00;
    end

    if (op_issue) begin
      inflight_next[issue_chain] = 1'b1;
      reissue_next[issue_chain]  = 1'b0;
    end

    case (state_reg)
      ST_RUN, ST_CHAIN: begin
        if (state_reg == ST_CHAIN) begin
          if (drop_wait_reg != DEAD_LIMIT) drop_wait_next = drop_wait_reg + 12'd1;
          if (op_end && op_end_chain == drop_chain_reg) drop_end_next = 1'b1;
        end

        // Alarms that a chain flush cannot take flush the datapath
        if ((state_reg == ST_RUN) ? (alarm_now || event_open_reg) && !chain_start :
            !chain_stay || drop_wait_reg == DEAD_LIMIT || !job_active_reg ||
            (drop_end_reg && !alarm_now && !chain_plain)) begin
          dp_flush_next = 1'b1;
          wait_next     = 6'd0;
          held_next     = 2'b00;
          alone_next    = 2'b00;
          state_next    = ST_FLUSH;
        end else if (stall_hit) begin
          dp_flush_next           = 1'b1;
          wait_next               = 6'd0;
          held_next               = 2'b00;
          alone_next              = 2'b00;
          stall_abort_next        = 1'b1;
          stage_extra_next        = 1'b1;
          stage_extra_action_next = `LKB_ACT_ABORT;
          state_next              = ST_FLUSH;
        end else begin
          if (chain_start) begin
            drop_chain_next       = one_chain;
            alone_next[one_chain] = 1'b1;
            drop_end_next         = op_end && (op_end_chain == one_chain);
            drop_wait_next        = 12'd0;
            state_next            = ST_CHAIN;
          end

          // Commits in issue order; a younger operation that ends first waits
          if (end_ok) begin
            if (oldest_reg == op_end_chain || !(alone_reg[!op_end_chain] ||
                                                 (chain_start && one_chain != op_end_chain))) begin
              op_commit_next    = 1'b1;
              commit_chain_next = op_end_chain;
            end else begin
              held_next[op_end_chain] = 1'b1;
            end
          end else if (held_reg[oldest_reg]) begin
            op_commit_next        = 1'b1;
            commit_chain_next     = oldest_reg;
            held_next[oldest_reg] = 1'b0;
          end
          if (op_commit_next) begin
            alone_next[commit_chain_next]           = 1'b0;
            commit_bits[commit_chain_next]          = 1'b1;
            inflight_next[commit_chain_next]        = 1'b0;
            fail_count_next[commit_chain_next*2+:2] = 2'd0;
            orig_pe_src_next[commit_chain_next]     = 1'b0;
          end

          // The dropped operation has ended: re-issue it alone
          if (chain_decide) begin
            patch_fixed_next                     = 1'b0;
            state_next                           = ST_RUN;
            op_retry_next                        = 1'b1;
            retry_one_next                       = 1'b1;
            reissue_next[drop_chain_reg]         = 1'b1;
            commit_chain_next                    = drop_chain_reg;
            fail_count_next[drop_chain_reg*2+:2] = fail_count_reg[drop_chain_reg*2+:2] + 2'd1;
            if (fail_count_reg[drop_chain_reg*2+:2] == 2'd0) begin
              orig_pe_src_next[drop_chain_reg]    = event_pe_src_reg[drop_chain_reg];
              orig_pe_next[drop_chain_reg*PW+:PW] = event_pe_reg[drop_chain_reg*PW+:PW];
            end
          end
        end
      end

      ST_FLUSH: begin
        if (wait_reg < FLUSH_LIMIT) wait_next = wait_reg + 6'd1;

        // An issue that may have raced the flush is flushed again
        if (op_issue) begin
          dp_flush_next = 1'b1;
          wait_next     = 6'd0;
        end else if (decide) begin
          state_next   = ST_RUN;
          held_next    = 2'b00;
          alone_next   = 2'b00;
          reissue_next = 2'b00;
          stall_abort_next = 1'b0;
          if (!job_active_reg) begin
            patch_action_next = `LKB_ACT_FLUSH;
            inflight_next     = 2'b00;
          end else if (do_abort) begin
            op_abort_next     = 1'b1;
            commit_chain_next = !event_fail_reg[0] && event_fail_reg[1];
            abort_count_next  = abort_count_inc;
            job_active_next   = 1'b0;
            inflight_next     = 2'b00;
            fail_count_next   = 4'd0;
            orig_pe_src_next  = 2'b00;
            patch_action_next = `LKB_ACT_ABORT;
            if (lock_hit) begin
              locked_next             = 1'b1;
              sweep_req_next          = 1'b1;
              seq_stop_next           = 1'b1;
              cancel_next             = 1'b1;
              stage_extra_next        = 1'b1;
              stage_extra_action_next = `LKB_ACT_LOCK;
              state_next              = ST_LOCK;
            end
          end else begin
            patch_fixed_next   = 1'b0;
            patch_retire_next  = need_retire;
            retired_mask_next  = retired_mask_reg | retire_bits;
            retired_count_next = retire_total;
            inflight_next      = 2'b00;
            for (c = 0; c < 2; c = c + 1) begin
              if (event_fail_reg[c]) begin
                fail_count_next[c*2+:2] = fail_count_reg[c*2+:2] + 2'd1;
                if (fail_count_reg[c*2+:2] == 2'd0) begin
                  orig_pe_src_next[c]    = event_pe_src_reg[c];
                  orig_pe_next[c*PW+:PW] = event_pe_reg[c*PW+:PW];
                end
              end
            end
            if (retry_set != 2'b00) begin
              op_retry_next     = 1'b1;
              commit_chain_next = !retry_set[0];
            end
            if (retry_set == 2'b11) state_next = ST_RETRY;
          end
        end
      end

      // Second retry when both chains were flushed
      ST_RETRY: begin
        op_retry_next     = 1'b1;
        commit_chain_next = 1'b1;
        state_next        = ST_RUN;
      end

      default: begin
        inflight_next = 2'b00;
      end
    endcase

    // Zeroize wins over everything else and is not an abort
    if (zeroize_cmd) begin
      dp_flush_next           = 1'b1;
      sweep_req_next          = 1'b1;
      seq_stop_next           = 1'b1;
      cancel_next             = 1'b1;
      stage_extra_next        = 1'b1;
      stage_extra_action_next = `LKB_ACT_FLUSH;
      op_retry_next           = 1'b0;
      retry_one_next          = 1'b0;
      job_active_next         = 1'b0;
      stall_abort_next        = 1'b0;
      inflight_next           = 2'b00;
      held_next               = 2'b00;
      alone_next              = 2'b00;
      reissue_next            = 2'b00;
      fail_count_next         = 4'd0;
      orig_pe_src_next        = 2'b00;
      event_open_next         = 1'b0;
      event_fail_next         = 2'b00;
      event_verify_next       = 1'b0;
      if (state_reg != ST_LOCK) state_next = ST_RUN;
    end

    // The oldest operation still in flight, or the one issued into an empty datapath
    keep = inflight_reg & ~commit_bits & inflight_next;
    if (keep == 2'b01) oldest_next = 1'b0;
    else if (keep == 2'b10) oldest_next = 1'b1;
    else if (keep == 2'b00 && inflight_next == 2'b01) oldest_next = 1'b0;
    else if (keep == 2'b00 && inflight_next == 2'b10) oldest_next = 1'b1;
  end

  always @* begin
    stage_valid_next = (state_reg != ST_LOCK) ? alarm_valid : {NUM_SRC{1'b0}};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg              <= ST_RUN;
      wait_reg               <= 6'd0;
      job_active_reg         <= 1'b0;
      inflight_reg           <= 2'b00;
      oldest_reg             <= 1'b0;
      held_reg               <= 2'b00;
      alone_reg              <= 2'b00;
      reissue_reg            <= 2'b00;
      drop_chain_reg         <= 1'b0;
      drop_end_reg           <= 1'b0;
      drop_wait_reg          <= 12'd0;
      stall_reg              <= 13'd0;
      stall_abort_reg        <= 1'b0;
      retry_one_reg          <= 1'b0;
      fail_count_reg         <= 4'd0;
      orig_pe_src_reg        <= 2'b00;
      orig_pe_reg            <= {(2 * PW) {1'b0}};
      event_open_reg         <= 1'b0;
      event_id_reg           <= 1'b0;
      event_fail_reg         <= 2'b00;
      event_pe_src_reg       <= 2'b00;
      event_pe_reg           <= {(2 * PW) {1'b0}};
      event_verify_reg       <= 1'b0;
      retired_mask_reg       <= {NUM_PE{1'b0}};
      retired_count_reg      <= 3'd0;
      abort_count_reg        <= 8'd0;
      locked_reg             <= 1'b0;
      op_commit_reg          <= 1'b0;
      op_retry_reg           <= 1'b0;
      op_abort_reg           <= 1'b0;
      commit_chain_reg       <= 1'b0;
      dp_flush_reg           <= 1'b0;
      sweep_req_reg          <= 1'b0;
      seq_stop_reg           <= 1'b0;
      cancel_reg             <= 1'b0;
      stage_valid_reg        <= {NUM_SRC{1'b0}};
      stage_alarm_reg        <= {(NUM_SRC * AW) {1'b0}};
      stage_flush_reg        <= 1'b0;
      stage_alarm2_valid_reg <= 1'b0;
      stage_alarm2_reg       <= {AW{1'b0}};
      stage_id_reg           <= 1'b0;
      stage_extra_reg        <= 1'b0;
      stage_extra_action_reg <= `LKB_ACT_FLUSH;
      patch_valid_reg        <= 1'b0;
      patch_id_reg           <= 1'b0;
      patch_fixed_reg        <= 1'b1;
      patch_action_reg       <= `LKB_ACT_FLUSH;
      patch_retire_reg       <= 2'b00;
      patch_pe_reg           <= {(2 * PW) {1'b0}};
    end else begin
      state_reg              <= state_next;
      wait_reg               <= wait_next;
      job_active_reg         <= job_active_next;
      inflight_reg           <= inflight_next;
      oldest_reg             <= oldest_next;
      held_reg               <= held_next;
      alone_reg              <= alone_next;
      reissue_reg            <= reissue_next;
      drop_chain_reg         <= drop_chain_next;
      drop_end_reg           <= drop_end_next;
      drop_wait_reg          <= drop_wait_next;
      stall_reg              <= stall_next;
      stall_abort_reg        <= stall_abort_next;
      retry_one_reg          <= retry_one_next;
      fail_count_reg         <= fail_count_next;
      orig_pe_src_reg        <= orig_pe_src_next;
      orig_pe_reg            <= orig_pe_next;
      event_open_reg         <= event_open_next;
      event_id_reg           <= event_id_next;
      event_fail_reg         <= event_fail_next;
      event_pe_src_reg       <= event_pe_src_next;
      event_pe_reg           <= event_pe_next;
      event_verify_reg       <= event_verify_next;
      retired_mask_reg       <= retired_mask_next;
      retired_count_reg      <= retired_count_next;
      abort_count_reg        <= abort_count_next;
      locked_reg             <= locked_next;
      op_commit_reg          <= op_commit_next;
      op_retry_reg           <= op_retry_next;
      op_abort_reg           <= op_abort_next;
      commit_chain_reg       <= commit_chain_next;
      dp_flush_reg           <= dp_flush_next;
      sweep_req_reg          <= sweep_req_next;
      seq_stop_reg           <= seq_stop_next;
      cancel_reg             <= cancel_next;
      stage_valid_reg        <= stage_valid_next;
      stage_alarm_reg        <= alarm_all;
      stage_flush_reg        <= zeroize_cmd;
      stage_alarm2_valid_reg <= arr_alarm2_valid && arr_alarm_valid && (state_reg != ST_LOCK);
      stage_alarm2_reg       <= arr_alarm2;
      stage_id_reg           <= event_id_next;
      stage_extra_reg        <= stage_extra_next;
      stage_extra_action_reg <= stage_extra_action_next;
      patch_valid_reg        <= patch_valid_next;
      patch_id_reg           <= event_id_reg;
      patch_fixed_reg        <= patch_fixed_next;
      patch_action_reg       <= patch_action_next;
      patch_retire_reg       <= patch_retire_next;
      patch_pe_reg           <= event_pe_reg;
    end
  end

  assign op_commit    = op_commit_reg;
  assign op_retry     = op_retry_reg;
  assign op_abort     = op_abort_reg;
  assign commit_chain = commit_chain_reg;
  assign retry_one    = retry_one_reg;
  assign dp_flush     = dp_flush_reg;
  assign retired_mask = retired_mask_reg;
  assign sweep_req    = sweep_req_reg;
  assign seq_stop     = seq_stop_reg;
  assign cancel       = cancel_reg;
  assign locked       = locked_reg;
  assign abort_count  = abort_count_reg;

  // Log entries from the stage in log order: the array's record, its record of the other chain,
  // then the other sources, the extra entry (LOCK or FLUSH) being the newest
  localparam NUM_REC = NUM_SRC + 1;

  wire [NUM_LOG_IN-1:0] log_valid;
  wire [NUM_LOG_IN*EW-1:0] log_entry;
  wire [NUM_LOG_IN-1:0] log_pending;
  wire [NUM_REC*AW-1:0] log_rec = {
    stage_alarm_reg[NUM_SRC*AW-1:AW], stage_alarm2_reg, stage_alarm_reg[AW-1:0]
  };
  wire [NUM_REC-1:0] log_rec_valid = {
    stage_valid_reg[NUM_SRC-1:1], stage_alarm2_valid_reg, stage_valid_reg[0]
  };

  genvar g;
  generate
    for (g = 0; g < NUM_REC; g = g + 1) begin : g_log_in
      wire [AW-1:0] rec = log_rec[g*AW+:AW];
      assign log_entry[g*EW+:EW] = {
        job_tag,
        rec[`LKB_AL_DETAIL],
        3'b000,
        rec[`LKB_AL_ITER],
        rec[`LKB_AL_WORD],
        rec[`LKB_AL_PE],
        rec[`LKB_AL_CHAIN],
        stage_flush_reg ? `LKB_ACT_FLUSH : 3'd0,
        rec[`LKB_AL_SRC]
      };
      assign log_valid[g] = log_rec_valid[g];
      assign log_pending[g] = !stage_flush_reg;
    end
  endgenerate

  assign log_entry[NUM_REC*EW+:EW] = {job_tag, 41'd0, stage_extra_action_reg, SRC_NONE};
  assign log_valid[NUM_REC] = stage_extra_reg;
  assign log_pending[NUM_REC] = 1'b0;

  lkb_elog #(
      .NUM_IN(NUM_LOG_IN)
  ) u_elog (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (log_valid),
      .in_entry    (log_entry),
      .in_pending  (log_pending),
      .in_id       (stage_id_reg),
      .patch_valid (patch_valid_reg),
      .patch_id    (patch_id_reg),
      .patch_fixed (patch_fixed_reg),
      .patch_action(patch_action_reg),
      .patch_retire(patch_retire_reg),
      .patch_pe    (patch_pe_reg),
      .elog_sel    (elog_sel),
      .elog_data   (elog_data),
      .elog_count  (elog_count)
  );

endmodule
