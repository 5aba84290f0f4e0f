# yosys -c syn/elab.tcl, with the design named in the environment:
#   ELAB_LIST     file list, read with -F
#   ELAB_TOP      top module
#   ELAB_PARAMS   NAME=VALUE pairs for the top
#   ELAB_DEFINES  macros to define
#   ELAB_FILES    further sources, such as the macro stubs
#   ELAB_EXPECT   a selection that must not come out empty, such as t:fakeram7_*

proc env_or {name fallback} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $fallback
}

set top [env_or ELAB_TOP chd_top]
set slang_args [list -D SYNTHESIS --top $top -F [env_or ELAB_LIST rtl/chd_top.f]]
foreach param [env_or ELAB_PARAMS {}] {
  lappend slang_args -G $param
}
foreach define [env_or ELAB_DEFINES {}] {
  lappend slang_args -D $define
}
lappend slang_args {*}[env_or ELAB_FILES {}]

yosys read_slang {*}$slang_args
yosys hierarchy -check -top $top
yosys proc

# latches, listed by the nets they drive
yosys select -set latches t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys log "Latches:"
yosys select -list @latches %co:+\[Q\] @latches %d
yosys select -assert-none @latches

# undriven and multiply driven nets, and combinational loops across the hierarchy
yosys flatten
yosys check -assert

set expect [env_or ELAB_EXPECT {}]
if {$expect ne ""} {
  yosys select -assert-min 1 {*}$expect
}
yosys stat
