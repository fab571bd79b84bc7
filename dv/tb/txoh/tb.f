rtl/aoh_pkg.sv
rtl/if/aoh_cfg_if.sv
rtl/if/aoh_reg_if.sv
rtl/if/aoh_tx_stream_if.sv
rtl/if/aoh_ndf_if.sv
rtl/if/aoh_tx_ca_if.sv
rtl/if/aoh_lo_add_if.sv
rtl/common/aoh_ram_1p.sv
rtl/common/aoh_ram_1r1w.sv
rtl/txoh/aoh_txoh_pkg.sv
rtl/txoh/aoh_txoh_dcc_fifo.sv
rtl/txoh/aoh_txoh_regs.sv
rtl/txoh/aoh_txoh_trace.sv
rtl/txoh/aoh_txoh_path.sv
rtl/txoh/aoh_txoh_line.sv
rtl/txoh/aoh_txoh.sv
dv/checkers/aoh_window_chk.sv
dv/checkers/aoh_txoh_chk.sv
dv/tb/txoh/tb_txoh.sv
