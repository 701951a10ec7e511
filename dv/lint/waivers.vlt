`verilator_config
// Macro simulation models carry a random power-up state and are not shipped
lint_off -rule INITIALDLY -file "*/rtl/mem/sim/*"
// Package constants are shared by every build, and no single build uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// fth_llr_pkg carries fth_llr's bank geometry, and the search unit imports it for the interface types only
lint_off -rule UNUSEDPARAM -file "*rtl/llr/fth_llr_pkg.sv"
// fth_pbch_pkg also carries the PBCH constants of the search unit
lint_off -rule UNUSEDPARAM -file "*rtl/pbch/fth_pbch_pkg.sv"
