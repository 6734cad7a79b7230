[tasks]
front
middle
back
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
accumulate: read_slang -D APY_FV_ACCUMULATE -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_step_fv
cancel: read_slang -D APY_FV_CANCEL -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_result_fv
defined: read_slang -D APY_FV_DEFINED -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_result_fv
congruent: read_slang -D APY_FV_CONGRUENT -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_result_fv
bound: read_slang -D APY_FV_BOUND -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_result_fv
range: read_slang -D APY_FV_RANGE -y rtl apy_rns_lane_fv_pkg.sv apy_rns_lane_fv.sv --top apy_rns_lane_result_fv
front: prep -top apy_rns_lane_step_fv
middle: prep -top apy_rns_lane_step_fv
back: prep -top apy_rns_lane_step_fv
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
