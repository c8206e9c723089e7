# Elaboration of the default build of the top (rzf_top unless SYN_TOP names
# a unit) against the fakeram7 models
yosys -import

set root $::env(SYN_ROOT)
set top $::env(SYN_TOP)

# The wrapper picks the fakeram7 macros under RZF_ASAP7, and the platform
# models give their ports. Units are found in the RTL folders by name.
set search {}
foreach dir [lsort [glob -type d $root/rtl/*]] {
  if {[file tail $dir] ne "include"} {
    lappend search -y $dir
  }
}
# SYN_PARAMS overrides parameters of a unit top (NAME=VALUE, space separated),
# for a unit whose instance in the top differs from its defaults
set overrides {}
if {[info exists ::env(SYN_PARAMS)]} {
  foreach param $::env(SYN_PARAMS) {
    lappend overrides -G $param
  }
}
read_slang --keep-hierarchy -D SYNTHESIS -D RZF_ASAP7 --ignore-assertions -I $root/rtl/include \
  {*}$search $root/rtl/top/rzf_top.v {*}$::env(SYN_MACRO_MODELS) --top $top {*}$overrides
hierarchy -check -top $top
tee -q -o elab_stat.txt stat -top $top
write_rtlil elab.il
