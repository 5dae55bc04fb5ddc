# Elaborate imb_top and reject latches, loops and bad drivers
yosys -import
set files [list]
set fh [open rtl/imb_top.f r]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "+*" $line]} {
    lappend files $line
  }
}
close $fh
puts "elab: reading [llength $files] files"
# The SRAM macro is a black box whose ports come from its simulation model
read_slang -D SYNTHESIS +incdir+rtl/pkg {*}$files rtl/common/sim/RM_IHPSG13_1P_512x64_c2_bm_bist.sv \
  --blackboxed-module RM_IHPSG13_1P_512x64_c2_bm_bist --top imb_top
hierarchy -check -top imb_top
yosys proc
flatten
opt_clean

# every latch is unintended here
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# loops, undriven and multiply driven nets
check -assert
puts "elab: no latch, loop, undriven or multiply driven net"
