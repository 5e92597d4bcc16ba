[tasks]
jq_level pdr
jq_response pdr
jq_order kind
jq_stays pdr
jq_no_phantom pdr
cq_level pdr
cq_start_room pdr
cq_no_loss pdr
cq_order kind

[options]
mode prove
kind: depth 4

[engines]
pdr: abc pdr
kind: smtbmc yices

[script]
jq_level: read_slang -DFORMAL -DFV_SEL=1 -I. lkb_fifo.v lkb_axil_slave.v lkb_axi_window.v lkb_regs.v lkb_regs_props.sv lkb_regs_fv.sv --top lkb_regs_fv
jq_response: read_slang -DFORMAL -DFV_SEL=2 -I. lkb_fifo.v lkb_axil_slave.v lkb_axi_window.v lkb_regs.v lkb_regs_props.sv lkb_regs_fv.sv --top lkb_regs_fv
jq_order: read_slang -DFORMAL -DFV_SEL=3 -I. lkb_fifo.v lkb_axil_slave.v lkb_axi_window.v lkb_regs.v lkb_regs_props.sv lkb_regs_fv.sv --top lkb_regs_fv
jq_stays: read_slang -DFORMAL -DFV_SEL=4 -I. lkb_fifo.v lkb_axil_slave.v lkb_axi_window.v lkb_regs.v lkb_regs_props.sv lkb_regs_fv.sv --top lkb_regs_fv
jq_no_phantom: read_slang -DFORMAL -DFV_SEL=5 -I. lkb_fifo.v lkb_axil_slave.v lkb_axi_window.v lkb_regs.v lkb_regs_props.sv lkb_regs_fv.sv --top lkb_regs_fv
cq_level: read_slang -DFORMAL -DFV_SEL=6 -I. lkb_fifo.v lkb_axil_slave.v lkb_axi_window.v lkb_regs.v lkb_regs_props.sv lkb_regs_fv.sv --top lkb_regs_fv
cq_start_room: read_slang -DFORMAL -DFV_SEL=7 -I. lkb_fifo.v lkb_axil_slave.v lkb_axi_window.v lkb_regs.v lkb_regs_props.sv lkb_regs_fv.sv --top lkb_regs_fv
cq_no_loss: read_slang -DFORMAL -DFV_SEL=8 -I. lkb_fifo.v lkb_axil_slave.v lkb_axi_window.v lkb_regs.v lkb_regs_props.sv lkb_regs_fv.sv --top lkb_regs_fv
cq_order: read_slang -DFORMAL -DFV_SEL=9 -I. lkb_fifo.v lkb_axil_slave.v lkb_axi_window.v lkb_regs.v lkb_regs_props.sv lkb_regs_fv.sv --top lkb_regs_fv
prep -top lkb_regs_fv

[files]
../../rtl/lkb_defs.vh
../../rtl/lkb_fifo.v
../../rtl/lkb_axil_slave.v
../../rtl/lkb_axi_window.v
../../rtl/lkb_regs.v
lkb_regs_props.sv
lkb_regs_fv.sv
