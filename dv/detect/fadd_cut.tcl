# Cut the SRAM macros out of the flat lkb_fadd_detect netlist

# kyupy has no model of a macro, so each macro pin becomes a port named after its bank and word
# (bank3_word1_addr), and the trace replays the read data that the macro returned
set cells [split [string trim [yosys tee -q -s result.string select -list t:fakeram7_2048x39]] "\n"]
if {[llength $cells] != 14} {
  error "[llength $cells] SRAM macros in the netlist, 14 expected"
}
yosys expose -evert -sep __ t:fakeram7_2048x39

foreach cell $cells {
  if {![regexp {^([^/]+)/(.*g_bank\[(\d+)\].*g_word\[(\d+)\].*)$} $cell -> module path bank word]} {
    error "macro $cell is not in a bank"
  }
  yosys cd $module
  foreach {pin port} {rd_out rdata addr_in addr we_in we wd_in wdata ce_in ce} {
    yosys rename "\\$path\__$pin" "bank${bank}_word${word}_$port"
  }
  yosys cd ..

  # The clock leaves through the cut as an output, which the trace does not hold
  yosys delete -port "$module/$path\__clk"
}
