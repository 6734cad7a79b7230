[tasks]
front
middle
back
tree
level1
level2
level3
level4
level5
accumulate
cancel
defined
congruent
bound
range

[options]
front: mode bmc
front: depth 2
middle: mode bmc
middle: depth 2
back: mode bmc
back: depth 2
tree: mode bmc
tree: depth 1
level1: mode bmc
level1: depth 1
level2: mode bmc
level2: depth 1
level3: mode bmc
level3: depth 1
level4: mode bmc
level4: depth 1
level5: mode bmc
level5: depth 1
accumulate: mode bmc
accumulate: depth 2
cancel: mode bmc
cancel: depth 1
defined: mode bmc
defined: depth 1
congruent: mode bmc
congruent: depth 1
bound: mode bmc
bound: depth 1
range: mode bmc
range: depth 1
timeout 300

[engines]
front: smtbmc yices
middle: smtbmc yices
back: smtbmc yices
tree: smtbmc bitwuzla
level1: smtbmc bitwuzla
level2: smtbmc bitwuzla
level3: smtbmc bitwuzla
level4: smtbmc bitwuzla
level5: smtbmc bitwuzla
accumulate: smtbmc bitwuzla
cancel: smtbmc bitwuzla
defined: smtbmc bitwuzla
congruent: smtbmc bitwuzla
bound: smtbmc bitwuzla
range: smtbmc yices

[script]
front: read_slang -D APY_FV_FRONT -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_step_fv
middle: read_slang -D APY_FV_MIDDLE -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_step_fv
back: read_slang -D APY_FV_BACK -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_step_fv
tree: read_slang -D APY_FV_TREE -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_step_fv
level1: read_slang -D APY_FV_LEVEL1 -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_step_fv
level2: read_slang -D APY_FV_LEVEL2 -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_step_fv
level3: read_slang -D APY_FV_LEVEL3 -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_step_fv
level4: read_slang -D APY_FV_LEVEL4 -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_step_fv
level5: read_slang -D APY_FV_LEVEL5 -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_step_fv
accumulate: read_slang -D APY_FV_ACCUMULATE -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_step_fv
cancel: read_slang -D APY_FV_CANCEL -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_result_fv
defined: read_slang -D APY_FV_DEFINED -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_result_fv
congruent: read_slang -D APY_FV_CONGRUENT -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_result_fv
bound: read_slang -D APY_FV_BOUND -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_result_fv
range: read_slang -D APY_FV_RANGE -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_result_fv
front: prep -top apy_rns_lane_step_fv
middle: prep -top apy_rns_lane_step_fv
back: prep -top apy_rns_lane_step_fv
tree: prep -top apy_rns_lane_step_fv
level1: prep -top apy_rns_lane_step_fv
level2: prep -top apy_rns_lane_step_fv
level3: prep -top apy_rns_lane_step_fv
level4: prep -top apy_rns_lane_step_fv
level5: prep -top apy_rns_lane_step_fv
accumulate: prep -top apy_rns_lane_step_fv
cancel: prep -top apy_rns_lane_result_fv
defined: prep -top apy_rns_lane_result_fv
congruent: prep -top apy_rns_lane_result_fv
bound: prep -top apy_rns_lane_result_fv
range: prep -top apy_rns_lane_result_fv

[files]
rtl ../../../../rtl
apy_rns_lane_fv_pkg.sv
apy_rns_lane_fv.sv
