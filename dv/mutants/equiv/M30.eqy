# M30: the extra loop iteration at e = FLIT_WORDS truncates to position 0 and
# repeats the e = 0 assignment, so the key port is unchanged
[gold]
read_slang rtl/apy_pkg.sv rtl/apy_fifo.sv rtl/apy_credit_tx.sv rtl/apy_read_pipe.sv rtl/apy_keyport.sv --top apy_keyport
prep -top apy_keyport
async2sync

[gate]
read_slang rtl/apy_pkg.sv rtl/apy_fifo.sv rtl/apy_credit_tx.sv rtl/apy_read_pipe.sv mutant/apy_keyport.sv --top apy_keyport
prep -top apy_keyport
async2sync

[strategy simple]
use sat
depth 5
