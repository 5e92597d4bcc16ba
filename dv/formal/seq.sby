[tasks]
open_verified kind
open_no_fail kind
open_count kind
fail_status kind
fail_cleared kind
ok_opened kind
reach_open reach
reach_verify reach

[options]
kind: mode prove
kind: depth 3
reach: mode bmc
reach_open: depth 60
reach_verify: depth 40
reach: aigsmt none

[engines]
kind: smtbmc yices
reach: abc bmc3

[script]
open_verified: read_slang -DFV_SEL=1 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_formal_mirror_chk.sv lkb_seq_inv.sv lkb_seq_fv.sv --top lkb_seq_fv
open_no_fail: read_slang -DFV_SEL=2 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_formal_mirror_chk.sv lkb_seq_inv.sv lkb_seq_fv.sv --top lkb_seq_fv
open_count: read_slang -DFV_SEL=3 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_formal_mirror_chk.sv lkb_seq_inv.sv lkb_seq_fv.sv --top lkb_seq_fv
fail_status: read_slang -DFV_SEL=4 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_formal_mirror_chk.sv lkb_seq_inv.sv lkb_seq_fv.sv --top lkb_seq_fv
fail_cleared: read_slang -DFV_SEL=5 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_formal_mirror_chk.sv lkb_seq_inv.sv lkb_seq_fv.sv --top lkb_seq_fv
ok_opened: read_slang -DFV_SEL=6 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_formal_mirror_chk.sv lkb_seq_inv.sv lkb_seq_fv.sv --top lkb_seq_fv
reach_open: read_slang -DFV_SEL=9 -DFV_REACH=1 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_formal_mirror_chk.sv lkb_seq_fv.sv --top lkb_seq_fv
reach_verify: read_slang -DFV_SEL=9 -DFV_REACH=2 -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -I. lkb_secded_enc.v lkb_secded_dec.v lkb_seq_hold.v lkb_seq_len.v lkb_seq_desc.v lkb_seq_exp.v lkb_seq_win.v lkb_seq_ucode.v lkb_seq_twin.v lkb_seq_mirror.v lkb_seq_step.v lkb_seq.v lkb_formal_mirror_chk.sv lkb_seq_fv.sv --top lkb_seq_fv
prep -top lkb_seq_fv
# The microcode table becomes a ROM, whose contents induction would leave free
memory_map
opt_clean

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
../../rtl/checkers/lkb_formal_mirror_chk.sv
lkb_seq_inv.sv
lkb_seq_fv.sv
