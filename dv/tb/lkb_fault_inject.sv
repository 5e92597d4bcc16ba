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

  // Issue trace of the running job, and completions
  always @(posedge clk) begin
    if (tags_clear) lkb_fault_ctl::trace.delete();
    if (op_issue) lkb_fault_ctl::trace.push_back(op_desc);
    if (cpl_valid) lkb_fault_ctl::completions++;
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
      FI_FIX_WORD: return lkb_tb_top.dut.u_mmarray.fix_on_reg;
      FI_ARR_ITER:
      return lkb_tb_top.dut.u_mmarray.run &&
          !lkb_tb_top.dut.u_mmarray.iter_reg[0] &&
          lkb_tb_top.dut.u_mmarray.iter_reg + 8'd1 < lkb_tb_top.dut.u_mmarray.iters_reg;
      FI_BANK_WE: return writing_bank() >= 0 && bank_write(writing_bank()) [target.index];
      FI_BANK_ROW: return writing_bank() >= 0;
      FI_FADD_DST, FI_FADD_PEND_DST: return lkb_tb_top.dut.wr_req;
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
      FI_FIX_WORD: return lkb_tb_top.dut.u_mmarray.fix_word_reg[b];
      FI_ARR_ITER: return lkb_tb_top.dut.u_mmarray.iter_reg[b];
      FI_FADD_CARRY: return lkb_tb_top.dut.u_fadd.u_lane_main.carry_reg;
      FI_FADD_A_ROW: return lkb_tb_top.dut.u_fadd.a_row_reg[b];
      FI_FADD_DST: return lkb_tb_top.dut.u_fadd.dst_reg[b];
      FI_FADD_PEND_DST: return lkb_tb_top.dut.u_fadd.pend_dst_reg[target.pe][b];
      FI_SEQ_EA: return lkb_tb_top.dut.u_seq.u_step.u_win_a.row_reg[target.pe][b];
      FI_SEQ_TAB: return lkb_tb_top.dut.u_seq.u_step.tab_reg[b];
      FI_SEQ_LEN: return lkb_tb_top.dut.u_seq.u_len.u_hold_words.code_reg[19+b];
      FI_TAG_CODE: return lkb_tb_top.dut.u_resid.u_tags.code_reg[b];
      FI_BANK_WE: return writing_bank() >= 0 && bank_write(writing_bank()) [b];
      FI_BANK_ROW: return writing_bank() >= 0 && bank_row(writing_bank()) [b];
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
      FI_FIX_WORD: lkb_tb_top.dut.u_mmarray.fix_word_reg[b] <= value;
      FI_ARR_ITER: begin
        lkb_tb_top.dut.u_mmarray.iter_reg[b] <= value;
      end
      FI_FADD_CARRY: lkb_tb_top.dut.u_fadd.u_lane_main.carry_reg <= value;
      FI_FADD_A_ROW: lkb_tb_top.dut.u_fadd.a_row_reg[b] <= value;
      FI_FADD_DST: lkb_tb_top.dut.u_fadd.dst_reg[b] <= value;
      FI_FADD_PEND_DST: lkb_tb_top.dut.u_fadd.pend_dst_reg[target.pe][b] <= value;
      FI_SEQ_EA: lkb_tb_top.dut.u_seq.u_step.u_win_a.row_reg[target.pe][b] <= value;
      FI_SEQ_TAB: lkb_tb_top.dut.u_seq.u_step.tab_reg[b] <= value;
      FI_SEQ_LEN: lkb_tb_top.dut.u_seq.u_len.u_hold_words.code_reg[19+b] <= value;
      FI_TAG_CODE: lkb_tb_top.dut.u_resid.u_tags.code_reg[b] <= value;
      FI_BANK_WE, FI_BANK_ROW: poke_bank(target, value);
      default: ;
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
        poke(first, lkb_fault_ctl::stuck_value);
        if (lkb_fault_ctl::hold_second) poke(lkb_fault_ctl::second, lkb_fault_ctl::second_value);
        @(negedge clk);
      end
      return;
    end
    poke(first, !peek(first));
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
