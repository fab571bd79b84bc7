[tasks]
prove
cover
reset
reset_one
reset_cover

[options]
prove: multiclock on
cover: multiclock on
reset: multiclock on
# Run both domains on one clock, which reaches reads after resets of both
# domains within the depth (covers at cycles 28 and 29)
reset_one: multiclock off
reset_cover: multiclock off
prove: mode prove
cover: mode cover
cover: depth 50
reset: mode bmc
reset: depth 40
reset_one: mode bmc
reset_one: depth 60
reset_cover: mode cover
reset_cover: depth 32

[engines]
prove: abc pdr
reset: abc bmc3
reset_one: abc bmc3
cover: smtbmc yices
reset_cover: smtbmc yices

[script]
prove: read_slang aoh_sync.sv aoh_afifo.sv aoh_afifo_formal.sv --top aoh_afifo_formal
cover: read_slang aoh_sync.sv aoh_afifo.sv aoh_afifo_formal.sv --top aoh_afifo_formal
reset: read_slang aoh_sync.sv aoh_rst_xing_half.sv aoh_rst_xing.sv aoh_afifo.sv aoh_clock_ratio.sv aoh_afifo_reset_formal.sv --top aoh_afifo_reset_formal
reset_one: read_slang aoh_sync.sv aoh_rst_xing_half.sv aoh_rst_xing.sv aoh_afifo.sv aoh_clock_ratio.sv aoh_afifo_reset_formal.sv --top aoh_afifo_reset_formal
reset_cover: read_slang aoh_sync.sv aoh_rst_xing_half.sv aoh_rst_xing.sv aoh_afifo.sv aoh_clock_ratio.sv aoh_afifo_reset_formal.sv --top aoh_afifo_reset_formal
prove: prep -top aoh_afifo_formal
cover: prep -top aoh_afifo_formal
reset: prep -top aoh_afifo_reset_formal
reset_one: prep -top aoh_afifo_reset_formal
reset_cover: prep -top aoh_afifo_reset_formal

[files]
../../../rtl/common/aoh_sync.sv
../../../rtl/common/aoh_rst_xing_half.sv
../../../rtl/common/aoh_rst_xing.sv
../../../rtl/common/aoh_afifo.sv
../lib/aoh_clock_ratio.sv
aoh_afifo_formal.sv
aoh_afifo_reset_formal.sv
