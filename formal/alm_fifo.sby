# asserts: 4
[tasks]
registered
fall_through

[options]
mode prove

[engines]
abc pdr

[script]
registered:   read_slang --top alm_fifo_formal alm_fifo.sv alm_fifo_formal.sv
fall_through: read_slang -D FORMAL_FALL_THROUGH --top alm_fifo_formal alm_fifo.sv alm_fifo_formal.sv
prep -top alm_fifo_formal

[files]
../rtl/common/alm_fifo.sv
alm_fifo_formal.sv
