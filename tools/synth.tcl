# Synthesis of one top at the slow corner, with key=value words from tools/synth.mk

proc fail {text} {
    puts stderr "synth.tcl: error: $text"
    exit 1
}

# Arguments
array set option {defines {} macro_libs {} dont_use {} resets {} threads 1 stages {} same_polarity 0 keep {} by_module 0}
foreach word $argv {
    if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
        fail "expected key=value, got '$word'"
    }
    set option($key) $value
}
foreach key {top files libs sdc out} {
    if {![info exists option($key)] || $option($key) eq ""} {
        fail "no $key= given"
    }
}

# File lists
# Paths in a list count from the folder that make runs in, as for -f.
proc expand_words {words sources_name includes_name} {
    upvar 1 $sources_name sources $includes_name includes
    set count [llength $words]
    for {set index 0} {$index < $count} {incr index} {
        set word [lindex $words $index]
        if {$word eq "-f"} {
            incr index
            set list_file [lindex $words $index]
            if {![file readable $list_file]} {
                fail "file list $list_file is missing"
            }
            set channel [open $list_file r]
            set text [read $channel]
            close $channel
            regsub -all -line {(//|#).*$} $text {} text
            expand_words $text sources includes
        } elseif {[string match +incdir+* $word]} {
            foreach folder [split [string range $word 8 end] +] {
                if {$folder ne ""} {
                    lappend includes $folder
                }
            }
        } elseif {[string match -* $word] || [string match +* $word]} {
            fail "file list word '$word' is not understood"
        } elseif {![file readable $word]} {
            fail "source $word is missing"
        } else {
            lappend sources $word
        }
    }
}

set sources {}
set includes {}
expand_words $option(files) sources includes
if {[llength $sources] == 0} {
    fail "no sources for $option(top)"
}

# Libraries
foreach library [concat $option(libs) $option(macro_libs)] {
    if {![file readable $library]} {
        fail "Liberty file $library is missing"
    }
}
read_liberty $option(libs)
if {[llength $option(macro_libs)] > 0} {
    read_liberty $option(macro_libs)
}
if {[llength $option(dont_use)] > 0} {
    set_dont_use $option(dont_use)
}
set_thread_count $option(threads)

# Netlists that are laid out and proved keep every register in its own
# polarity, which the rule must know before the design is linked.
if {$option(same_polarity)} {
    set_design_rules -same_polarity
}

# A run by module keeps every module, but optimises across the borders and then sorts the
# cells back into their modules, so its totals stay close to those of a flat run.
if {$option(by_module)} {
    set_keep_hierarchy -all -across
}

# Sources
# Every macro stays a black box with the pins of its Liberty view, even where
# a file list brings in its simulation model.
set read_options [list -top $option(top) -define SYNTHESIS]
foreach library $option(macro_libs) {
    lappend read_options -blackbox [file rootname [file tail $library]]
}
foreach name $option(defines) {
    lappend read_options -define $name
}
foreach folder $includes {
    lappend read_options -include $folder
}
read_rtl {*}$read_options {*}$sources

# Modules built once
# A kept module is built alone for the worst of its places and stays a
# module of the netlist, which keeps a block of many copies within memory.
if {[llength $option(keep)] > 0} {
    set_keep_hierarchy -ports {*}[split $option(keep) ,]
}
if {[llength $option(resets)] > 0} {
    set_reset_inputs {*}$option(resets)
}

# Constraints
read_sdc $option(sdc)

# Resets are unbuffered before placement, so their recovery paths are timed
# by the layout flow and not here.
foreach reset $option(resets) {
    set_false_path -from [get_ports $reset]
}

# Inner stages for the equivalence checker
if {$option(stages) ne ""} {
    synthesize -stages $option(stages)
} else {
    synthesize
}

# Results
file mkdir $option(out)
write_netlist $option(out)/$option(top).v
report_results > $option(out)/results.txt
report_worst_slack -max > $option(out)/wns.txt
report_checks -path_count 10 -format end > $option(out)/endpoints.txt
report_checks > $option(out)/worst_path.txt
report_estimate -path_count 4 > $option(out)/estimate.txt
report_cell_usage -flat > $option(out)/cells.txt
if {$option(by_module)} {
    report_cell_usage > $option(out)/cells_by_module.txt
}
report_design_area > $option(out)/area.txt
report_memories > $option(out)/memories.txt
report_check_types > $option(out)/design_rules.txt
