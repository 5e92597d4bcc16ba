[tasks]
open_gated bmc
fail_cleared bmc
ok_opened bmc
reach_open reach
reach_fail reach

[options]
mode bmc
depth 40
aigsmt none

[engines]
abc bmc3

[script]
open_gated: read_slang -DFV_SEL=1 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_seq_props.sv lkb_seq_fv.sv --top lkb_seq_fv
fail_cleared: read_slang -DFV_SEL=2 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_seq_props.sv lkb_seq_fv.sv --top lkb_seq_fv
ok_opened: read_slang -DFV_SEL=3 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_seq_props.sv lkb_seq_fv.sv --top lkb_seq_fv
reach_open: read_slang -DFV_SEL=4 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_seq_props.sv lkb_seq_fv.sv --top lkb_seq_fv
reach_fail: read_slang -DFV_SEL=5 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_seq_props.sv lkb_seq_fv.sv --top lkb_seq_fv
prep -top lkb_seq_fv

[files]
../../rtl/lkb_defs.vh
../../rtl/lkb_secded_enc.v
../../rtl/lkb_secded_dec.v
../../rtl/lkb_seq_hold.v
../../rtl/lkb_seq_len.v
../../rtl/lkb_seq_desc.v
../../rtl/lkb_seq_exp.v
../../rtl/lkb_seq_win.v
../../rtl/lkb_seq_ucode.v
../../rtl/lkb_seq_twin.v
../../rtl/lkb_seq_mirror.v
../../rtl/lkb_seq_step.v
../../rtl/lkb_seq.v
lkb_seq_props.sv
lkb_seq_fv.sv
