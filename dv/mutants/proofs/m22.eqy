# Mutant 22: the highest-fill compare in aoh_es_lane, > changed to >=
# prove.py runs this from a work folder that holds rtl/, this folder and
# mutant/aoh_es_lane.sv, the lane file with the mutant applied. The store RAM
# is the same black box in both designs, so its inputs are proved equal and its
# outputs are matched.

[gold]
read_slang rtl/aoh_pkg.sv rtl/if/aoh_es_rd_if.sv rtl/common/aoh_ram_1r1w.sv rtl/es/aoh_es_lane.sv --top aoh_es_lane --blackboxed-module aoh_ram_1r1w
prep -top aoh_es_lane
flatten
memory_map
opt_clean

[gate]
read_slang rtl/aoh_pkg.sv rtl/if/aoh_es_rd_if.sv rtl/common/aoh_ram_1r1w.sv mutant/aoh_es_lane.sv --top aoh_es_lane --blackboxed-module aoh_ram_1r1w
prep -top aoh_es_lane
flatten
memory_map
opt_clean

# Prove each per-slot table in one partition instead of one per entry
[partition *]
merge *fill_max*
merge *fill_min*
merge *read_position*
merge *slip_flag*

[strategy sat]
use sat
depth 2
