// Fault injection into lkb_top by hierarchical deposit, bound into the testbench top

`include "lkb_defs.vh"

module lkb_fault_inject (
    input logic clk
);
  import lkb_tb_pkg::*;

  // Engine events
  wire op_issue = lkb_tb_top.dut.op_issue;
  wire [`LKB_OP_W-1:0] op_desc = lkb_tb_top.dut.op_desc;
  wire tags_clear = lkb_tb_top.dut.tags_clear;
  wire op_retry = lkb_tb_top.dut.op_retry;
  wire cpl_valid = lkb_tb_top.dut.cpl_valid;
  wire seq_e_valid = lkb_tb_top.dut.rd_valid[`LKB_RD_SEQ_E];
  wire op_commit = lkb_tb_top.dut.op_commit;
  wire commit_chain = lkb_tb_top.dut.commit_chain;
  wire op_abort = lkb_tb_top.dut.op_abort;
  wire dp_flush = lkb_tb_top.dut.dp_flush;
  wire wr_req = lkb_tb_top.dut.wr_req;
  wire fadd_done = lkb_tb_top.dut.fadd_done;
  wire fix_on = |lkb_tb_top.dut.u_mmarray.sc_fix_on;

  // Operations issued and not yet committed, per chain (1 for a multiplication)
  bit pending_mm[2][$];

  function automatic int mm_in_flight();
    int count = 0;
    for (int chain = 0; chain < 2; chain++)
    foreach (pending_mm[chain][i]) count += pending_mm[chain][i];
    return count;
  endfunction

  // Issue trace of the running job with its timing, and completions
  always @(posedge clk) begin
    if (tags_clear) begin
      lkb_fault_ctl::trace.delete();
      lkb_fault_ctl::issue_cycle.delete();
      lkb_fault_ctl::commit_cycle.delete();
      lkb_fault_ctl::commit_chain.delete();
      lkb_fault_ctl::mm_overlap = 0;
      lkb_fault_ctl::mm_inflight_max = 0;
    end
    if (tags_clear || dp_flush || op_abort) begin
      pending_mm[0].delete();
      pending_mm[1].delete();
    end
    if (op_commit) begin
      lkb_fault_ctl::commit_cycle.push_back(lkb_tb_top.ctl.cycle);
      lkb_fault_ctl::commit_chain.push_back(commit_chain);
      if (pending_mm[commit_chain].size() != 0) void'(pending_mm[commit_chain].pop_front());
    end
    if (op_issue) begin
      bit is_mm = op_desc[`LKB_OP_CODE] == `LKB_OP_MM;
      lkb_fault_ctl::trace.push_back(op_desc);
      lkb_fault_ctl::issue_cycle.push_back(lkb_tb_top.ctl.cycle);
      if (is_mm && mm_in_flight() != 0) lkb_fault_ctl::mm_overlap++;
      pending_mm[op_desc[`LKB_OP_CHAIN]].push_back(is_mm);
      if (mm_in_flight() > lkb_fault_ctl::mm_inflight_max)
        lkb_fault_ctl::mm_inflight_max = mm_in_flight();
    end
    if (cpl_valid) lkb_fault_ctl::completions++;
  end

  // One issue with its len_b field forced, seen by every unit that snoops the issue
  logic [`LKB_OP_W-1:0] forced_desc;
  initial begin
    forever begin
      @(negedge clk);
      if (!lkb_fault_ctl::force_len_b || lkb_fault_ctl::len_b_forced || !op_issue) continue;
      if (lkb_fault_ctl::trace.size() != lkb_fault_ctl::at_issue) continue;
      forced_desc = op_desc;
      forced_desc[`LKB_OP_LEN_B] = lkb_fault_ctl::len_b_value;
      force lkb_tb_top.dut.op_desc = forced_desc;
      lkb_fault_ctl::len_b_forced = 1;
      lkb_fault_ctl::fired_cycle = lkb_tb_top.ctl.cycle;
      lkb_fault_ctl::fired = 1;
      @(negedge clk);
      release lkb_tb_top.dut.op_desc;
    end
  end

  // Whether a flip of this target can still change something now
  function automatic bit live(lkb_fault_target target);
    case (target.kind)
      FI_PE_LINK: begin
        case (target.pe)
          0: return lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.link_valid_reg;
          1: return lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.link_valid_reg;
          2: return lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.link_valid_reg;
          default: return lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.link_valid_reg;
        endcase
      end
      FI_FIX_WORD: return |lkb_tb_top.dut.u_mmarray.sc_fix_on;
      FI_ARR_ITER:
      return lkb_tb_top.dut.u_mmarray.g_sched[0].u_sched.run &&
          !lkb_tb_top.dut.u_mmarray.g_sched[0].u_sched.iter_reg[0] &&
          lkb_tb_top.dut.u_mmarray.g_sched[0].u_sched.iter_reg + 8'd1 < lkb_tb_top.dut.u_mmarray.g_sched[0].u_sched.iters_reg;
      FI_BANK_WE: return writing_bank() >= 0 && bank_write(writing_bank()) [target.index];
      FI_BANK_ROW: return writing_bank() >= 0;
      FI_BANK_DATA:
      return wr_req && (lkb_fault_ctl::bank_filter < 0 ||
                        int'(lkb_tb_top.dut.wr_bank) == lkb_fault_ctl::bank_filter) &&
          lkb_tb_top.dut.wr_side[target.index/`LKB_WORD_W];
      FI_FADD_DST, FI_FADD_PEND_DST: return wr_req;
      // The write register of the copy is live a cycle ahead of the held write
      FI_FADD_WDATA: return lkb_tb_top.dut.u_fadd.main_wr_req;
      FI_FADD_HOLD_DATA:
      return lkb_tb_top.dut.u_fadd.hold_req_reg &&
          (target.pe < 0 || int'(lkb_tb_top.dut.u_fadd.hold_bank_reg) == target.pe);
      FI_FADD_FLAG_EQ: return fadd_done;
      FI_FADD_GE: return lkb_tb_top.dut.u_fadd.u_core_main.pass_reg;
      // S_ISSUE, the prepared operation waiting for its issue
      FI_SEQ_DESC: return lkb_tb_top.dut.u_seq.state_reg == 7'b1001100;
      FI_SEQ_VERI: return lkb_tb_top.dut.u_seq.inflight_reg != 2'd0;
      FI_SEQ_EQ: return lkb_tb_top.dut.u_seq.eq_reg && lkb_tb_top.dut.u_seq.fl_veri_reg[0];
      // S_IDLE, S_CHK and S_OPEN of lkb_seq
      FI_SEQ_STATE: begin
        case (target.pe)
          0: return lkb_tb_top.dut.u_seq.state_reg == 7'b1101001;
          1: return lkb_tb_top.dut.u_seq.state_reg == 7'b0101010;
          default: return lkb_tb_top.dut.u_seq.state_reg == 7'b1011010;
        endcase
      end
      // ST_FLUSH of lkb_fmgr, after an alarm and before its retry
      FI_SEQ_CKPT: return lkb_tb_top.dut.u_fmgr.state_reg == 3'd1;
      // ST_RUN of the scheduler of chain 0
      FI_SCHED_STATE: return lkb_tb_top.dut.u_mmarray.g_sched[0].u_sched.state_reg == 2'd2;
      FI_SEQ_EXP_INDEX:
      return lkb_tb_top.dut.u_seq.u_step.u_exp.busy &&
          lkb_tb_top.dut.u_seq.u_step.u_exp.issued_reg == 3'd0;
      FI_FEED_B: return lkb_tb_top.dut.u_mmarray.u_ring.feed_valid_reg;
      FI_RES_WORD: return lkb_tb_top.dut.u_mmarray.u_stream.res_valid_reg;
      FI_RING_WORD: return lkb_tb_top.dut.u_mmarray.u_ring.ring_count_reg != 0;
      FI_STREAM_ROW: return lkb_tb_top.dut.u_resid.g_stream[`LKB_RD_ARR_B].u_stream.s1_valid;
      FI_MD_READ: begin
        if (target.pe == 0)
          return lkb_tb_top.dut.u_opmem.g_bank[`LKB_BANK_MD].array_decode_reg &&
              lkb_tb_top.dut.u_opmem.g_bank[`LKB_BANK_MD].u_bank.check_decode_reg[0];
        else
          return lkb_tb_top.dut.u_opmem.g_bank[`LKB_BANK_MD].array_decode_reg &&
              lkb_tb_top.dut.u_opmem.g_bank[`LKB_BANK_MD].u_bank.check_decode_reg[1];
      end
      FI_PE_QF, FI_PE_LINK0, FI_PE_VALID, FI_PE_EMIT_WORDS, FI_PE_WORDS:
      return local_pe(target) >= 0;
      FI_PE_FIX_PREV, FI_PE_FIX_IN: begin
        case (target.pe)
          0: return lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.fix_on;
          1: return lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.fix_on;
          2: return lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.fix_on;
          default: return lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.fix_on;
        endcase
      end
      default: return 1;
    endcase
  endfunction

  // Value of one bit of a target before the flip
  function automatic bit peek(lkb_fault_target target);
    int b = target.index;
    case (target.kind)
      FI_PE_LINK: begin
        case (target.pe)
          0: return lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.link_sum_reg[b];
          1: return lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.link_sum_reg[b];
          2: return lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.link_sum_reg[b];
          default: return lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.link_sum_reg[b];
        endcase
      end
      FI_PE_A: begin
        case (target.pe)
          0: return lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.a_reg[b];
          1: return lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.a_reg[b];
          2: return lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.a_reg[b];
          default: return lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.a_reg[b];
        endcase
      end
      FI_PE_B: begin
        case (target.pe)
          0: return lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.op1_b_reg[b];
          1: return lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.op1_b_reg[b];
          2: return lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.op1_b_reg[b];
          default: return lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.op1_b_reg[b];
        endcase
      end
      FI_FIX_WORD: return lkb_tb_top.dut.u_mmarray.u_ring.fix_word_reg[b];
      FI_ARR_ITER: return lkb_tb_top.dut.u_mmarray.g_sched[0].u_sched.iter_reg[b];
      FI_FADD_CARRY: return lkb_tb_top.dut.u_fadd.u_core_main.u_lane_main.carry_reg;
      FI_FADD_A_ROW: return lkb_tb_top.dut.u_fadd.u_core_main.u_read.a_row_reg[b];
      FI_FADD_DST: return lkb_tb_top.dut.u_fadd.u_core_main.dst_reg[b];
      FI_FADD_PEND_DST: return lkb_tb_top.dut.u_fadd.u_core_main.u_pend.pend_dst_reg[target.pe][b];
      FI_SEQ_EA: begin
        if (target.pe < 3) return lkb_tb_top.dut.u_seq.u_step.u_win_a.row_reg[target.pe][b];
        else return lkb_tb_top.dut.u_seq.u_step.u_win_b.row_reg[target.pe-3][b];
      end
      FI_SEQ_TAB: return lkb_tb_top.dut.u_seq.u_step.tab_reg[b];
      FI_SEQ_FRAME: begin
        case (target.pe)
          0: return lkb_tb_top.dut.u_seq.u_step.ret_reg[b];
          1: return lkb_tb_top.dut.u_seq.u_step.sctx_reg[b];
          2: return lkb_tb_top.dut.u_seq.u_step.acc0_reg[b];
          3: return lkb_tb_top.dut.u_seq.u_step.acc1_reg[b];
          4: return lkb_tb_top.dut.u_seq.u_step.wmode_reg[b];
          default: return lkb_tb_top.dut.u_seq.u_step.wact_reg;
        endcase
      end
      FI_SEQ_FRAME_COPY: return lkb_tb_top.dut.u_seq.u_step.u_frame_mirror.copy_b_reg[b];
      FI_SEQ_JOB: return lkb_tb_top.dut.u_seq.u_hold_job.code_reg[b];
      FI_SEQ_JOB_COPY: return lkb_tb_top.dut.u_seq.u_job_mirror.copy_b_reg[b];
      FI_SEQ_DESC: return lkb_tb_top.dut.u_seq.desc_reg[b];
      FI_SEQ_VERI: return lkb_tb_top.dut.u_seq.fl_veri_reg[b];
      FI_SEQ_EQ: return lkb_tb_top.dut.u_seq.eq_reg;
      FI_SEQ_STATE: return lkb_tb_top.dut.u_seq.state_reg[b];
      FI_SEQ_CKPT: begin
        if (target.pe == 0) return lkb_tb_top.dut.u_seq.u_step.ck0_par_reg;
        else return lkb_tb_top.dut.u_seq.u_step.ck0_reg[b];
      end
      FI_SCHED_STATE: return lkb_tb_top.dut.u_mmarray.g_sched[0].u_sched.state_reg[b];
      FI_SEQ_EXP_INDEX: begin
        if (target.pe == 0) return lkb_tb_top.dut.u_seq.u_step.u_exp.index_reg[b];
        else return lkb_tb_top.dut.u_seq.u_step.u_exp.index_b_reg[b];
      end
      FI_SEQ_LEN: begin
        case (target.pe)
          0: return lkb_tb_top.dut.u_seq.u_len.u_hold_words.code_reg[19+b];
          1: return lkb_tb_top.dut.u_seq.u_len.u_hold_words.code_reg[32+b];
          2: return lkb_tb_top.dut.u_seq.u_len.u_hold_words.code_reg[b];
          default: return lkb_tb_top.dut.u_seq.u_len.u_hold_words.code_reg[11+b];
        endcase
      end
      FI_TAG_CODE: return lkb_tb_top.dut.u_resid.u_tags.code_reg[b];
      FI_TAG_VALID: return lkb_tb_top.dut.u_resid.u_tags.valid_reg[b];
      FI_FADD_WDATA: return lkb_tb_top.dut.u_fadd.u_core_main.u_out.wr_data_reg[b];
      FI_FADD_HOLD_DATA: return lkb_tb_top.dut.u_fadd.hold_data_reg[b];
      FI_FADD_FLAG_EQ: return lkb_tb_top.dut.u_fadd.u_core_main.u_flags.flag_eq_reg;
      FI_FADD_OPC: return lkb_tb_top.dut.u_fadd.u_core_main.opc_reg[b];
      FI_FADD_GE: return lkb_tb_top.dut.u_fadd.u_core_main.u_flags.ge_reg;
      FI_FADD_PHASE: return lkb_tb_top.dut.u_fadd.u_core_main.phase_reg;
      FI_PE_FIX_PREV, FI_PE_FIX_IN: begin
        case (target.pe)
          0: return lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.fix_prev_reg[b];
          1: return lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.fix_prev_reg[b];
          2: return lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.fix_prev_reg[b];
          default: return lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.fix_prev_reg[b];
        endcase
      end
      FI_PE_QF, FI_PE_LINK0, FI_PE_VALID, FI_PE_EMIT_WORDS, FI_PE_WORDS:
      return local_peek(target, local_pe(target));
      FI_BANK_WE: return writing_bank() >= 0 && bank_write(writing_bank()) [b];
      FI_BANK_ROW: return writing_bank() >= 0 && bank_row(writing_bank()) [b];
      FI_FEED_B: return lkb_tb_top.dut.u_mmarray.u_ring.feed_b_reg[b];
      FI_RES_WORD: return lkb_tb_top.dut.u_mmarray.u_stream.res_word_reg[b];
      FI_RING_WORD: return lkb_tb_top.dut.u_mmarray.u_ring.ring_head_reg[b];
      FI_MASK_COPY: begin
        if (target.pe == 0) return lkb_tb_top.dut.u_arr_mask.copy_reg[b];
        else return lkb_tb_top.dut.u_regs_mask.copy_reg[b];
      end
      FI_STREAM_ROW:
      return lkb_tb_top.dut.u_resid.g_stream[`LKB_RD_ARR_B].u_stream.s1_word0[b];
      FI_MD_READ: begin
        if (target.pe == 0)
          return lkb_tb_top.dut.u_opmem.g_bank[`LKB_BANK_MD].u_bank.g_word[0].u_ram.u_macro.rd_out[b];
        else
          return lkb_tb_top.dut.u_opmem.g_bank[`LKB_BANK_MD].u_bank.g_word[1].u_ram.u_macro.rd_out[b];
      end
      default: return 0;
    endcase
  endfunction

  // Deposit one bit; nonblocking, so that the design's own update of the same
  // register in this cycle cannot be reordered behind it
  task automatic poke(lkb_fault_target target, bit value);
    int b = target.index;
    case (target.kind)
      FI_PE_LINK: begin
        case (target.pe)
          0: lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.link_sum_reg[b] <= value;
          1: lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.link_sum_reg[b] <= value;
          2: lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.link_sum_reg[b] <= value;
          default: lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.link_sum_reg[b] <= value;
        endcase
      end
      FI_PE_A: begin
        case (target.pe)
          0: lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.a_reg[b] <= value;
          1: lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.a_reg[b] <= value;
          2: lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.a_reg[b] <= value;
          default: lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.a_reg[b] <= value;
        endcase
      end
      FI_PE_B: begin
        case (target.pe)
          0: lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.op1_b_reg[b] <= value;
          1: lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.op1_b_reg[b] <= value;
          2: lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.op1_b_reg[b] <= value;
          default: lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.op1_b_reg[b] <= value;
        endcase
      end
      FI_FIX_WORD: lkb_tb_top.dut.u_mmarray.u_ring.fix_word_reg[b] <= value;
      FI_ARR_ITER: begin
        lkb_tb_top.dut.u_mmarray.g_sched[0].u_sched.iter_reg[b] <= value;
      end
      FI_FADD_CARRY: lkb_tb_top.dut.u_fadd.u_core_main.u_lane_main.carry_reg <= value;
      FI_FADD_A_ROW: lkb_tb_top.dut.u_fadd.u_core_main.u_read.a_row_reg[b] <= value;
      FI_FADD_DST: lkb_tb_top.dut.u_fadd.u_core_main.dst_reg[b] <= value;
      FI_FADD_PEND_DST: lkb_tb_top.dut.u_fadd.u_core_main.u_pend.pend_dst_reg[target.pe][b] <= value;
      FI_SEQ_EA: begin
        if (target.pe < 3) lkb_tb_top.dut.u_seq.u_step.u_win_a.row_reg[target.pe][b] <= value;
        else lkb_tb_top.dut.u_seq.u_step.u_win_b.row_reg[target.pe-3][b] <= value;
      end
      FI_SEQ_TAB: lkb_tb_top.dut.u_seq.u_step.tab_reg[b] <= value;
      FI_SEQ_FRAME: begin
        case (target.pe)
          0: lkb_tb_top.dut.u_seq.u_step.ret_reg[b] <= value;
          1: lkb_tb_top.dut.u_seq.u_step.sctx_reg[b] <= value;
          2: lkb_tb_top.dut.u_seq.u_step.acc0_reg[b] <= value;
          3: lkb_tb_top.dut.u_seq.u_step.acc1_reg[b] <= value;
          4: lkb_tb_top.dut.u_seq.u_step.wmode_reg[b] <= value;
          default: lkb_tb_top.dut.u_seq.u_step.wact_reg <= value;
        endcase
      end
      FI_SEQ_FRAME_COPY: lkb_tb_top.dut.u_seq.u_step.u_frame_mirror.copy_b_reg[b] <= value;
      FI_SEQ_JOB: lkb_tb_top.dut.u_seq.u_hold_job.code_reg[b] <= value;
      FI_SEQ_JOB_COPY: lkb_tb_top.dut.u_seq.u_job_mirror.copy_b_reg[b] <= value;
      FI_SEQ_DESC: lkb_tb_top.dut.u_seq.desc_reg[b] <= value;
      FI_SEQ_VERI: lkb_tb_top.dut.u_seq.fl_veri_reg[b] <= value;
      FI_SEQ_EQ: lkb_tb_top.dut.u_seq.eq_reg <= value;
      FI_SEQ_STATE: lkb_tb_top.dut.u_seq.state_reg[b] <= value;
      FI_SEQ_CKPT: begin
        if (target.pe == 0) lkb_tb_top.dut.u_seq.u_step.ck0_par_reg <= value;
        else lkb_tb_top.dut.u_seq.u_step.ck0_reg[b] <= value;
      end
      FI_SCHED_STATE: lkb_tb_top.dut.u_mmarray.g_sched[0].u_sched.state_reg[b] <= value;
      FI_SEQ_EXP_INDEX: begin
        if (target.pe == 0) lkb_tb_top.dut.u_seq.u_step.u_exp.index_reg[b] <= value;
        else lkb_tb_top.dut.u_seq.u_step.u_exp.index_b_reg[b] <= value;
      end
      FI_SEQ_LEN: begin
        case (target.pe)
          0: lkb_tb_top.dut.u_seq.u_len.u_hold_words.code_reg[19+b] <= value;
          1: lkb_tb_top.dut.u_seq.u_len.u_hold_words.code_reg[32+b] <= value;
          2: lkb_tb_top.dut.u_seq.u_len.u_hold_words.code_reg[b] <= value;
          default: lkb_tb_top.dut.u_seq.u_len.u_hold_words.code_reg[11+b] <= value;
        endcase
      end
      FI_TAG_CODE: lkb_tb_top.dut.u_resid.u_tags.code_reg[b] <= value;
      FI_TAG_VALID: lkb_tb_top.dut.u_resid.u_tags.valid_reg[b] <= value;
      FI_FADD_WDATA: lkb_tb_top.dut.u_fadd.u_core_main.u_out.wr_data_reg[b] <= value;
      FI_FADD_HOLD_DATA: lkb_tb_top.dut.u_fadd.hold_data_reg[b] <= value;
      FI_FADD_FLAG_EQ: lkb_tb_top.dut.u_fadd.u_core_main.u_flags.flag_eq_reg <= value;
      FI_FADD_OPC: lkb_tb_top.dut.u_fadd.u_core_main.opc_reg[b] <= value;
      FI_FADD_GE: lkb_tb_top.dut.u_fadd.u_core_main.u_flags.ge_reg <= value;
      FI_FADD_PHASE: lkb_tb_top.dut.u_fadd.u_core_main.phase_reg <= value;
      FI_PE_FIX_PREV: poke_fix_prev(target, value);
      FI_PE_FIX_IN: begin
        case (target.pe)
          0: lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.fix_prev_reg[b] <= value;
          1: lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.fix_prev_reg[b] <= value;
          2: lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.fix_prev_reg[b] <= value;
          default: lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.fix_prev_reg[b] <= value;
        endcase
      end
      FI_FEED_B: lkb_tb_top.dut.u_mmarray.u_ring.feed_b_reg[b] <= value;
      FI_RES_WORD: lkb_tb_top.dut.u_mmarray.u_stream.res_word_reg[b] <= value;
      FI_RING_WORD: lkb_tb_top.dut.u_mmarray.u_ring.ring_head_reg[b] <= value;
      FI_MASK_COPY: begin
        if (target.pe == 0) lkb_tb_top.dut.u_arr_mask.copy_reg[b] <= value;
        else lkb_tb_top.dut.u_regs_mask.copy_reg[b] <= value;
      end
      FI_STREAM_ROW: lkb_tb_top.dut.u_resid.g_stream[`LKB_RD_ARR_B].u_stream.s1_word0[b] <= value;
      FI_MD_READ: begin
        if (target.pe == 0) begin
          lkb_tb_top.dut.u_opmem.g_bank[`LKB_BANK_MD].u_bank.g_word[0].u_ram.u_macro.rd_out[b] <=
              value;
          lkb_tb_top.dut.u_opmem.g_bank[`LKB_BANK_MD].u_bank.g_word[0].u_ram.u_macro.rd_out[b+1] <=
              !lkb_tb_top.dut.u_opmem.g_bank[`LKB_BANK_MD].u_bank.g_word[0].u_ram.u_macro.rd_out[b+1];
        end else begin
          lkb_tb_top.dut.u_opmem.g_bank[`LKB_BANK_MD].u_bank.g_word[1].u_ram.u_macro.rd_out[b] <=
              value;
          lkb_tb_top.dut.u_opmem.g_bank[`LKB_BANK_MD].u_bank.g_word[1].u_ram.u_macro.rd_out[b+1] <=
              !lkb_tb_top.dut.u_opmem.g_bank[`LKB_BANK_MD].u_bank.g_word[1].u_ram.u_macro.rd_out[b+1];
        end
      end
      FI_PE_QF, FI_PE_LINK0, FI_PE_VALID, FI_PE_EMIT_WORDS, FI_PE_WORDS: local_poke(target, value);
      FI_BANK_WE, FI_BANK_ROW: poke_bank(target, value);
      FI_BANK_DATA: poke_bank_data(target);
      default: ;
    endcase
  endtask

  // PE-local registers: the fix-pass quotient, the valid flags, the word counts of the control,
  // and link word 0 as the next PE takes it. A target with pe -1 hits the first PE where it is
  // live, and lkb_fault_ctl::hit_pe records the PE that was hit.
  `define LKB_FI_PE(k) lkb_tb_top.dut.u_mmarray.g_pe[k].u_pe

  // Live phase of each PE: 0 a normal pass runs, 1 a fix pass runs, 2 the fix-pass quotient is
  // out, 3 a normal pass starts and takes link word 0
  function automatic bit [3:0] pe_phases(int pe);
    case (pe)
      0:
      return {
        `LKB_FI_PE(0).normal_start && `LKB_FI_PE(0).s_link_first,
        `LKB_FI_PE(0).qf_valid_reg,
        `LKB_FI_PE(0).fix_on,
        `LKB_FI_PE(0).acc_on
      };
      1:
      return {
        `LKB_FI_PE(1).normal_start && `LKB_FI_PE(1).s_link_first,
        `LKB_FI_PE(1).qf_valid_reg,
        `LKB_FI_PE(1).fix_on,
        `LKB_FI_PE(1).acc_on
      };
      2:
      return {
        `LKB_FI_PE(2).normal_start && `LKB_FI_PE(2).s_link_first,
        `LKB_FI_PE(2).qf_valid_reg,
        `LKB_FI_PE(2).fix_on,
        `LKB_FI_PE(2).acc_on
      };
      default:
      return {
        `LKB_FI_PE(3).normal_start && `LKB_FI_PE(3).s_link_first,
        `LKB_FI_PE(3).qf_valid_reg,
        `LKB_FI_PE(3).fix_on,
        `LKB_FI_PE(3).acc_on
      };
    endcase
  endfunction

  // Valid flag index: 0 link valid, 1 link first, 2 and 3 operand valid of the two stages,
  // 4 result valid, 5 quotient valid, 6 fix-pass quotient valid (live in a fix pass)
  function automatic int local_phase(lkb_fault_target target);
    case (target.kind)
      FI_PE_QF: return 2;
      FI_PE_LINK0: return 3;
      FI_PE_VALID: return target.index == 6 ? 1 : 0;
      default: return 0;
    endcase
  endfunction

  function automatic int local_pe(lkb_fault_target target);
    int phase = local_phase(target);
    if (target.pe >= 0) return pe_phases(target.pe) [phase] ? target.pe : -1;
    for (int pe = 0; pe < 4; pe++) if (pe_phases(pe) [phase]) return pe;
    return -1;
  endfunction

  function automatic bit [6:0] pe_flags(int pe);
    case (pe)
      0:
      return {
        `LKB_FI_PE(0).qf_valid_reg,
        `LKB_FI_PE(0).q_valid_reg,
        `LKB_FI_PE(0).emit_valid_reg,
        `LKB_FI_PE(0).op2_valid_reg,
        `LKB_FI_PE(0).op1_valid_reg,
        `LKB_FI_PE(0).link_first_reg,
        `LKB_FI_PE(0).link_valid_reg
      };
      1:
      return {
        `LKB_FI_PE(1).qf_valid_reg,
        `LKB_FI_PE(1).q_valid_reg,
        `LKB_FI_PE(1).emit_valid_reg,
        `LKB_FI_PE(1).op2_valid_reg,
        `LKB_FI_PE(1).op1_valid_reg,
        `LKB_FI_PE(1).link_first_reg,
        `LKB_FI_PE(1).link_valid_reg
      };
      2:
      return {
        `LKB_FI_PE(2).qf_valid_reg,
        `LKB_FI_PE(2).q_valid_reg,
        `LKB_FI_PE(2).emit_valid_reg,
        `LKB_FI_PE(2).op2_valid_reg,
        `LKB_FI_PE(2).op1_valid_reg,
        `LKB_FI_PE(2).link_first_reg,
        `LKB_FI_PE(2).link_valid_reg
      };
      default:
      return {
        `LKB_FI_PE(3).qf_valid_reg,
        `LKB_FI_PE(3).q_valid_reg,
        `LKB_FI_PE(3).emit_valid_reg,
        `LKB_FI_PE(3).op2_valid_reg,
        `LKB_FI_PE(3).op1_valid_reg,
        `LKB_FI_PE(3).link_first_reg,
        `LKB_FI_PE(3).link_valid_reg
      };
    endcase
  endfunction

  function automatic bit local_peek(lkb_fault_target target, int pe);
    int b = target.index;
    case (target.kind)
      FI_PE_VALID: return pe_flags(pe) [b];
      FI_PE_QF: begin
        case (pe)
          0: return `LKB_FI_PE(0).qf_data_reg[b];
          1: return `LKB_FI_PE(1).qf_data_reg[b];
          2: return `LKB_FI_PE(2).qf_data_reg[b];
          default: return `LKB_FI_PE(3).qf_data_reg[b];
        endcase
      end
      FI_PE_LINK0: begin
        case (pe)
          0: return `LKB_FI_PE(0).s_link_sum[b];
          1: return `LKB_FI_PE(1).s_link_sum[b];
          2: return `LKB_FI_PE(2).s_link_sum[b];
          default: return `LKB_FI_PE(3).s_link_sum[b];
        endcase
      end
      FI_PE_EMIT_WORDS: begin
        case (pe)
          0: return `LKB_FI_PE(0).u_ctl.emit_words_reg[b];
          1: return `LKB_FI_PE(1).u_ctl.emit_words_reg[b];
          2: return `LKB_FI_PE(2).u_ctl.emit_words_reg[b];
          default: return `LKB_FI_PE(3).u_ctl.emit_words_reg[b];
        endcase
      end
      default: begin
        case (pe)
          0: return `LKB_FI_PE(0).u_ctl.words_reg[b];
          1: return `LKB_FI_PE(1).u_ctl.words_reg[b];
          2: return `LKB_FI_PE(2).u_ctl.words_reg[b];
          default: return `LKB_FI_PE(3).u_ctl.words_reg[b];
        endcase
      end
    endcase
  endfunction

  task automatic local_poke(lkb_fault_target target, bit value);
    int pe = target.pe >= 0 ? target.pe : local_pe(target);
    if (pe < 0) return;
    lkb_fault_ctl::hit_pe = pe;
    case (target.kind)
      FI_PE_VALID: poke_flag(pe, target.index, value);
      FI_PE_LINK0: poke_link0(pe, target.index, value);
      default: poke_word(target.kind, pe, target.index, value);
    endcase
  endtask

  task automatic poke_flag(int pe, int index, bit value);
    case (pe)
      0: begin
        case (index)
          0: `LKB_FI_PE(0).link_valid_reg <= value;
          1: `LKB_FI_PE(0).link_first_reg <= value;
          2: `LKB_FI_PE(0).op1_valid_reg <= value;
          3: `LKB_FI_PE(0).op2_valid_reg <= value;
          4: `LKB_FI_PE(0).emit_valid_reg <= value;
          5: `LKB_FI_PE(0).q_valid_reg <= value;
          default: `LKB_FI_PE(0).qf_valid_reg <= value;
        endcase
      end
      1: begin
        case (index)
          0: `LKB_FI_PE(1).link_valid_reg <= value;
          1: `LKB_FI_PE(1).link_first_reg <= value;
          2: `LKB_FI_PE(1).op1_valid_reg <= value;
          3: `LKB_FI_PE(1).op2_valid_reg <= value;
          4: `LKB_FI_PE(1).emit_valid_reg <= value;
          5: `LKB_FI_PE(1).q_valid_reg <= value;
          default: `LKB_FI_PE(1).qf_valid_reg <= value;
        endcase
      end
      2: begin
        case (index)
          0: `LKB_FI_PE(2).link_valid_reg <= value;
          1: `LKB_FI_PE(2).link_first_reg <= value;
          2: `LKB_FI_PE(2).op1_valid_reg <= value;
          3: `LKB_FI_PE(2).op2_valid_reg <= value;
          4: `LKB_FI_PE(2).emit_valid_reg <= value;
          5: `LKB_FI_PE(2).q_valid_reg <= value;
          default: `LKB_FI_PE(2).qf_valid_reg <= value;
        endcase
      end
      default: begin
        case (index)
          0: `LKB_FI_PE(3).link_valid_reg <= value;
          1: `LKB_FI_PE(3).link_first_reg <= value;
          2: `LKB_FI_PE(3).op1_valid_reg <= value;
          3: `LKB_FI_PE(3).op2_valid_reg <= value;
          4: `LKB_FI_PE(3).emit_valid_reg <= value;
          5: `LKB_FI_PE(3).q_valid_reg <= value;
          default: `LKB_FI_PE(3).qf_valid_reg <= value;
        endcase
      end
    endcase
  endtask

  task automatic poke_word(lkb_fault_kind kind, int pe, int b, bit value);
    case (kind)
      FI_PE_QF: begin
        case (pe)
          0: `LKB_FI_PE(0).qf_data_reg[b] <= value;
          1: `LKB_FI_PE(1).qf_data_reg[b] <= value;
          2: `LKB_FI_PE(2).qf_data_reg[b] <= value;
          default: `LKB_FI_PE(3).qf_data_reg[b] <= value;
        endcase
      end
      FI_PE_EMIT_WORDS: begin
        case (pe)
          0: `LKB_FI_PE(0).u_ctl.emit_words_reg[b] <= value;
          1: `LKB_FI_PE(1).u_ctl.emit_words_reg[b] <= value;
          2: `LKB_FI_PE(2).u_ctl.emit_words_reg[b] <= value;
          default: `LKB_FI_PE(3).u_ctl.emit_words_reg[b] <= value;
        endcase
      end
      default: begin
        case (pe)
          0: `LKB_FI_PE(0).u_ctl.words_reg[b] <= value;
          1: `LKB_FI_PE(1).u_ctl.words_reg[b] <= value;
          2: `LKB_FI_PE(2).u_ctl.words_reg[b] <= value;
          default: `LKB_FI_PE(3).u_ctl.words_reg[b] <= value;
        endcase
      end
    endcase
  endtask

  // Link word 0 is a wire between two PEs, so the bit is forced on the taking PE's input across
  // the clock edge of its pass start and released half a cycle later
  task automatic poke_link0(int pe, int b, bit value);
    bit [`LKB_WORD_W-1:0] word;
    case (pe)
      0: word = `LKB_FI_PE(0).s_link_sum;
      1: word = `LKB_FI_PE(1).s_link_sum;
      2: word = `LKB_FI_PE(2).s_link_sum;
      default: word = `LKB_FI_PE(3).s_link_sum;
    endcase
    word[b] = value;
    fork
      begin
        case (pe)
          0: force `LKB_FI_PE(0).s_link_sum = word;
          1: force `LKB_FI_PE(1).s_link_sum = word;
          2: force `LKB_FI_PE(2).s_link_sum = word;
          default: force `LKB_FI_PE(3).s_link_sum = word;
        endcase
        @(posedge clk);
        @(negedge clk);
        case (pe)
          0: release `LKB_FI_PE(0).s_link_sum;
          1: release `LKB_FI_PE(1).s_link_sum;
          2: release `LKB_FI_PE(2).s_link_sum;
          default: release `LKB_FI_PE(3).s_link_sum;
        endcase
      end
    join_none
  endtask
  `undef LKB_FI_PE

  // The fix operand of one PE with its parity kept, so that the register
  // parity check cannot see the fault and only a check of the arithmetic can
  task automatic poke_fix_prev(lkb_fault_target target, bit value);
    int b = target.index;
    if (peek(target) == value) return;
    case (target.pe)
      0: begin
        lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.fix_prev_reg[b] <= value;
        lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.fix_prev_par_reg <=
            !lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.fix_prev_par_reg;
      end
      1: begin
        lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.fix_prev_reg[b] <= value;
        lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.fix_prev_par_reg <=
            !lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.fix_prev_par_reg;
      end
      2: begin
        lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.fix_prev_reg[b] <= value;
        lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.fix_prev_par_reg <=
            !lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.fix_prev_par_reg;
      end
      default: begin
        lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.fix_prev_reg[b] <= value;
        lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.fix_prev_par_reg <=
            !lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.fix_prev_par_reg;
      end
    endcase
  endtask

  // Write enable and row of one bank, as registered for the macro
  function automatic bit [1:0] bank_write(int bank);
    case (bank)
      0: return lkb_tb_top.dut.u_opmem.g_bank[0].u_bank.write_reg;
      1: return lkb_tb_top.dut.u_opmem.g_bank[1].u_bank.write_reg;
      2: return lkb_tb_top.dut.u_opmem.g_bank[2].u_bank.write_reg;
      3: return lkb_tb_top.dut.u_opmem.g_bank[3].u_bank.write_reg;
      4: return lkb_tb_top.dut.u_opmem.g_bank[4].u_bank.write_reg;
      5: return lkb_tb_top.dut.u_opmem.g_bank[5].u_bank.write_reg;
      6: return lkb_tb_top.dut.u_opmem.g_bank[6].u_bank.write_reg;
      default: return 0;
    endcase
  endfunction

  function automatic bit [`LKB_ROW_W-1:0] bank_row(int bank);
    case (bank)
      0: return lkb_tb_top.dut.u_opmem.g_bank[0].u_bank.row_reg;
      1: return lkb_tb_top.dut.u_opmem.g_bank[1].u_bank.row_reg;
      2: return lkb_tb_top.dut.u_opmem.g_bank[2].u_bank.row_reg;
      3: return lkb_tb_top.dut.u_opmem.g_bank[3].u_bank.row_reg;
      4: return lkb_tb_top.dut.u_opmem.g_bank[4].u_bank.row_reg;
      5: return lkb_tb_top.dut.u_opmem.g_bank[5].u_bank.row_reg;
      6: return lkb_tb_top.dut.u_opmem.g_bank[6].u_bank.row_reg;
      default: return 0;
    endcase
  endfunction

  function automatic int writing_bank();
    for (int bank = 0; bank < `LKB_NUM_BANKS; bank++) if (bank_write(bank) != 0) return bank;
    return -1;
  endfunction

  // Enable and row flips land on the bank whose macro write is under way
  task automatic poke_bank(lkb_fault_target target, bit value);
    int b = target.index;
    case (writing_bank())
      0: begin
        if (target.kind == FI_BANK_WE)
          lkb_tb_top.dut.u_opmem.g_bank[0].u_bank.write_reg[b] <= value;
        else lkb_tb_top.dut.u_opmem.g_bank[0].u_bank.row_reg[b] <= value;
      end
      1: begin
        if (target.kind == FI_BANK_WE)
          lkb_tb_top.dut.u_opmem.g_bank[1].u_bank.write_reg[b] <= value;
        else lkb_tb_top.dut.u_opmem.g_bank[1].u_bank.row_reg[b] <= value;
      end
      2: begin
        if (target.kind == FI_BANK_WE)
          lkb_tb_top.dut.u_opmem.g_bank[2].u_bank.write_reg[b] <= value;
        else lkb_tb_top.dut.u_opmem.g_bank[2].u_bank.row_reg[b] <= value;
      end
      3: begin
        if (target.kind == FI_BANK_WE)
          lkb_tb_top.dut.u_opmem.g_bank[3].u_bank.write_reg[b] <= value;
        else lkb_tb_top.dut.u_opmem.g_bank[3].u_bank.row_reg[b] <= value;
      end
      4: begin
        if (target.kind == FI_BANK_WE)
          lkb_tb_top.dut.u_opmem.g_bank[4].u_bank.write_reg[b] <= value;
        else lkb_tb_top.dut.u_opmem.g_bank[4].u_bank.row_reg[b] <= value;
      end
      5: begin
        if (target.kind == FI_BANK_WE)
          lkb_tb_top.dut.u_opmem.g_bank[5].u_bank.write_reg[b] <= value;
        else lkb_tb_top.dut.u_opmem.g_bank[5].u_bank.row_reg[b] <= value;
      end
      6: begin
        if (target.kind == FI_BANK_WE)
          lkb_tb_top.dut.u_opmem.g_bank[6].u_bank.write_reg[b] <= value;
        else lkb_tb_top.dut.u_opmem.g_bank[6].u_bank.row_reg[b] <= value;
      end
      default: ;
    endcase
  endtask

  // A data bit of the row being written, flipped at the operand memory's write input for the
  // one cycle of the request, ahead of the SECDED encoder. Index 0 to 31 is the even word.
  task automatic poke_bank_data(lkb_fault_target target);
    bit [`LKB_DWORD_W-1:0] flipped = lkb_tb_top.dut.wr_data;
    flipped[target.index] = !flipped[target.index];
    fork
      begin
        force lkb_tb_top.dut.u_opmem.write_data = flipped;
        @(posedge clk);
        release lkb_tb_top.dut.u_opmem.write_data;
      end
    join_none
  endtask

  // Bank contents through the macro models
  function automatic bit [`LKB_CODE_W-1:0] bank_peek(int bank, int word, int row);
    bit [10:0] r = 11'(row);
    case (bank * 2 + word)
      0: return lkb_tb_top.dut.u_opmem.g_bank[0].u_bank.g_word[0].u_ram.u_macro.peek(r);
      1: return lkb_tb_top.dut.u_opmem.g_bank[0].u_bank.g_word[1].u_ram.u_macro.peek(r);
      2: return lkb_tb_top.dut.u_opmem.g_bank[1].u_bank.g_word[0].u_ram.u_macro.peek(r);
      3: return lkb_tb_top.dut.u_opmem.g_bank[1].u_bank.g_word[1].u_ram.u_macro.peek(r);
      4: return lkb_tb_top.dut.u_opmem.g_bank[2].u_bank.g_word[0].u_ram.u_macro.peek(r);
      5: return lkb_tb_top.dut.u_opmem.g_bank[2].u_bank.g_word[1].u_ram.u_macro.peek(r);
      6: return lkb_tb_top.dut.u_opmem.g_bank[3].u_bank.g_word[0].u_ram.u_macro.peek(r);
      7: return lkb_tb_top.dut.u_opmem.g_bank[3].u_bank.g_word[1].u_ram.u_macro.peek(r);
      8: return lkb_tb_top.dut.u_opmem.g_bank[4].u_bank.g_word[0].u_ram.u_macro.peek(r);
      9: return lkb_tb_top.dut.u_opmem.g_bank[4].u_bank.g_word[1].u_ram.u_macro.peek(r);
      10: return lkb_tb_top.dut.u_opmem.g_bank[5].u_bank.g_word[0].u_ram.u_macro.peek(r);
      11: return lkb_tb_top.dut.u_opmem.g_bank[5].u_bank.g_word[1].u_ram.u_macro.peek(r);
      12: return lkb_tb_top.dut.u_opmem.g_bank[6].u_bank.g_word[0].u_ram.u_macro.peek(r);
      default: return lkb_tb_top.dut.u_opmem.g_bank[6].u_bank.g_word[1].u_ram.u_macro.peek(r);
    endcase
  endfunction

  // Rows of each bank that differ from the code stored for zero
  task automatic scan_banks();
    bit [`LKB_CODE_W-1:0] zero_code;
    if (lkb_fault_ctl::learn_zero) begin
      lkb_fault_ctl::zero_code  = bank_peek(0, 0, 0);
      lkb_fault_ctl::learn_zero = 0;
    end
    zero_code = lkb_fault_ctl::zero_code;
    for (int bank = 0; bank < `LKB_NUM_BANKS; bank++) begin
      int differ = 0;
      for (int word = 0; word < 2; word++)
      for (int row = 0; row < `LKB_BANK_ROWS; row++)
      if (bank_peek(bank, word, row) != zero_code) differ++;
      lkb_fault_ctl::bank_dirty[bank] = differ;
    end
  endtask

  // Registers are looked at after the clock edge, where the flip lands
  task automatic wait_live(lkb_fault_target target, output bit ok);
    int polls = 0;
    ok = 0;
    forever begin
      @(negedge clk);
      if (!lkb_fault_ctl::armed) return;
      if (live(target)) begin
        ok = 1;
        return;
      end
      if (++polls >= 100_000) return;
    end
  endtask

  // Trigger, then one flip, a held stuck-at, or a flip and a second flip in the retry
  task automatic run_plan();
    lkb_fault_target first = lkb_fault_ctl::first;
    int seen = 0;
    bit ok;
    if (lkb_fault_ctl::every_fix) begin
      run_every_fix(first);
      return;
    end
    if (lkb_fault_ctl::at_issue >= 0) begin
      forever begin
        @(posedge clk);
        if (!lkb_fault_ctl::armed) return;
        if (tags_clear) seen = 0;
        else if (op_issue) begin
          if (seen == lkb_fault_ctl::at_issue) break;
          seen++;
        end
      end
    end
    if (lkb_fault_ctl::after_e_read) begin
      do @(posedge clk); while (!seq_e_valid && lkb_fault_ctl::armed);
    end
    repeat (lkb_fault_ctl::delay) @(posedge clk);
    wait_live(first, ok);
    if (!ok) begin
      lkb_fault_ctl::armed = 0;
      return;
    end
    if (lkb_fault_ctl::stuck) begin
      lkb_fault_ctl::fired_cycle = lkb_tb_top.ctl.cycle;
      lkb_fault_ctl::fired = 1;
      while (lkb_fault_ctl::armed) begin
        if (!lkb_fault_ctl::stuck_when_live || live(first)) poke(first, lkb_fault_ctl::stuck_value);
        if (lkb_fault_ctl::hold_second) poke(lkb_fault_ctl::second, lkb_fault_ctl::second_value);
        @(negedge clk);
      end
      return;
    end
    poke(first, !peek(first));
    if (lkb_fault_ctl::second_now) poke(lkb_fault_ctl::second, !peek(lkb_fault_ctl::second));
    lkb_fault_ctl::fired_cycle = lkb_tb_top.ctl.cycle;
    lkb_fault_ctl::fired = 1;
    if (lkb_fault_ctl::second_flip) begin
      lkb_fault_target second = lkb_fault_ctl::second;
      do @(posedge clk); while (!op_retry && lkb_fault_ctl::armed);
      do @(posedge clk); while (!op_issue && lkb_fault_ctl::armed);
      repeat (lkb_fault_ctl::second_delay) @(posedge clk);
      wait_live(second, ok);
      if (ok) begin
        poke(second, !peek(second));
        lkb_fault_ctl::second_fired = 1;
      end
    end
    lkb_fault_ctl::armed = 0;
  endtask

  // The same word of every fix pass, for as long as the plan stays armed
  task automatic run_every_fix(lkb_fault_target target);
    int cycle_in_pass = -1;
    while (lkb_fault_ctl::armed) begin
      @(negedge clk);
      if (!fix_on) begin
        cycle_in_pass = -1;
        continue;
      end
      cycle_in_pass++;
      if (cycle_in_pass != lkb_fault_ctl::fix_offset) continue;
      poke(target, !peek(target));
      if (!lkb_fault_ctl::fired) lkb_fault_ctl::fired_cycle = lkb_tb_top.ctl.cycle;
      lkb_fault_ctl::fired = 1;
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (lkb_fault_ctl::scan_request) begin
        scan_banks();
        lkb_fault_ctl::scan_request = 0;
      end
      if (lkb_fault_ctl::armed && !lkb_fault_ctl::fired) run_plan();
    end
  end
endmodule

bind lkb_tb_top lkb_fault_inject u_fault_inject (.clk(clk));

// One flipped sum bit in one layer of a carry-save tree of PE 1, forced for one cycle while the
// tree is checked. Tree 0 is the product tree, 1 the accumulate tree and 2 the high-part tree.
`define LKB_CSA_PE lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe
`define LKB_CSA_FORCE(path) begin value = !path; force path = value; end

module lkb_csa_inject (
    input logic clk
);
  import lkb_tb_pkg::*;

  bit value;
  int skipped;

  function automatic bit live();
    if (lkb_csa_ctl::tree == 0) return `LKB_CSA_PE.prod_on;
    return `LKB_CSA_PE.acc_en;
  endfunction

  task automatic flip(int tree, int layer);
    case (tree * 16 + layer)
      0: `LKB_CSA_FORCE(`LKB_CSA_PE.u_prod_tree.g_layer[0].g_fa[0].s[5])
      1: `LKB_CSA_FORCE(`LKB_CSA_PE.u_prod_tree.g_layer[1].g_fa[0].s[5])
      2: `LKB_CSA_FORCE(`LKB_CSA_PE.u_prod_tree.g_layer[2].g_fa[0].s[5])
      3: `LKB_CSA_FORCE(`LKB_CSA_PE.u_prod_tree.g_layer[3].g_fa[0].s[5])
      4: `LKB_CSA_FORCE(`LKB_CSA_PE.u_prod_tree.g_layer[4].g_fa[0].s[5])
      5: `LKB_CSA_FORCE(`LKB_CSA_PE.u_prod_tree.g_layer[5].g_fa[0].s[5])
      6: `LKB_CSA_FORCE(`LKB_CSA_PE.u_prod_tree.g_layer[6].g_fa[0].s[5])
      7: `LKB_CSA_FORCE(`LKB_CSA_PE.u_prod_tree.g_layer[7].g_fa[0].s[5])
      8: `LKB_CSA_FORCE(`LKB_CSA_PE.u_prod_tree.g_layer[8].g_fa[0].s[5])
      16: `LKB_CSA_FORCE(`LKB_CSA_PE.u_acc.u_acc_tree.g_layer[0].g_fa[0].s[5])
      17: `LKB_CSA_FORCE(`LKB_CSA_PE.u_acc.u_acc_tree.g_layer[1].g_fa[0].s[5])
      18: `LKB_CSA_FORCE(`LKB_CSA_PE.u_acc.u_acc_tree.g_layer[2].g_fa[0].s[5])
      32: `LKB_CSA_FORCE(`LKB_CSA_PE.u_acc.u_hi_tree.g_layer[0].g_fa[0].s[5])
      33: `LKB_CSA_FORCE(`LKB_CSA_PE.u_acc.u_hi_tree.g_layer[1].g_fa[0].s[5])
      34: `LKB_CSA_FORCE(`LKB_CSA_PE.u_acc.u_hi_tree.g_layer[2].g_fa[0].s[5])
      default: ;
    endcase
  endtask

  task automatic unflip(int tree, int layer);
    case (tree * 16 + layer)
      0: release `LKB_CSA_PE.u_prod_tree.g_layer[0].g_fa[0].s[5];
      1: release `LKB_CSA_PE.u_prod_tree.g_layer[1].g_fa[0].s[5];
      2: release `LKB_CSA_PE.u_prod_tree.g_layer[2].g_fa[0].s[5];
      3: release `LKB_CSA_PE.u_prod_tree.g_layer[3].g_fa[0].s[5];
      4: release `LKB_CSA_PE.u_prod_tree.g_layer[4].g_fa[0].s[5];
      5: release `LKB_CSA_PE.u_prod_tree.g_layer[5].g_fa[0].s[5];
      6: release `LKB_CSA_PE.u_prod_tree.g_layer[6].g_fa[0].s[5];
      7: release `LKB_CSA_PE.u_prod_tree.g_layer[7].g_fa[0].s[5];
      8: release `LKB_CSA_PE.u_prod_tree.g_layer[8].g_fa[0].s[5];
      16: release `LKB_CSA_PE.u_acc.u_acc_tree.g_layer[0].g_fa[0].s[5];
      17: release `LKB_CSA_PE.u_acc.u_acc_tree.g_layer[1].g_fa[0].s[5];
      18: release `LKB_CSA_PE.u_acc.u_acc_tree.g_layer[2].g_fa[0].s[5];
      32: release `LKB_CSA_PE.u_acc.u_hi_tree.g_layer[0].g_fa[0].s[5];
      33: release `LKB_CSA_PE.u_acc.u_hi_tree.g_layer[1].g_fa[0].s[5];
      34: release `LKB_CSA_PE.u_acc.u_hi_tree.g_layer[2].g_fa[0].s[5];
      default: ;
    endcase
  endtask

  // The flip lands after the given number of checked cycles and spans one clock edge
  initial begin
    forever begin
      @(negedge clk);
      if (!lkb_csa_ctl::armed) begin
        skipped = 0;
        continue;
      end
      if (!live()) continue;
      if (skipped < lkb_csa_ctl::skip) begin
        skipped++;
        continue;
      end
      flip(lkb_csa_ctl::tree, lkb_csa_ctl::layer);
      lkb_csa_ctl::fired_cycle = lkb_tb_top.ctl.cycle;
      lkb_csa_ctl::fired = 1;
      lkb_csa_ctl::armed = 0;
      @(negedge clk);
      unflip(lkb_csa_ctl::tree, lkb_csa_ctl::layer);
    end
  end
endmodule

`undef LKB_CSA_FORCE
`undef LKB_CSA_PE

bind lkb_tb_top lkb_csa_inject u_csa_inject (.clk(clk));
