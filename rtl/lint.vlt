`verilator_config

// The package holds constants for every unit and for software-visible
// encodings, so a build that leaves one unused is expected.
lint_off -rule UNUSEDPARAM -file "*/rtl/ev_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/ev_pkg.sv"
