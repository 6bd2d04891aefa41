`verilator_config
// Package accessor functions take a whole word or field and read only part of it.
lint_off -rule UNUSEDSIGNAL -file "*/sdl_pkg.sv"
// Build configurations and limits in the package are not all used by every build.
lint_off -rule UNUSEDPARAM -file "*/sdl_pkg.sv"
