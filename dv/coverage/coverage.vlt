`verilator_config

// Count line and branch coverage in the RTL only. Covergroups in these files still count.
coverage_off -file "dv/*"
coverage_off -file "rtl/sim/*"
