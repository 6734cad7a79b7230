# Sign-off figures of a routed block whose extraction stopped at shorts
# Extraction keeps no parasitics where nets touch, so we time the block on
# global-route estimates to still show its slacks beside the router's faults.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_1_fill.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]
estimate_parasitics -global_routing
set ::env(APY_PARASITICS) estimated
source $::env(PROJECT_DIR)/syn/signoff.tcl
