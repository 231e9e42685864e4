# Turn every latch-based clock gate of the model into an enable on the
# flip-flops it clocks, so that one solver step is one clock cycle. The gate
# latches its enable while the clock is low and passes the next rising edge
# only when it was high, which is what an enable sampled at that edge does.
yosys -import

proc selected {args} {
  select -write ungate_selection.txt {*}$args
  set handle [open ungate_selection.txt]
  set items [split [string trim [read $handle]] "\n"]
  close $handle
  return [lsearch -all -inline -not -exact $items ""]
}

proc local_name {object} {
  set module [lindex [split $object /] 0]
  return [string range $object [expr {[string length $module] + 1}] end]
}

opt_clean
set count 0
foreach latch [selected t:\$dlatch] {
  set module [lindex [split $latch /] 0]
  set enable [lindex [selected $latch {%ci1:+[D]} w:* {%i}] 0]
  foreach gate [selected $latch {%co2} t:\$and {%i}] {
    if {[lsearch -exact [selected $gate {%ci1} w:* {%i}] $module/clk] < 0} continue
    foreach flop [selected $gate {%co2:+[Y,CLK]} t:\$dff {%i}] {
      if {[lsearch -exact [selected $flop {%ci1:+[CLK]} {%ci1} t:\$and {%i}] $gate] < 0} continue
      yosys cd $module
      yosys rename [local_name $flop] ungated_$count
      chtype -set \$dffe ungated_$count
      setparam -set EN_POLARITY 1 ungated_$count
      connect -port ungated_$count \\EN [local_name $enable]
      connect -port ungated_$count \\CLK clk
      yosys cd ..
      incr count
    }
  }
}
opt_clean
select -assert-none t:\$dlatch
if {$count == 0} { error "no gated flip-flop found" }
puts "ungated $count flip-flops"
