dv/checkers/aoh_lo_vt_gap_chk.sv
dv/checkers/aoh_lo_rx_ptr_chk.sv
dv/checkers/aoh_lo_rx_poh_chk.sv
dv/checkers/aoh_lo_j2_chk.sv
dv/checkers/aoh_lo_regs_chk.sv
dv/checkers/aoh_lo_tx_chk.sv
dv/checkers/aoh_lo_tx_regs_chk.sv
dv/checkers/aoh_alarm_vt_chk.sv
