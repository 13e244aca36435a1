`verilator_config
// Lint waivers for Verilator -Wall on the shipped builds. Each waiver names the
// file and signal it covers, with its reason in the comment above it.

// The shared package holds the constants of every unit, and a build need not
// use each of them
lint_off -rule UNUSEDPARAM -file "*rtl/grd_pkg.sv"
