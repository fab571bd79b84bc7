// Per-VT records from aoh_lo, at most one per cycle

interface aoh_vt_evt_if;
  import aoh_pkg::*;

  logic    valid;
  vt_t     vt;
  vt_evt_t evt;
  logic    sdh;

  modport src(output valid, output vt, output evt, output sdh);
  modport snk(input valid, input vt, input evt, input sdh);
endinterface
