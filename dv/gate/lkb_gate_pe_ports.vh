// Port vectors of lkb_mmpe in the gate-level replay, inputs and outputs in one fixed order

`define LKB_GATE_PE_IN_W (96 + 169)
`define LKB_GATE_PE_OUT_W (1 + 1 + 32 + 33 + 1 + 1 + 1 + 32 + 1 + 32 + 1 + 1 + `LKB_CSW_W + 2 + 1 + 32 + 1 + 32 + 6 + 8 + 8 + 1)

`define LKB_GATE_PE_IN(p) { \
    p.rst_n, p.flush, p.retired, p.start, p.start_mode, p.start_iter, p.start_a, p.start_a_par, \
    p.pass_words, p.emit_words, p.emit_drop, p.res_b, p.res_nt, \
    p.s_link_valid, p.s_link_first, p.s_link_sum, p.s_link_carry, p.s_link_sum_par, \
    p.s_link_carry_par, p.s_op_valid, p.s_op_b, p.s_op_b_par, p.s_op_nt, p.s_op_nt_par, \
    p.fix_word, p.fix_par}

`define LKB_GATE_PE_OUT(p) { \
    p.m_link_valid, p.m_link_first, p.m_link_sum, p.m_link_carry, p.m_link_sum_par, \
    p.m_link_carry_par, p.m_op_valid, p.m_op_b, p.m_op_b_par, p.m_op_nt, p.m_op_nt_par, \
    p.emit_valid, p.emit_word, p.emit_par, p.q_valid, p.q_data, p.qf_valid, p.qf_data, \
    p.err_csa, p.err_reg, p.err_qadd, p.err_pass, p.err_ctl, p.err_fix, p.err_word, p.err_iter, \
    p.busy}
