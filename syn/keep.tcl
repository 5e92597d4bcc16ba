# Hierarchy and state encodings that carry fault checks, set at the canonicalize step

# With instance caching, slang names a module after the first instance it
# elaborates (lkb_mmqadd$lkb_top.u_mmarray.g_pe[0].u_pe.u_qadd_dup), so the
# name depends on the top and on generate loops. We match on the RTL name.
set modules [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]
foreach name $::env(SYN_KEEP_MODULES) {
  set matched 0
  foreach module $modules {
    if {$module eq $name || [string match "${name}\$*" $module]} {
      setattr -mod -set keep_hierarchy 1 $module
      incr matched
    }
  }
  puts "keep $name: $matched module(s)"
}

# The FSM pass re-encodes state registers as one-hot or binary and drops
# unreachable codes, which removes distance-3 state codes and the illegal-state
# alarms. We mark every register with fsm_encoding "none", which fsm_detect
# passes over.
setattr -set fsm_encoding {"none"} t:\$*dff* %co:+\[Q\] w:* %i
