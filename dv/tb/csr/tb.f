rtl/aoh_pkg.sv
rtl/if/aoh_cfg_if.sv
rtl/if/aoh_reg_if.sv
rtl/common/aoh_sync.sv
rtl/common/aoh_rst_xing_half.sv
rtl/common/aoh_rst_xing.sv
rtl/common/aoh_reg_absent.sv
rtl/csr/aoh_csr_cfg.sv
rtl/csr/aoh_csr_rx.sv
rtl/csr/aoh_csr.sv
dv/checkers/aoh_rst_xing_chk.sv
dv/checkers/aoh_csr_chk.sv
dv/tb/csr/tb_reg_unit.sv
dv/tb/csr/tb_csr.sv
