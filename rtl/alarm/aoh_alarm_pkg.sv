// Status channel records of the alarm unit

package aoh_alarm_pkg;
  import aoh_pkg::*;

  // The VT record follows the port records in builds with the low-order processor
`ifdef AOH_HAS_LO
  localparam int VT_RECORDS = 1;
`else
  localparam int VT_RECORDS = 0;
`endif

  localparam int SWEEP_SLOT_RECORDS = ROUNDS;
  localparam int SWEEP_PORT_END = ROUNDS + PORTS;
  localparam int SWEEP_RECORDS = ROUNDS + PORTS + VT_RECORDS;
  localparam int VT_RECORD = ROUNDS + PORTS;
  localparam int RECORD_INDEX_W = 6;
  localparam int REI_P_W = 4;
  localparam int REI_P_MAX = 8;
  localparam int REI_L_ACC_W = 16;
  localparam int REI_L_SUM_W = 13;
  localparam int REI_L_MAX_192 = 1536;
  localparam int REI_L_MAX_768 = 6144;

  // Own defects of a slot, bit 0 first as in SLOT_STATE
  typedef struct packed {
    logic lom;
    logic pdi;
    logic rdi_p;
    logic vc_ais;
    logic tim;
    logic plm;
    logic uneq;
    logic lop;
    logic ais;
  } slot_flags_t;

  localparam int SLOT_FLAGS_W = $bits(slot_flags_t);

  // Port defects, bit 0 first as in PORT_STATE
  typedef struct packed {
    logic rdi_l;
    logic ais_l;
    logic tim_s;
    logic lof;
    logic oof;
    logic los;
  } port_flags_t;

  localparam int PORT_FLAGS_W = $bits(port_flags_t);

  // Optional consequent actions, one bit per port, laid out as CA_ENABLE
  typedef struct packed {
    logic [PORTS-1:0] sdh_tim_s_ais;
    logic [PORTS-1:0] sonet_uneq_ais;
    logic [PORTS-1:0] sonet_tim_ais;
    logic [PORTS-1:0] sdh_tim_ais;
  } ca_enable_t;

  localparam int CA_ENABLE_W = $bits(ca_enable_t);
  localparam ca_enable_t CA_ENABLE_RESET = '{
      sdh_tim_s_ais: '1,
      sonet_uneq_ais: '0,
      sonet_tim_ais: '0,
      sdh_tim_ais: '1
  };

  // Group decision taken at the head and copied to the members
  typedef struct packed {
    slot_ca_t ca;
    logic     server;
    logic     sf;
    logic     sd;
  } head_state_t;

  typedef struct packed {
    slot_ca_t           ca;
    logic               server;
    logic               sf;
    logic               sd;
    logic [REI_P_W-1:0] rei;
    slot_flags_t        flags;
  } lane_record_t;

  typedef struct packed {
    port_flags_t            flags;
    logic                   rdi_l;
    logic                   sf;
    logic                   sd;
    logic [REI_L_ACC_W-1:0] rei_l;
    pass_bytes_t            pass;
  } port_record_t;

  // VT flags, bit 0 first as in VT_STATE
  typedef struct packed {
    logic rfi;
    logic rdi;
    logic tim;
    logic vc_ais;
    logic plm;
    logic uneq;
    logic lom;
    logic lop;
    logic ais;
  } vt_flags_t;

  localparam int VT_BLOCK = 16;
  localparam int VT_BLOCK_W = 7;
  localparam int VT_REI_W = 2;

  typedef logic [VT_BLOCK_W-1:0] vt_block_t;

  typedef struct packed {
    vt_flags_t flags;
    slot_ca_t  ca;
  } vt_entry_t;

`ifdef AOH_HAS_LO
  localparam int VT_FLAGS_W = $bits(vt_flags_t);
  localparam int VT_BLOCKS = VTS / VT_BLOCK;

  // A VT holds LOP-V and the server action until its first record
  localparam slot_ca_t VT_CA_SERVER = '{ais: 1'b1, rdi: 1'b1, erdi: 3'b101};
  localparam vt_entry_t VT_ENTRY_RESET = '{flags: '{lop: 1'b1, default: 1'b0}, ca: VT_CA_SERVER};
`endif

  typedef struct packed {
    vt_block_t                         block;
    vt_entry_t [VT_BLOCK-1:0]          entry;
    logic [VT_BLOCK-1:0][VT_REI_W-1:0] rei;
  } vt_record_t;

  localparam int PAYLOAD_W = LANES * $bits(lane_record_t);

  typedef struct packed {
    logic [RECORD_INDEX_W-1:0] index;
    logic [PAYLOAD_W-1:0]      payload;
  } status_record_t;

  localparam int RECORD_W = $bits(status_record_t);

endpackage
