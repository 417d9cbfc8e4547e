# asserts: 7
# limit: 600
[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang --top alm_sb_codec_formal alm_pkg.sv alm_fifo.sv alm_sb_pack.sv alm_sb_unpack.sv alm_sb_codec_formal.sv
prep -top alm_sb_codec_formal
flatten
memory_map
opt_clean

[files]
../rtl/common/alm_pkg.sv
../rtl/common/alm_fifo.sv
../rtl/rr/alm_sb_pack.sv
../rtl/rr/alm_sb_unpack.sv
alm_sb_codec_formal.sv
