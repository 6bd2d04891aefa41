`verilator_config
// Package accessor functions take a whole word or field and read only part of it.
lint_off -rule UNUSEDSIGNAL -file "*/sdl_pkg.sv"
// Build configurations and limits in the package are not all used by every build.
lint_off -rule UNUSEDPARAM -file "*/sdl_pkg.sv"
// Reset nets are also read by assertions (disable iff and checks during reset),
// which counts as synchronous use. Reset synchronizers are the only logic on them.
lint_off -rule SYNCASYNCNET
