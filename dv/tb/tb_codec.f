rtl/pd_pkg.sv
rtl/pd_sat_counter.sv
rtl/pd_credit_count.sv
rtl/pd_codec_format.sv
rtl/pd_codec.sv
dv/tb/tb_codec.sv
dv/tb/pd_cover_codec.sv
dv/model/pd_codec_model.c
