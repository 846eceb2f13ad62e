`verilator_config

// Coverage of the shipped RTL only, so that the benches, checkers and RAM
// models build without counters. Their cover properties and covergroups
// are still counted, because coverage_off leaves user coverage on.
coverage_off -file "dv/*"
