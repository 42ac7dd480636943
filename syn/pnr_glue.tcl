yosys -import
set top $::env(TIC_TOP)
set blackboxes $::env(TIC_BLACKBOXES)

# BLACK-BOX PORTS
# The port directions come from the sources, read with the same defines and cell libraries as the
# flow.
foreach lib $::env(TIC_LIBS) {
  read_liberty -lib $lib
}
set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions --disable-instance-caching=false \
  --top $top]
foreach define $::env(TIC_DEFINES) {
  if { $define ne "-D" } {
    lappend slang_args -D $define
  }
}
foreach module $blackboxes {
  lappend slang_args --blackboxed-module $module
}
read_slang {*}$slang_args {*}$::env(TIC_VERILOG_FILES)
delete $top

# MAPPED NETLIST
read_verilog $::env(TIC_GLUE_NETLIST)
hierarchy -top $top

# PINS TO PORTS
# Clock and reset stay inside, so the clock tree and the reset have no output port.
set cells {}
foreach module $blackboxes {
  lappend cells $top/t:$module
}
expose -evert -sep _ {*}$cells
delete -port $top/w:*_clk_i $top/w:*_rst_ni
opt_clean -purge

# PASS-THROUGH PORTS
# A port bit that only buffers another port is a wire of the parent, with no logic of the unit to
# place, so it is dropped together with the input that is left without a load. The ports are split
# into bits first, because such bits share a bus with bits that carry logic.
splitnets -ports -format _
insbuf -buf BUFx2_ASAP7_75t_R A Y
select -set through $top/i:* %co1 $top/t:BUF* %i %co1 $top/o:* %i
delete -port @through
opt_clean -purge
select -set loaded $top/c:* %ci1 $top/i:* %i
select -set unloaded $top/i:* @loaded %d
delete -port @unloaded
opt_clean -purge
select -clear
write_verilog -noattr $::env(TIC_GLUE_OUT)
