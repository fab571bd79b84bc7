// Slots of one round whose pointer carried a repaired NDF

interface aoh_ndf_if;
  import aoh_pkg::*;

  logic   [LANES-1:0] slot;
  round_t             round;

  modport src(output slot, output round);
  modport snk(input slot, input round);
endinterface
