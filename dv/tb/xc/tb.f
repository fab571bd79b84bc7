rtl/aoh_pkg.sv
rtl/if/aoh_cfg_if.sv
rtl/if/aoh_reg_if.sv
rtl/if/aoh_tx_stream_if.sv
rtl/if/aoh_ndf_if.sv
rtl/if/aoh_tx_ca_if.sv
rtl/common/aoh_ram_1p.sv
rtl/common/aoh_ram_1r1w.sv
rtl/xc/aoh_xc_pkg.sv
rtl/xc/aoh_xc_map.sv
rtl/xc/aoh_xc_buf.sv
rtl/xc/aoh_xc.sv
dv/checkers/aoh_window_chk.sv
dv/checkers/aoh_xc_chk.sv
dv/tb/xc/tb_xc.sv
