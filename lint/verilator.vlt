`verilator_config

// package constants serve every build and the register header, so some are unused in a given build
lint_off -rule UNUSEDPARAM -file "*rtl/jfh_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/jfh_reg_pkg.sv"
