`verilator_config
// Waivers, one reason each
// Package constants serve units and software that do not all read every one
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
