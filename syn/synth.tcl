set filelist $::env(TIC_FILELIST)
set top $::env(TIC_TOP)
set out $::env(TIC_SYNTH_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow-corner RVT cells, as in the flow's WC corner
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}

# READ
# The RAM wrapper maps its large arrays to the fakeram macros, which stay black boxes here.
yosys read_slang --ignore-assertions -D TIC_ASAP7_MACROS -f $filelist dv/tb/tic_fakeram_models.sv \
  --top $top \
  --blackboxed-module fakeram7_256x256 \
  --blackboxed-module fakeram_256x128 \
  --blackboxed-module fakeram7_256x34

# GENERIC SYNTHESIS
yosys synth -flatten -top $top
yosys tee -q -o $out/generic.txt stat

# ASAP7 MAPPING
yosys dfflibmap {*}$lib_args
yosys abc -D 2350 {*}$lib_args
yosys opt_clean -purge
set stat_args $lib_args
foreach macro {fakeram7_256x256 fakeram_256x128 fakeram7_256x34} {
  lappend stat_args -liberty $lib_dir/$macro.lib
}
yosys tee -q -o $out/report.txt stat {*}$stat_args
yosys write_verilog -noattr $out/tic_top_synth.v
