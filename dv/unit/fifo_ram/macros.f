+define+APY_ASAP7_MACROS
dv/models/fakeregfile_128x64.sv
