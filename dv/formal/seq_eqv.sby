[tasks]
prove kind
prove_full kind
negative reach

[options]
kind: mode prove
kind: depth 4
reach: mode bmc
reach: depth 20
reach: aigsmt none

[engines]
kind: smtbmc yices
reach: abc bmc3

[script]
prove: read_slang -DFORMAL -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -Igold gold/lkb_seq_desc.v gold/lkb_seq_exp.v gold/lkb_seq_win.v gold/lkb_seq_ucode.v gold/lkb_seq_twin.v gold/lkb_seq_mirror.v gold/lkb_seq_step.v gate/lkb_seq_desc.v gate/lkb_seq_exp.v gate/lkb_seq_win.v gate/lkb_seq_ucode.v gate/lkb_seq_twin.v gate/lkb_seq_mirror.v gate/lkb_seq_step.v lkb_seq_step_eqv.sv --top lkb_seq_step_eqv
prove_full: read_slang -DFORMAL -Igold gold/lkb_seq_desc.v gold/lkb_seq_exp.v gold/lkb_seq_win.v gold/lkb_seq_ucode.v gold/lkb_seq_twin.v gold/lkb_seq_mirror.v gold/lkb_seq_step.v gate/lkb_seq_desc.v gate/lkb_seq_exp.v gate/lkb_seq_win.v gate/lkb_seq_ucode.v gate/lkb_seq_twin.v gate/lkb_seq_mirror.v gate/lkb_seq_step.v lkb_seq_step_eqv.sv --top lkb_seq_step_eqv
negative: read_slang -DFORMAL -DEQV_OUTPUTS_ONLY -DLKB_NUM_PE=2 -DLKB_MAX_WORDS=2 -Igold gold/lkb_seq_desc.v gold/lkb_seq_exp.v gold/lkb_seq_win.v gold/lkb_seq_ucode.v gold/lkb_seq_twin.v gold/lkb_seq_mirror.v gold/lkb_seq_step.v negative/lkb_seq_desc.v negative/lkb_seq_exp.v negative/lkb_seq_win.v negative/lkb_seq_ucode.v negative/lkb_seq_twin.v negative/lkb_seq_mirror.v negative/lkb_seq_step.v lkb_seq_step_eqv.sv --top lkb_seq_step_eqv
prep -top lkb_seq_step_eqv
memory_map
opt_clean

[files]
gold rtl
gate mutant/rtl
negative control/rtl
lkb_seq_step_eqv.sv
