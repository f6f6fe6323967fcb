`verilator_config

// Package constants serve every build, and a build need not use each one
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/build/*"
