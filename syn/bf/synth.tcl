# =============================================================================
# synth.tcl : Yosys synthesis of eu_bf for ASAP7
# =============================================================================

yosys -import

set out    $::env(BF_SYN_OUT)
set macros $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cells  [lsort [glob $out/lib/asap7sc7p5t_*.lib]]
set seq    [glob $out/lib/asap7sc7p5t_SEQ_*.lib]

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------
foreach lib $cells {
  read_liberty -lib $lib
}
read_liberty -lib $macros/fakeregfile_128x64.lib

read_slang -DEU_ASAP7_MACROS --top eu_bf \
  rtl/pkg/eu_pkg.sv rtl/pkg/eu_code_pkg.sv \
  -f rtl/lib/files.f \
  rtl/bf/eu_bf_core.sv rtl/bf/eu_bf.sv

# -----------------------------------------------------------------------------
# Generic synthesis and mapping
# -----------------------------------------------------------------------------
synth -top eu_bf -flatten
opt_clean -purge

set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

dfflibmap -liberty [lindex $seq 0] {*}$dont_use

set constr $out/abc.constr
set fh [open $constr w]
puts $fh "set_driving_cell BUFx2_ASAP7_75t_R"
puts $fh "set_load 3.898"
close $fh

set liberty_args {}
foreach lib $cells {
  lappend liberty_args -liberty $lib
}
abc -D 2500 -constr $constr {*}$liberty_args {*}$dont_use

setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

tee -o $out/stat.txt stat {*}$liberty_args -liberty $macros/fakeregfile_128x64.lib
write_verilog -noattr -noexpr $out/eu_bf.v
