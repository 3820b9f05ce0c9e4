# gatesyn tools/synth.tcl -top T -sdc S -out DIR -f LIST [-G NAME=VALUE].. [-D NAME].. [-lib FILE].. [-threads N] [-margin PS]

set top ""
set sdc ""
set out ""
set filelist ""
set params {}
set defines {}
set libs {}
set threads 4
set endpoints 30000
set margin 0
set paths_below 280

foreach {option value} $argv {
    switch -- $option {
        -top { set top $value }
        -sdc { set sdc $value }
        -out { set out $value }
        -f { set filelist $value }
        -G { lappend params $value }
        -D { lappend defines $value }
        -lib { lappend libs $value }
        -threads { set threads $value }
        -endpoints { set endpoints $value }
        -margin { set margin $value }
        -paths_below { set paths_below $value }
        default { error "synth.tcl: unknown option $option" }
    }
}
foreach name {top sdc out filelist} {
    if {[set $name] eq ""} { error "synth.tcl: -$name is required" }
}
if {[llength $libs] == 0} { error "synth.tcl: no -lib given" }

# file list
set sources {}
set includes {}
set channel [open $filelist r]
foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line eq ""} { continue }
    if {[string match "+incdir+*" $line]} {
        foreach dir [split [string range $line 8 end] "+"] {
            if {$dir ne ""} { lappend includes $dir }
        }
    } else {
        lappend sources $line
    }
}
close $channel

set_thread_count $threads

# libraries, macros last
read_liberty {*}$libs

# sources
set read_args [list -top $top]
foreach dir $includes { lappend read_args -include $dir }
foreach name $defines { lappend read_args -define $name }
foreach param $params { lappend read_args -parameter $param }
read_rtl {*}$read_args {*}$sources

set_design_rules -same_polarity
read_sdc $sdc

# a margin run shortens every clock, so that what it reports late has less than that margin
# at the real period; its netlist is for reading only
if {$margin > 0} {
    foreach clock [get_clocks *] {
        set period [get_property $clock period]
        create_clock -name [get_name $clock] -period [expr {$period - $margin}] [get_property $clock sources]
    }
}
synthesize

# results
file mkdir $out
write_netlist $out/$top.v
report_cell_usage > $out/$top.stat
report_results > $out/results.txt
report_worst_slack -max > $out/worst_slack.txt
report_checks -group_path_count $endpoints -format end > $out/endpoints.txt
report_checks -group_path_count $endpoints -slack_max $paths_below -format full > $out/paths.txt
report_estimate -path_count 4 > $out/estimate.txt

report_results
