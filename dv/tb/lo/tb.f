+incdir+dv/tb/lo
-f rtl/common.f
rtl/alarm/aoh_alarm_pkg.sv
-f rtl/lo/lo.f
-f dv/checkers/checkers_lo.f
dv/tb/lo/lo_model_pkg.sv
dv/tb/lo/tb_lo.sv
