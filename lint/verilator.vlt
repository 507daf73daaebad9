`verilator_config
// Package constants serve units that a given lint top may leave out
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// Assertions read the asynchronous reset in disable iff, and are not synthesized
lint_off -rule SYNCASYNCNET
