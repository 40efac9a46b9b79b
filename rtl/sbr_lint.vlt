`verilator_config
// Waivers for the whole design, each with its reason

// Package constants serve every unit, the reduced build and the model, so a
// given build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The stream sideband field keeps the name abort of the interface document.
// The simulator renames it in its generated code.
lint_off -rule SYMRSVDWORD -file "*sbr_pkg.sv" -match "*abort*"
