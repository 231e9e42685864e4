# Synthesis of one build at the slow corner: netlist and reports into one folder
#
# Words: name=value pairs. top, out, files (a file list, -f nesting allowed),
# sdc, lib (once a Liberty file, macros last), and any number of define,
# param, blackbox and dont_use (a cell name pattern).

set top ""
set out ""
set file_list ""
set sdc ""
set libs {}
set defines {}
set params {}
set blackboxes {}
set dont_use {}
set path_count 10
set threads 1

foreach word $argv {
    set eq [string first = $word]
    if {$eq < 1} {
        error "synth.tcl: expected name=value, got '$word'"
    }
    set name [string range $word 0 [expr {$eq - 1}]]
    set value [string range $word [expr {$eq + 1}] end]
    switch -- $name {
        top { set top $value }
        out { set out $value }
        files { set file_list $value }
        sdc { set sdc $value }
        lib { lappend libs $value }
        define { lappend defines $value }
        param { lappend params $value }
        blackbox { lappend blackboxes $value }
        dont_use { lappend dont_use $value }
        paths { set path_count $value }
        threads { set threads $value }
        default { error "synth.tcl: unknown word '$name'" }
    }
}
foreach needed {top out file_list sdc} {
    if {[set $needed] eq ""} {
        error "synth.tcl: $needed not given"
    }
}
if {[llength $libs] == 0} {
    error "synth.tcl: no Liberty file given"
}

# File list, with nested lists read in place
proc read_file_list {path} {
    set sources {}
    set handle [open $path]
    foreach line [split [read $handle] "\n"] {
        set line [string trim $line]
        if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
            continue
        }
        if {[string match "-f *" $line]} {
            foreach source [read_file_list [string trim [string range $line 3 end]]] {
                if {[lsearch -exact $sources $source] < 0} {
                    lappend sources $source
                }
            }
        } elseif {[lsearch -exact $sources $line] < 0} {
            lappend sources $line
        }
    }
    close $handle
    return $sources
}
set sources [read_file_list $file_list]

set_thread_count $threads

# Libraries, the first sets the units
read_liberty {*}$libs
if {[llength $dont_use] > 0} {
    set_dont_use $dont_use
}

# Design
set read_options [list -top $top -include rtl/include]
foreach define $defines {
    lappend read_options -define $define
}
foreach param $params {
    lappend read_options -parameter $param
}
foreach blackbox $blackboxes {
    lappend read_options -blackbox $blackbox
}
read_rtl {*}$read_options {*}$sources
set_design_rules -same_polarity -no_loops

# Every tile keeps its own copy of registers that hold the same value in all
# tiles (phase, layer counters). Joined, one register would drive the whole
# array across the die, which the estimate prices well but layout cannot place.
set_keep_registers
link_design $top
read_sdc $sdc

synthesize -stages $out/stages

# Reports
report_results > $out/results.txt
report_worst_slack -max > $out/worst_slack.txt
report_tns -max > $out/tns.txt
report_design_area > $out/area.txt
report_cell_usage > $out/cells.txt
report_checks -path_count $path_count > $out/paths.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
report_self_check > $out/self_check.txt

write_netlist $out/$top.v
