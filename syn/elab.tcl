set filelist $::env(TIC_FILELIST)
set top $::env(TIC_TOP)
set netlist $::env(TIC_ELAB_NETLIST)

# READ
yosys read_slang --ignore-assertions -f $filelist --top $top
yosys hierarchy -check -top $top

# UNDRIVEN NETS
# read_slang drives a signal that is never assigned from a constant X through a $buf cell. X
# constants on mux inputs are its don't-care values and are not reported.
yosys write_rtlil $netlist
set undriven 0
set type ""
set constant 0
set fh [open $netlist r]
while {[gets $fh line] >= 0} {
  if {[regexp {^\s*module (\S+)} $line -> module]} {
    set type ""
  } elseif {[regexp {^\s*cell (\S+) } $line -> type]} {
    set constant 0
  } elseif {[regexp {^\s*end\s*$} $line]} {
    set type ""
  } elseif {[regexp {^\s*connect (\S+) (.*)$} $line -> port value]} {
    if {$type eq "" && [regexp {\d+'[01]*x} $value]} {
      puts "Undriven: $module $port"
      incr undriven
    } elseif {$type eq "\$buf" && $port eq "\\A"} {
      set constant [regexp {\d+'[01]*x} $value]
    } elseif {$type eq "\$buf" && $port eq "\\Y" && $constant} {
      puts "Undriven: $module $value"
      incr undriven
    }
  }
}
close $fh
if {$undriven > 0} {
  error "$undriven signals are never driven"
}

# PROCESSES
yosys proc

# LATCHES
# An always_comb block that leaves a signal unassigned comes out of read_slang as a mux loop, which
# the loop check below reports.
yosys dump t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# LOOPS AND DRIVERS
# The check pass follows loops bit by bit. The scc pass works on whole cells and reports loops that
# only exist between different bits of one word, so it is not used.
yosys flatten
yosys check -assert
