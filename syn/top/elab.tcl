# Elaboration of the default rzf_top build against the fakeram7 models
yosys -import

set root $::env(SYN_ROOT)

# The wrapper picks the fakeram7 macros under RZF_ASAP7, and the platform
# models give their ports. Units are found in the RTL folders by name.
set search {}
foreach dir [lsort [glob -type d $root/rtl/*]] {
  if {[file tail $dir] ne "include"} {
    lappend search -y $dir
  }
}
read_slang --keep-hierarchy -D SYNTHESIS -D RZF_ASAP7 --ignore-assertions -I $root/rtl/include \
  {*}$search $root/rtl/top/rzf_top.v {*}$::env(SYN_MACRO_MODELS) --top rzf_top
hierarchy -check -top rzf_top
tee -q -o elab_stat.txt stat -top rzf_top
write_rtlil elab.il
