rtl/bermon/aoh_bermon_pkg.sv
rtl/bermon/aoh_bermon_lane.sv
rtl/bermon/aoh_bermon_line.sv
rtl/bermon/aoh_bermon_regs.sv
rtl/bermon/aoh_bermon_vt.sv
rtl/bermon/aoh_bermon.sv
