`verilator_config
// The RNS pipeline imports the engine's packages for their shared types and
// control-port structs, and uses few of their sizes, which the engine's own
// lint checks
lint_off -rule UNUSEDPARAM -file "*rtl/apy_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/apy_dma_pkg.sv"
