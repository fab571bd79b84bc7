# Mutant 10: the capture of cnt_data in aoh_hopoh_lane, && changed to ||
# prove.py runs this from a work folder that holds rtl/, this folder and
# mutant/aoh_hopoh_lane.sv, the lane file with the mutant applied. The state and
# counter RAMs are the same black box in both designs.

[gold]
read_slang rtl/aoh_pkg.sv rtl/common/aoh_ram_1r1w.sv rtl/hopoh/aoh_hopoh_lane.sv dv/mutants/proofs/aoh_hopoh_lane_view.sv --top aoh_hopoh_lane_view --blackboxed-module aoh_ram_1r1w
prep -top aoh_hopoh_lane_view
flatten
memory_map
opt_clean

[gate]
read_slang rtl/aoh_pkg.sv rtl/common/aoh_ram_1r1w.sv mutant/aoh_hopoh_lane.sv dv/mutants/proofs/aoh_hopoh_lane_view.sv --top aoh_hopoh_lane_view --blackboxed-module aoh_ram_1r1w
prep -top aoh_hopoh_lane_view
flatten
memory_map
opt_clean

# The captured value differs between the designs, so it is not matched
[match *]
gold-nomatch *cnt_data*
gate-nomatch *cnt_data*

# Prove the acknowledge and the shown value in one partition, with the
# acknowledge register inside it, so that the proof sees both designs capture
# in the cycle before every acknowledge
[partition *]
sticky cnt_view*
sticky *cnt_ack*

# Prove the per-slot inputs and flags and the status outputs in a few wide
# partitions instead of one per bit
merge *exp_c*
merge *trace_stable*
merge *tim*
merge *status_word*
merge *evt_rec*

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
