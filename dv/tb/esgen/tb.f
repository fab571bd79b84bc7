+incdir+dv/tb/esgen
rtl/aoh_pkg.sv
rtl/if/aoh_cfg_if.sv
rtl/if/aoh_reg_if.sv
rtl/if/aoh_rx_stream_if.sv
rtl/if/aoh_tx_stream_if.sv
rtl/if/aoh_ndf_if.sv
rtl/if/aoh_tx_ca_if.sv
rtl/if/aoh_es_rd_if.sv
rtl/if/aoh_lo_add_if.sv
rtl/common/aoh_sync.sv
rtl/common/aoh_rst_xing_half.sv
rtl/common/aoh_rst_xing.sv
rtl/common/aoh_afifo.sv
rtl/common/aoh_ram_1p.sv
rtl/common/aoh_ram_1r1w.sv
rtl/es/aoh_es_lane.sv
rtl/es/aoh_es.sv
rtl/ptrgen/aoh_ptrgen_pkg.sv
rtl/ptrgen/aoh_ptrgen_lane.sv
rtl/ptrgen/aoh_ptrgen.sv
rtl/xc/aoh_xc_pkg.sv
rtl/xc/aoh_xc_map.sv
rtl/xc/aoh_xc_buf.sv
rtl/xc/aoh_xc.sv
rtl/txoh/aoh_txoh_pkg.sv
rtl/txoh/aoh_txoh_dcc_fifo.sv
rtl/txoh/aoh_txoh_regs.sv
rtl/txoh/aoh_txoh_trace.sv
rtl/txoh/aoh_txoh_path.sv
rtl/txoh/aoh_txoh_line.sv
rtl/txoh/aoh_txoh.sv
dv/checkers/aoh_window_chk.sv
dv/checkers/aoh_afifo_chk.sv
dv/checkers/aoh_rst_xing_chk.sv
dv/checkers/aoh_es_chk.sv
dv/checkers/aoh_ptrgen_chk.sv
dv/checkers/aoh_xc_chk.sv
dv/checkers/aoh_txoh_chk.sv
dv/tb/esgen/tb_esgen.sv
