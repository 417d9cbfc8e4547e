alm_sb_codec_tb.sv
