[tasks]
bmc
cover

[options]
# Reach a whole access of the response bound, first seen at step 63
bmc: mode bmc
bmc: depth 80
cover: mode cover
# Reach the response bound, first seen at step 63
cover: depth 64

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang aoh_pkg.sv aoh_cfg_if.sv aoh_reg_if.sv aoh_sync.sv aoh_rst_xing_half.sv aoh_rst_xing.sv aoh_csr_rx.sv aoh_csr.sv aoh_csr_cfg_stub.sv aoh_csr_formal_unit.sv aoh_csr_formal.sv --top aoh_csr_formal
prep -top aoh_csr_formal
setundef -zero -init
opt -full

[files]
../../../rtl/aoh_pkg.sv
../../../rtl/if/aoh_cfg_if.sv
../../../rtl/if/aoh_reg_if.sv
../../../rtl/common/aoh_sync.sv
../../../rtl/common/aoh_rst_xing_half.sv
../../../rtl/common/aoh_rst_xing.sv
../../../rtl/csr/aoh_csr_rx.sv
../../../rtl/csr/aoh_csr.sv
aoh_csr_cfg_stub.sv
aoh_csr_formal_unit.sv
aoh_csr_formal.sv
