# usage: tcl bv_gate_hold.tcl <top> <clock> <netlist file> <gates>
#
# <gates> is a comma-separated list of glob patterns on the gate instance
# path. A gate is checked if it matches a pattern and no pattern that starts
# with "!". Every gate and flop of the design is identified either way.
#
# Run right after proc and flatten, with bv_clk_gate kept as a cell. Later
# optimization can merge flops or fold a load condition into another cell, and
# the check needs the D and Q of every register as written.

if {$argc != 4} {
    error "usage: tcl bv_gate_hold.tcl <top> <clock> <netlist file> <gates>"
}
lassign $argv top root_clock netlist gate_patterns

# flop kinds the checks understand
set known_flops {$dff $dffe $adff $aldff}

# Storage with no reader goes first. These are the latches slang makes of
# loop variables in combinational blocks and the flops it makes of function
# locals in clocked ones, and any register that reaches no output.
yosys opt_clean

# any other storage must be absent
yosys select -assert-none {t:$mem*} {t:$ff} {t:$adffe} {t:$aldffe} {t:$sdff} {t:$sdffe} \
    {t:$sdffce} {t:$dffsr} {t:$dffsre} {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr} {t:$_*}

set dump [yosys tee -q -s result.string dump t:bv_clk_gate {t:$dff} {t:$dffe} {t:$adff} {t:$aldff}]

# cells, each a dict of kind, name, parameters and connections
set cells {}
set cell {}
foreach line [split $dump "\n"] {
    set line [string trim $line]
    if {[regexp {^cell (\S+) (\S+)$} $line -> kind name]} {
        set cell [dict create kind $kind name $name param {} conn {}]
    } elseif {$cell eq ""} {
        continue
    } elseif {[regexp {^parameter \\(\S+) (.+)$} $line -> key value]} {
        dict set cell param $key $value
    } elseif {[regexp {^connect \\(\S+) (.+)$} $line -> key value]} {
        dict set cell conn $key $value
    } elseif {$line eq "end"} {
        lappend cells $cell
        set cell {}
    }
}

# gates by their gated clock
set gates {}
set gate_of_clock {}
foreach cell $cells {
    if {[dict get $cell kind] ne "\\bv_clk_gate"} {
        continue
    }
    set name [dict get $cell name]
    foreach port {clk en test_en gclk} {
        if {![dict exists $cell conn $port]} {
            error "gate $name has no $port connection"
        }
    }
    if {[dict get $cell conn clk] ne "\\$root_clock"} {
        error "gate $name is clocked by [dict get $cell conn clk], not by $root_clock"
    }
    set gclk [dict get $cell conn gclk]
    if {[dict exists $gate_of_clock $gclk]} {
        error "gates [dict get $gate_of_clock $gclk] and $name drive the same clock $gclk"
    }
    dict set gate_of_clock $gclk $name
    dict set gates $name $cell
}
if {[dict size $gates] == 0} {
    error "no bv_clk_gate cell found"
}

# every flop is on the root clock or on exactly one gate
set ungated 0
set ungated_bits 0
set flops_of {}
foreach cell $cells {
    set kind [dict get $cell kind]
    if {$kind eq "\\bv_clk_gate"} {
        continue
    }
    set name [dict get $cell name]
    if {[lsearch -exact $known_flops $kind] < 0} {
        error "flop $name is a $kind, which the checks do not handle"
    }
    set clock [dict get $cell conn CLK]
    if {$clock eq "\\$root_clock"} {
        incr ungated
        incr ungated_bits [dict get $cell param WIDTH]
        continue
    }
    if {![dict exists $gate_of_clock $clock]} {
        error "flop $name is clocked by $clock, which is neither $root_clock nor a gate output"
    }
    if {[string index [dict get $cell param CLK_POLARITY] end] ne "1"} {
        error "flop $name behind a gate samples the falling edge"
    }
    dict lappend flops_of [dict get $gate_of_clock $clock] $cell
}

set id 0
set text {}

proc new_wire {width} {
    global id text
    incr id
    set wire "\$gate_hold\$$id"
    append text "  wire width $width $wire\n"
    return $wire
}

proc add_cell {kind params conns} {
    global id text
    incr id
    append text "  cell $kind \$gate_hold\$$id\n"
    foreach {key value} $params {
        append text "    parameter \\$key $value\n"
    }
    foreach {key value} $conns {
        append text "    connect \\$key $value\n"
    }
    append text "  end\n"
}

# y = (a == b), widths equal
proc add_eq {width a b} {
    set y [new_wire 1]
    add_cell \$eq [list A_SIGNED 0 B_SIGNED 0 A_WIDTH $width B_WIDTH $width Y_WIDTH 1] \
        [list A $a B $b Y $y]
    return $y
}

proc add_or {a b} {
    set y [new_wire 1]
    add_cell \$logic_or [list A_SIGNED 0 B_SIGNED 0 A_WIDTH 1 B_WIDTH 1 Y_WIDTH 1] \
        [list A $a B $b Y $y]
    return $y
}

proc add_reduce {kind bits} {
    set width [llength $bits]
    set y [new_wire 1]
    add_cell $kind [list A_SIGNED 0 A_WIDTH $width Y_WIDTH 1] \
        [list A "\{ [join [lreverse $bits] { }] \}" Y $y]
    return $y
}

proc checked {gate} {
    global gate_patterns
    set path [string range $gate 1 end]
    set hit 0
    foreach pattern [split $gate_patterns ","] {
        if {[string index $pattern 0] eq "!"} {
            if {[string match [string range $pattern 1 end] $path]} {
                return 0
            }
        } elseif {[string match $pattern $path]} {
            set hit 1
        }
    }
    return $hit
}

set gated 0
set gated_bits 0
set checked_gates 0
set checked_flops 0
set empty {}
dict for {gate gate_cell} $gates {
    if {![dict exists $flops_of $gate]} {
        lappend empty $gate
        continue
    }
    foreach flop [dict get $flops_of $gate] {
        incr gated
        incr gated_bits [dict get $flop param WIDTH]
    }
    if {![checked $gate]} {
        continue
    }
    incr checked_gates
    set flops [dict get $flops_of $gate]
    set held {}
    foreach flop $flops {
        set width [dict get $flop param WIDTH]
        set conn [dict get $flop conn]
        set param [dict get $flop param]
        set same [add_eq $width [dict get $conn D] [dict get $conn Q]]
        switch -- [dict get $flop kind] {
            {$dffe} {
                set load [add_eq 1 [dict get $conn EN] "1'[string index [dict get $param EN_POLARITY] end]"]
                set same [add_or $same [add_reduce \$logic_not [list $load]]]
            }
            {$adff} {
                set reset [add_eq 1 [dict get $conn ARST] "1'[string index [dict get $param ARST_POLARITY] end]"]
                set same [add_or $same $reset]
            }
            {$aldff} {
                set reset [add_eq 1 [dict get $conn ALOAD] "1'[string index [dict get $param ALOAD_POLARITY] end]"]
                set same [add_or $same $reset]
            }
        }
        lappend held $same
        incr checked_flops
    }
    set gate_conn [dict get $gate_cell conn]
    set open [add_reduce \$reduce_or [list [dict get $gate_conn en] [dict get $gate_conn test_en]]]
    set all_held [add_reduce \$reduce_and $held]
    set ok [add_or $open $all_held]
    append text "  attribute \\src \"gate [string range $gate 1 end], [llength $flops] flops\"\n"
    append text "  cell \$assert \\gate_hold.[string range $gate 1 end]\n"
    append text "    connect \\A $ok\n"
    append text "    connect \\EN 1'1\n"
    append text "  end\n"
}

if {[llength $empty] > 0} {
    error "gates with no flop behind them: [join $empty {, }]"
}
if {$gated == 0} {
    error "no flop is clocked by a gate"
}
if {$checked_gates == 0} {
    error "no gate matches $gate_patterns"
}
yosys log "gate hold: [dict size $gates] gates, $gated gated flops of $gated_bits bits, $ungated flops of $ungated_bits bits on $root_clock"
yosys log "gate hold: $checked_gates gates and $checked_flops flops checked for $gate_patterns"

# put the checks into the top module and read the design back
yosys write_rtlil $netlist
set file [open $netlist r]
set lines [split [read $file] "\n"]
close $file
set top_line [lsearch -exact $lines "module \\$top"]
if {$top_line < 0} {
    error "module $top not found in $netlist"
}
set end_line [lsearch -exact -start $top_line $lines "end"]
set lines [linsert $lines $end_line [string trimright $text "\n"]]
set file [open $netlist w]
puts -nonewline $file [join $lines "\n"]
close $file
yosys design -reset
yosys read_rtlil $netlist
