[tasks]
layer_quiet_65 kind
layer_exact_65 kind
layer_exact_65_last kind
layer_quiet_38 kind
layer_exact_38 kind
layer_quiet_35 kind
layer_exact_35 kind
acc_quiet kind
acc_parity kind
delay_quiet kind
qadd_agree kind
res_add kind
res_fold kind
res_sums kind
res_settle kind
res_decide kind
pe_res_in kind
pe_res_in_sum kind
pe_res_out_shape kind
pe_res_delta kind
pe_res_pass kind
pe_res_fix_n kind
pe_res_fix_acc_shape kind
pe_res_fix_last_shape kind
pe_res_fix_total_shape kind
pe_res_fix_flag kind
pe_res_layer kind
pe_res_reduce kind

[options]
mode prove
depth 3
res_settle: depth 9
res_decide: depth 9

[engines]
smtbmc bitwuzla

[script]
layer_quiet_65: read_slang -DFORMAL -DFV_SEL=1 -DCSA_W=65 -DCSA_LAST=1 -I. lkb_mmpe_csa_chk.v lkb_mmcsa.v lkb_csa_fv.sv --top lkb_csa_fv
layer_exact_65: read_slang -DFORMAL -DFV_SEL=2 -DCSA_W=65 -DCSA_LAST=1 -I. lkb_mmpe_csa_chk.v lkb_mmcsa.v lkb_csa_fv.sv --top lkb_csa_fv
layer_exact_65_last: read_slang -DFORMAL -DFV_SEL=2 -DCSA_W=65 -DCSA_LAST=0 -I. lkb_mmpe_csa_chk.v lkb_mmcsa.v lkb_csa_fv.sv --top lkb_csa_fv
layer_quiet_38: read_slang -DFORMAL -DFV_SEL=1 -DCSA_W=38 -DCSA_LAST=1 -I. lkb_mmpe_csa_chk.v lkb_mmcsa.v lkb_csa_fv.sv --top lkb_csa_fv
layer_exact_38: read_slang -DFORMAL -DFV_SEL=2 -DCSA_W=38 -DCSA_LAST=1 -I. lkb_mmpe_csa_chk.v lkb_mmcsa.v lkb_csa_fv.sv --top lkb_csa_fv
layer_quiet_35: read_slang -DFORMAL -DFV_SEL=1 -DCSA_W=35 -DCSA_LAST=1 -I. lkb_mmpe_csa_chk.v lkb_mmcsa.v lkb_csa_fv.sv --top lkb_csa_fv
layer_exact_35: read_slang -DFORMAL -DFV_SEL=2 -DCSA_W=35 -DCSA_LAST=1 -I. lkb_mmpe_csa_chk.v lkb_mmcsa.v lkb_csa_fv.sv --top lkb_csa_fv
acc_quiet: read_slang -DFORMAL -DFV_SEL=1 -I. lkb_mmpe_csa_chk.v lkb_mmcsa.v lkb_mmpe_acc.v lkb_acc_fv.sv --top lkb_acc_fv
acc_parity: read_slang -DFORMAL -DFV_SEL=2 -I. lkb_mmpe_csa_chk.v lkb_mmcsa.v lkb_mmpe_acc.v lkb_acc_fv.sv --top lkb_acc_fv
delay_quiet: read_slang -DFORMAL -DFV_SEL=3 -I. lkb_mmpe_csa_chk.v lkb_mmcsa.v lkb_mmpe_acc.v lkb_acc_fv.sv --top lkb_acc_fv
qadd_agree: read_slang -DFORMAL -DFV_SEL=1 -I. lkb_mmqadd.v lkb_res_add.v lkb_qadd_fv.sv --top lkb_qadd_fv
res_add: read_slang -DFORMAL -DFV_SEL=2 -I. lkb_mmqadd.v lkb_res_add.v lkb_qadd_fv.sv --top lkb_qadd_fv
res_fold: read_slang -DFORMAL -DFV_SEL=3 -I. lkb_mmqadd.v lkb_res_add.v lkb_qadd_fv.sv --top lkb_qadd_fv
res_sums: read_slang -DFORMAL -DFV_SEL=1 -I. lkb_res_add.v lkb_res_check.v lkb_res_fv.sv --top lkb_res_check_fv
res_settle: read_slang -DFORMAL -DFV_SEL=2 -I. lkb_res_add.v lkb_res_check.v lkb_res_fv.sv --top lkb_res_check_fv
res_decide: read_slang -DFORMAL -DFV_SEL=3 -I. lkb_res_add.v lkb_res_check.v lkb_res_fv.sv --top lkb_res_check_fv
pe_res_in: read_slang -DFORMAL -DFV_SEL=1 -I. lkb_mmpe_res.v lkb_pe_res_fv.sv --top lkb_pe_res_fv
pe_res_in_sum: read_slang -DFORMAL -DFV_SEL=2 -I. lkb_mmpe_res.v lkb_pe_res_fv.sv --top lkb_pe_res_fv
pe_res_out_shape: read_slang -DFORMAL -DFV_SEL=3 -I. lkb_mmpe_res.v lkb_pe_res_fv.sv --top lkb_pe_res_fv
pe_res_delta: read_slang -DFORMAL -DFV_SEL=4 -I. lkb_mmpe_res.v lkb_pe_res_fv.sv --top lkb_pe_res_fv
pe_res_pass: read_slang -DFORMAL -DFV_SEL=5 -I. lkb_mmpe_res.v lkb_pe_res_fv.sv --top lkb_pe_res_fv
pe_res_fix_n: read_slang -DFORMAL -DFV_SEL=6 -I. lkb_mmpe_res.v lkb_pe_res_fv.sv --top lkb_pe_res_fv
pe_res_fix_acc_shape: read_slang -DFORMAL -DFV_SEL=7 -I. lkb_mmpe_res.v lkb_pe_res_fv.sv --top lkb_pe_res_fv
pe_res_fix_last_shape: read_slang -DFORMAL -DFV_SEL=8 -I. lkb_mmpe_res.v lkb_pe_res_fv.sv --top lkb_pe_res_fv
pe_res_fix_total_shape: read_slang -DFORMAL -DFV_SEL=9 -I. lkb_mmpe_res.v lkb_pe_res_fv.sv --top lkb_pe_res_fv
pe_res_fix_flag: read_slang -DFORMAL -DFV_SEL=10 -I. lkb_mmpe_res.v lkb_pe_res_fv.sv --top lkb_pe_res_fv
pe_res_layer: read_slang -DFORMAL -DFV_SEL=11 -I. lkb_mmpe_res.v lkb_pe_res_fv.sv --top lkb_pe_res_fv
pe_res_reduce: read_slang -DFORMAL -DFV_SEL=12 -I. lkb_mmpe_res.v lkb_pe_res_fv.sv --top lkb_pe_res_fv
prep

[files]
../../rtl/lkb_defs.vh
../../rtl/lkb_mmpe_csa_chk.v
../../rtl/lkb_mmcsa.v
../../rtl/lkb_mmpe_acc.v
../../rtl/lkb_mmqadd.v
../../rtl/lkb_res_add.v
../../rtl/lkb_res_check.v
../../rtl/lkb_mmpe_res.v
lkb_csa_fv.sv
lkb_acc_fv.sv
lkb_qadd_fv.sv
lkb_res_fv.sv
lkb_pe_res_fv.sv
