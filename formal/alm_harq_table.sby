# asserts: 2
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top alm_harq_table_formal alm_pkg.sv alm_harq_if.sv alm_harq_table.sv alm_harq_table_formal.sv
prep -top alm_harq_table_formal

[files]
../rtl/common/alm_pkg.sv
../rtl/common/alm_harq_if.sv
../rtl/job/alm_harq_table.sv
alm_harq_table_formal.sv
