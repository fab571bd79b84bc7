[tasks]
prove
bound
bmc
cover
time
time_cover

[options]
# Run both domains on one clock in the tasks that take it. The traces of one
# clock are also traces of two, so the covers reach their triggers sooner.
prove: multiclock off
bound: multiclock on
bmc: multiclock on
cover: multiclock off
time: multiclock off
time_cover: multiclock off
prove: mode prove
bound: mode prove
bmc: mode bmc
bmc: depth 40
time: mode prove
cover: mode cover
cover: depth 40
time_cover: mode cover
time_cover: depth 50

[engines]
prove: abc pdr
bound: abc pdr
bmc: abc bmc3
time: abc pdr
cover: smtbmc yices
time_cover: smtbmc yices

[script]
prove: read_slang aoh_sync.sv aoh_rst_xing_half.sv aoh_rst_xing.sv aoh_clock_ratio.sv aoh_rst_xing_formal.sv --top aoh_rst_xing_formal -G CHECK=0
bound: read_slang aoh_sync.sv aoh_rst_xing_half.sv aoh_rst_xing.sv aoh_clock_ratio.sv aoh_rst_xing_formal.sv --top aoh_rst_xing_formal -G CHECK=1
bmc: read_slang aoh_sync.sv aoh_rst_xing_half.sv aoh_rst_xing.sv aoh_clock_ratio.sv aoh_rst_xing_formal.sv --top aoh_rst_xing_formal -G CHECK=0
cover: read_slang aoh_sync.sv aoh_rst_xing_half.sv aoh_rst_xing.sv aoh_clock_ratio.sv aoh_rst_xing_formal.sv --top aoh_rst_xing_formal -G CHECK=0
time: read_slang aoh_sync.sv aoh_rst_xing_half.sv aoh_rst_xing.sv aoh_clock_ratio.sv aoh_rst_xing_formal.sv --top aoh_rst_xing_formal -G CHECK=2
time_cover: read_slang aoh_sync.sv aoh_rst_xing_half.sv aoh_rst_xing.sv aoh_clock_ratio.sv aoh_rst_xing_formal.sv --top aoh_rst_xing_formal -G CHECK=2
prep -top aoh_rst_xing_formal

[files]
../../../rtl/common/aoh_sync.sv
../../../rtl/common/aoh_rst_xing_half.sv
../../../rtl/common/aoh_rst_xing.sv
../lib/aoh_clock_ratio.sv
aoh_rst_xing_formal.sv
