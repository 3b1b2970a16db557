// ============================================================================
// waivers.vlt : lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package constants cover the whole register map and the layouts of both
// passes, and each build reads only those of the units it contains.
lint_off -rule UNUSEDPARAM -file "*pkg/bk_pkg.sv"

// The scheduler's busy flag is an observation point for the testbench, and
// nothing in the core needs it.
lint_off -rule UNUSEDSIGNAL -file "*top/bk_dtof_core.sv" -match "*dsp_busy*"

// The sensor-die variant has no histogram export, so the core's bank-read
// tap is left open there.
lint_off -rule PINCONNECTEMPTY -file "*top/bk_dtof_sensor.sv" -match "*o_tap_*"
