-Irtl
rtl/lkb_elog.v
rtl/lkb_fmgr.v
rtl/checkers/lkb_fmgr_chk.sv
dv/unit/fmgr/lkb_fmgr_if.sv
dv/unit/fmgr/lkb_fmgr_pkg.sv
dv/unit/fmgr/lkb_fmgr_tb.sv
