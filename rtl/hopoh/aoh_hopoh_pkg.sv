// Path overhead types

package aoh_hopoh_pkg;
  import aoh_pkg::*;

  localparam int COUNT_W = 32;
  localparam int POH_BYTES = 9;

  typedef struct packed {
    logic  tim_en;
    logic  trace_16;
    byte_t exp_c2;
  } slot_cfg_t;

  localparam int CFG_W = $bits(slot_cfg_t);
  localparam slot_cfg_t CFG_RESET = '{tim_en: 1'b0, trace_16: 1'b0, exp_c2: 8'h01};

  typedef struct packed {
    logic [3:0] b3_spe;
    logic [3:0] rei_spe;
    byte_t      c2_cand;
    logic [2:0] c2_run;
    logic [3:0] rdi_run;
    logic [2:0] erdi_cand;
    logic [3:0] erdi_run;
    logic [3:0] lom_run;
  } poh_state_t;

  typedef struct packed {
    byte_t      acc_c2;
    logic       c2_valid;
    logic       rdi;
    logic [2:0] erdi;
    logic       lom;
    logic [1:0] h4_phase;
  } path_status_t;

  typedef struct packed {
    logic uneq;
    logic plm;
    logic pdi;
    logic vc_ais;
  } label_t;

  // One entry of a lane's slot table
  typedef struct packed {
    slot_cfg_t          cfg;
    logic [COUNT_W-1:0] b3_count;
    logic [COUNT_W-1:0] rei_count;
    path_status_t       status;
    poh_state_t         poh;
    logic               seen;
    logic [3:0]         next_place;
    logic               acc_ok;
    byte_t              acc_bip;
  } slot_entry_t;

  localparam slot_entry_t ENTRY_RESET = '{cfg: CFG_RESET, default: '0};

  // Region 5 accesses that a lane serves at the slot's turn
  typedef enum logic [2:0] {
    SLOT_READ_CFG,
    SLOT_WRITE_CFG,
    SLOT_READ_STATUS,
    SLOT_CLEAR_B3,
    SLOT_CLEAR_REI
  } slot_op_e;

  // Label defects from the accepted and the expected C2
  function automatic label_t label_defects(input byte_t accepted, input logic valid,
                                           input byte_t expected, input logic is_sdh);
    label_t lab;
    logic   match;
    lab.uneq = valid && (accepted == 8'h00);
    lab.vc_ais = valid && is_sdh && (accepted == 8'hFF);
    lab.pdi = valid && !is_sdh && (accepted >= 8'hE1) && (accepted <= 8'hFC);
    match = (accepted == expected) || (expected == 8'h01 && accepted != 8'h00) ||
        (accepted == 8'h01 && expected != 8'h00);
    lab.plm = valid && !match && !lab.uneq && !lab.vc_ais && !lab.pdi;
    return lab;
  endfunction

  // Add a count of 0 to 15 and stop at all ones
  // The upper bits are incremented from the stored count alone and selected by the carry of the
  // low nibble, which keeps the wide add off the path from the B3 compare.
  function automatic logic [COUNT_W-1:0] add_saturate(input logic [COUNT_W-1:0] count,
                                                      input logic [3:0] amount);
    logic [4:0] low;
    logic [COUNT_W-4:0] high;
    low  = {1'b0, count[3:0]} + {1'b0, amount};
    high = {1'b0, count[COUNT_W-1:4]} + 1'b1;
    if (!low[4]) begin
      return {count[COUNT_W-1:4], low[3:0]};
    end else if (high[COUNT_W-4]) begin
      return '1;
    end
    return {high[COUNT_W-5:0], low[3:0]};
  endfunction

  function automatic round_t next_round(input round_t round);
    return (round == round_t'(ROUNDS - 1)) ? '0 : round + 1'b1;
  endfunction

endpackage
