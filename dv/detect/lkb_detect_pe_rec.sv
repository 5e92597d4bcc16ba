// Port trace of one PE of the full-size array for the detection-coverage flow

`include "lkb_defs.vh"

module lkb_detect_pe_rec (
    input logic clk
);
  // The PE in the middle of the ring
  localparam int PE = 16;

  `define LKB_DETECT_PE lkb_tb_top.dut.u_mmarray.g_pe[PE].u_pe

  int fd = 0;

  initial begin
    string path;
    if ($value$plusargs("DETECT_PE=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot write the PE trace %s", path);
      $fdisplay(fd, "# in rst_n 1\n# in flush 1\n# in retired 1\n# in start 1\n# in start_mode 2");
      $fdisplay(fd, "# in start_iter %0d\n# in start_a %0d\n# in start_a_par 1", `LKB_ITER_W,
                `LKB_WORD_W);
      $fdisplay(fd, "# in pass_words %0d\n# in emit_words %0d\n# in emit_drop 1", `LKB_LEN_W,
                `LKB_LEN_W);
      $fdisplay(fd, "# in res_b %0d\n# in res_nt %0d", `LKB_RES_W, `LKB_RES_W);
      $fdisplay(
          fd,
          "# in s_link_valid 1\n# in s_link_first 1\n# in s_link_sum %0d\n# in s_link_carry %0d",
          `LKB_WORD_W, `LKB_WORD_W + 1);
      $fdisplay(fd, "# in s_link_sum_par 1\n# in s_link_carry_par 1\n# in s_op_valid 1");
      $fdisplay(fd, "# in s_op_b %0d\n# in s_op_b_par 1\n# in s_op_nt %0d\n# in s_op_nt_par 1",
                `LKB_WORD_W, `LKB_WORD_W);
      $fdisplay(fd, "# in s_op_chain 1\n# in fix_word %0d\n# in fix_par 1", `LKB_WORD_W);
      $fdisplay(
          fd,
          "# out m_link_valid 1\n# out m_link_first 1\n# out m_link_sum %0d\n# out m_link_carry %0d",
          `LKB_WORD_W, `LKB_WORD_W + 1);
      $fdisplay(fd, "# out m_link_sum_par 1\n# out m_link_carry_par 1\n# out m_op_valid 1");
      $fdisplay(fd, "# out m_op_b %0d\n# out m_op_b_par 1\n# out m_op_nt %0d\n# out m_op_nt_par 1",
                `LKB_WORD_W, `LKB_WORD_W);
      $fdisplay(fd, "# out emit_valid 1\n# out emit_word %0d\n# out emit_par 2", `LKB_CSW_W);
      $fdisplay(fd, "# out q_valid 1\n# out q_data %0d\n# out qf_valid 1\n# out qf_data %0d",
                `LKB_WORD_W, `LKB_WORD_W);
      $fdisplay(
          fd,
          "# out err_csa 1\n# out err_reg 1\n# out err_qadd 1\n# out err_pass 1\n# out err_ctl 1");
      $fdisplay(fd, "# out err_fix 1\n# out err_word %0d\n# out err_iter %0d\n# out busy 1",
                `LKB_WIDX_W, `LKB_ITER_W);
      $fdisplay(fd,
                "# out m_op_chain 1\n# out err_op 1\n# out err_op_chain 1\n# out err_fix_in 1");
      $fdisplay(fd, "# mark op_commit");
    end
  end

  // Sampled at the edge, so a row holds what the PE sees and drives in the cycle before it
  always @(posedge clk) begin
    if (fd != 0) begin
      $fwrite(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h ", `LKB_DETECT_PE.rst_n,
              `LKB_DETECT_PE.flush, `LKB_DETECT_PE.retired, `LKB_DETECT_PE.start,
              `LKB_DETECT_PE.start_mode, `LKB_DETECT_PE.start_iter, `LKB_DETECT_PE.start_a,
              `LKB_DETECT_PE.start_a_par, `LKB_DETECT_PE.pass_words, `LKB_DETECT_PE.emit_words,
              `LKB_DETECT_PE.emit_drop, `LKB_DETECT_PE.res_b, `LKB_DETECT_PE.res_nt);
      $fwrite(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h ", `LKB_DETECT_PE.s_link_valid,
              `LKB_DETECT_PE.s_link_first, `LKB_DETECT_PE.s_link_sum, `LKB_DETECT_PE.s_link_carry,
              `LKB_DETECT_PE.s_link_sum_par, `LKB_DETECT_PE.s_link_carry_par,
              `LKB_DETECT_PE.s_op_valid, `LKB_DETECT_PE.s_op_b, `LKB_DETECT_PE.s_op_b_par,
              `LKB_DETECT_PE.s_op_nt, `LKB_DETECT_PE.s_op_nt_par, `LKB_DETECT_PE.s_op_chain,
              `LKB_DETECT_PE.fix_word, `LKB_DETECT_PE.fix_par);
      $fwrite(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h ", `LKB_DETECT_PE.m_link_valid,
              `LKB_DETECT_PE.m_link_first, `LKB_DETECT_PE.m_link_sum, `LKB_DETECT_PE.m_link_carry,
              `LKB_DETECT_PE.m_link_sum_par, `LKB_DETECT_PE.m_link_carry_par,
              `LKB_DETECT_PE.m_op_valid, `LKB_DETECT_PE.m_op_b, `LKB_DETECT_PE.m_op_b_par,
              `LKB_DETECT_PE.m_op_nt, `LKB_DETECT_PE.m_op_nt_par, `LKB_DETECT_PE.emit_valid,
              `LKB_DETECT_PE.emit_word);
      $fwrite(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
              `LKB_DETECT_PE.emit_par, `LKB_DETECT_PE.q_valid, `LKB_DETECT_PE.q_data,
              `LKB_DETECT_PE.qf_valid, `LKB_DETECT_PE.qf_data, `LKB_DETECT_PE.err_csa,
              `LKB_DETECT_PE.err_reg, `LKB_DETECT_PE.err_qadd, `LKB_DETECT_PE.err_pass,
              `LKB_DETECT_PE.err_ctl, `LKB_DETECT_PE.err_fix, `LKB_DETECT_PE.err_word,
              `LKB_DETECT_PE.err_iter, `LKB_DETECT_PE.busy, `LKB_DETECT_PE.m_op_chain,
              `LKB_DETECT_PE.err_op, `LKB_DETECT_PE.err_op_chain, `LKB_DETECT_PE.err_fix_in,
              lkb_tb_top.dut.op_commit);
    end
  end

  final if (fd != 0) $fclose(fd);

  `undef LKB_DETECT_PE
endmodule

bind lkb_tb_top lkb_detect_pe_rec u_detect_pe_rec (.clk(clk));
