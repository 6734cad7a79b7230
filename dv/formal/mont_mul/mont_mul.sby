[tasks]
pipeline
cancel
result

[options]
pipeline: mode prove
pipeline: depth 1
cancel: mode bmc
cancel: depth 1
result: mode bmc
result: depth 1
timeout 600

[engines]
pipeline: smtbmc bitwuzla
cancel: smtbmc bitwuzla
result: smtbmc yices

[script]
pipeline: read_slang -y rtl apy_mont_mul_fv_pkg.sv apy_mont_mul_fv.sv --top apy_mont_mul_fv
cancel: read_slang -D APY_FV_CHECK_CANCEL -y rtl apy_mont_mul_fv_pkg.sv apy_mont_mul_fv.sv --top apy_mont_mul_result_fv
result: read_slang -D APY_FV_ASSUME_CANCEL -D APY_FV_CHECK_RESULT -y rtl apy_mont_mul_fv_pkg.sv apy_mont_mul_fv.sv --top apy_mont_mul_result_fv
pipeline: prep -top apy_mont_mul_fv
~pipeline: prep -top apy_mont_mul_result_fv

[files]
rtl ../../../rtl
apy_mont_mul_fv_pkg.sv
apy_mont_mul_fv.sv
