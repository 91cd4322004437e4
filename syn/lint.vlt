`verilator_config
// Shared package: not every width is used by every build
lint_off -rule UNUSEDPARAM -file "*/jd_pkg.sv"
