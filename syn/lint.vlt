`verilator_config
// Shared package: not every width is used by every build
lint_off -rule UNUSEDPARAM -file "*/jd_pkg.sv"
// The synchronized reset drives asynchronous reset pins by design
lint_off -rule SYNCASYNCNET -file "*/jd_rst_sync.sv"
