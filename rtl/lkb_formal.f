// Lakebed-PKA formal build
+define+LKB_NUM_PE=2
+define+LKB_MAX_WORDS=2
rtl/models/fakeram7_2048x39.v
rtl/lkb_axi_window.v
rtl/lkb_axil_slave.v
rtl/lkb_bank.v
rtl/lkb_elog.v
rtl/lkb_fadd.v
rtl/lkb_fadd_core.v
rtl/lkb_fadd_decode.v
rtl/lkb_fadd_flags.v
rtl/lkb_fadd_guard.v
rtl/lkb_fadd_lane.v
rtl/lkb_fadd_ninv.v
rtl/lkb_fadd_out.v
rtl/lkb_fadd_pend.v
rtl/lkb_fadd_read.v
rtl/lkb_fifo.v
rtl/lkb_fmgr.v
rtl/lkb_mask_copy.v
rtl/lkb_mmalarm.v
rtl/lkb_mmarray.v
rtl/lkb_mmbypass.v
rtl/lkb_mmcsa.v
rtl/lkb_mmpe.v
rtl/lkb_mmpe_acc.v
rtl/lkb_mmpe_csa_chk.v
rtl/lkb_mmpe_ctl.v
rtl/lkb_mmpe_ctl_dup.v
rtl/lkb_mmpe_res.v
rtl/lkb_mmqadd.v
rtl/lkb_mmring.v
rtl/lkb_mmsched.v
rtl/lkb_mmstream.v
rtl/lkb_opmem.v
rtl/lkb_ram_2048x39.v
rtl/lkb_regs.v
rtl/lkb_res_add.v
rtl/lkb_res_check.v
rtl/lkb_res_secded_dec.v
rtl/lkb_res_secded_enc.v
rtl/lkb_res_stream.v
rtl/lkb_res_tags.v
rtl/lkb_res_vec.v
rtl/lkb_resid.v
rtl/lkb_secded_dec.v
rtl/lkb_secded_enc.v
rtl/lkb_seq.v
rtl/lkb_seq_desc.v
rtl/lkb_seq_exp.v
rtl/lkb_seq_hold.v
rtl/lkb_seq_len.v
rtl/lkb_seq_mirror.v
rtl/lkb_seq_step.v
rtl/lkb_seq_twin.v
rtl/lkb_seq_ucode.v
rtl/lkb_seq_win.v
rtl/lkb_sweep.v
rtl/lkb_top.v
