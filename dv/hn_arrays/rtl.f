rtl/common/lse_pkg.sv
rtl/common/lse_secded_pkg.sv
rtl/hn/lse_hn_pkg.sv
rtl/common/lse_secded_enc.sv
rtl/common/lse_secded_dec.sv
rtl/common/lse_ram_sp.sv
rtl/common/lse_ram_1r1w.sv
rtl/common/fakeram7_2048x39.sv
rtl/common/fakeram7_256x256.sv
rtl/common/fakeram7_128x64.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/fakeregfile_32x46.sv
rtl/hn/lse_hn_arr_sweep.sv
rtl/hn/lse_hn_arr_banks.sv
rtl/hn/lse_hn_arr_merge.sv
rtl/hn/lse_hn_inject.sv
rtl/hn/lse_hn_sc_tags.sv
rtl/hn/lse_hn_sc_data.sv
rtl/hn/lse_hn_sf_array.sv
rtl/hn/lse_hn_plru.sv
rtl/hn/lse_hn_arrays_chk.sv
rtl/hn/lse_hn_arr_bind.sv
