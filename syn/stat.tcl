# ============================================================================
# stat.tcl : cells per module of a unit build, hierarchy kept
# ============================================================================
yosys -import

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/fakeregfile_128x64.lib \
  $lib_dir/fakeregfile_64x64.lib \
  $lib_dir/fakeregfile_32x46.lib]

set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
  read_liberty -lib -overwrite $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

# ----------------------------------------------------------------------------
# Synthesis without flattening
# ----------------------------------------------------------------------------
# The steps follow the flow's synthesis script, with the same ABC script and
# clock period, so that the module totals add up to about the flat figure.
read_rtlil $::env(NMT_RTLIL)
hierarchy -check -top $::env(NMT_TOP)
synth -run :fine -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
synth -top $::env(NMT_TOP) -run fine: -noabc \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
opt -purge
dfflibmap {*}$lib_args {*}$dont_use
opt
setundef -zero
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args {*}$dont_use \
  -constr $::env(NMT_CONSTR) -D $::env(NMT_PERIOD)
opt_clean -purge

tee -o $::env(NMT_STAT) stat {*}$lib_args
