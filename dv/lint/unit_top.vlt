// =============================================================================
// unit_top.vlt : lint waivers for one unit linted as the top
// =============================================================================

`verilator_config

// The interface ports of a unit top have no driver or load in the design, so
// their signals read as undriven or unused there. The interface instances
// take the port names, which a signal of the same name then hides.
lint_off -rule UNDRIVEN -file "*rtl/if/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
lint_off -rule VARHIDDEN -file "*rtl/if/*.sv"

// With the interfaces unconnected, the scoreboard counts of the read engine
// have no load at the eu_ms top. The same loop is used in the full build.
lint_off -rule UNUSEDLOOP -file "*rtl/ms/eu_ms_read.sv" -lines 195

// A port of the top becomes a C++ member, and Verilator flags the abort port
// of the read and write engines as a C library name there. Inside eu_ms it is
// a signal.
lint_off -rule SYMRSVDWORD -file "*rtl/ms/eu_ms_read.sv" -lines 12
lint_off -rule SYMRSVDWORD -file "*rtl/ms/eu_ms_write.sv" -lines 12
