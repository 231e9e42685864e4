# Tile cell count on the ASAP7 mapping (Yosys statistics)
yosys -import

set root    [lindex $argv 0]
set libdir  [lindex $argv 1]
set outdir  [lindex $argv 2]

set files {}
set fl [open "$root/rtl/kuf_tile.f"]
foreach line [split [read $fl] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} { continue }
    lappend files "$root/$line"
}
close $fl

set seq  "$libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
set comb {}
foreach kind {SIMPLE AO OA INVBUF} {
    lappend comb [glob "$libdir/asap7sc7p5t_${kind}_RVT_SS_nldm_*.lib"]
}
set libargs {}
foreach lib [concat $comb [list $seq]] { lappend libargs -liberty $lib }

read_liberty -lib $seq
read_verilog -sv -I$root/rtl/include -DKUF_ASAP7_CELLS {*}$files
synth -top kuf_tile -flatten
dfflibmap -liberty $seq
abc {*}$libargs
opt_clean
tee -o $outdir/tile_stat.txt stat {*}$libargs
