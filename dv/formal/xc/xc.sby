# Cross-connect banks, copy and group selection, with the column buffers and the
# lane maps as cut points

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 110

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --blackboxed-module aoh_xc_buf --blackboxed-module aoh_xc_map --top aoh_xc_formal aoh_pkg.sv aoh_cfg_if.sv aoh_reg_if.sv aoh_tx_stream_if.sv aoh_ndf_if.sv aoh_tx_ca_if.sv aoh_ram_1p.sv aoh_ram_1r1w.sv aoh_xc_pkg.sv aoh_xc_map.sv aoh_xc_buf.sv aoh_xc.sv aoh_xc_formal.sv
cutpoint -blackbox
prep -top aoh_xc_formal

[files]
../../../rtl/aoh_pkg.sv
../../../rtl/if/aoh_cfg_if.sv
../../../rtl/if/aoh_reg_if.sv
../../../rtl/if/aoh_tx_stream_if.sv
../../../rtl/if/aoh_ndf_if.sv
../../../rtl/if/aoh_tx_ca_if.sv
../../../rtl/common/aoh_ram_1p.sv
../../../rtl/common/aoh_ram_1r1w.sv
../../../rtl/xc/aoh_xc_pkg.sv
../../../rtl/xc/aoh_xc_map.sv
../../../rtl/xc/aoh_xc_buf.sv
../../../rtl/xc/aoh_xc.sv
aoh_xc_formal.sv
