`verilator_config
// The package holds constants for every unit and build; not every build uses each one
lint_off -rule UNUSEDPARAM -file "*rtl/ym_pkg.sv"
// The macro models follow the PDK's file naming, not the module-per-file rule of the project
lint_off -rule DECLFILENAME -file "*rtl/lib/macros/*"
