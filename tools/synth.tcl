# Slow-corner synthesis

# Read the words of the command line
array set arg $argv
foreach key {top files sdc liberty tech_lef dont_use reset netlist threads} {
    if {![info exists arg($key)]} {
        puts stderr "synth.tcl: no value for $key"
        exit 2
    }
}

# Turn the file list into sources and include folders
set sources {}
set includes {}
set list_file [open $arg(files)]
foreach line [split [read $list_file] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
        if {[string match {+incdir+*} $word]} {
            foreach folder [lrange [split $word +] 2 end] {
                if {$folder ne ""} {
                    lappend includes -include $folder
                }
            }
        } elseif {[string match {[-+]*} $word]} {
            puts stderr "synth.tcl: $arg(files) holds $word, which this script does not take"
            exit 2
        } else {
            lappend sources $word
        }
    }
}
close $list_file
if {[llength $sources] == 0} {
    puts stderr "synth.tcl: $arg(files) names no source"
    exit 2
}

# Read cells and technology
set_thread_count $arg(threads)
read_liberty -dont_use $arg(dont_use) $arg(liberty)
# Read the SRAM macros after the cells, whose library sets the units
if {[info exists arg(macro_liberty)]} {
    foreach macro_lib $arg(macro_liberty) {
        read_liberty $macro_lib
    }
}
read_lef -tech $arg(tech_lef)

# Keep the units apart, so that each can be proved against its own RTL
if {[info exists arg(units)] && [llength $arg(units)] > 0} {
    set_keep_hierarchy -in_place $arg(units)
}

# Read the design and constraints
set_reset_inputs $arg(reset)
set_design_rules -same_polarity
read_rtl -top $arg(top) {*}$includes {*}$sources
read_sdc $arg(sdc)

# Aim for the setup margin, if one is given
set margin [expr {[info exists arg(margin_sdc)] && $arg(margin_sdc) ne ""}]
if {$margin} {
    read_sdc $arg(margin_sdc)
}

# Build and write the netlist, keeping the stages for the equivalence check
if {[info exists arg(stages)]} {
    file delete -force $arg(stages)
    synthesize -stages $arg(stages)
} else {
    synthesize
}
write_netlist -flat -paths $arg(netlist)
if {[info exists arg(unit_netlist)]} {
    write_netlist $arg(unit_netlist)
}

# Time the netlist against the constraints alone
if {$margin} {
    read_sdc $arg(sdc)
}

# Report
puts "==== results"
report_results
puts "==== cell usage"
report_cell_usage -flat
puts "==== worst path"
report_checks -path_delay max
puts "==== worst endpoints"
report_checks -path_delay max -path_count 10 -format end
puts "==== end"
