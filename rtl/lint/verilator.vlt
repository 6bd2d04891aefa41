`verilator_config
// Package accessor functions take a whole word or field and read only part of it.
lint_off -rule UNUSEDSIGNAL -file "*/sdl_pkg.sv"
// Build configurations and limits in the package are not all used by every build.
lint_off -rule UNUSEDPARAM -file "*/sdl_pkg.sv"
// Reset nets are also read by assertions (disable iff and checks during reset),
// which counts as synchronous use. Reset synchronizers are the only logic on them.
lint_off -rule SYNCASYNCNET
// The retry units take their sequence width and windows from the configuration under the
// names of the package's figures, which the proofs shrink.
lint_off -rule VARHIDDEN -file "*/sdl_rtx*.sv" -match "*'SEQ_W'*"
lint_off -rule VARHIDDEN -file "*/sdl_rrx*.sv" -match "*'SEQ_W'*"
lint_off -rule VARHIDDEN -file "*/sdl_rtx_bcast.sv" -match "*'B_WINDOW'*"
lint_off -rule VARHIDDEN -file "*/sdl_rrx_seq.sv" -match "*'DUP_RANGE'*"
lint_off -rule VARHIDDEN -file "*/sdl_rtx_resent.sv" -match "*'DUP_RANGE'*"
