// Receive side of the alarm unit

module aoh_alarm_rx
  import aoh_pkg::*;
  import aoh_alarm_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         xrst_n,
           aoh_cfg_if.snk                                cfg,
           aoh_line_status_if.snk                        line_st,
           aoh_ptr_evt_if.snk                            ptr_evt,
           aoh_poh_evt_if.snk                            poh_evt,
           aoh_sfsd_if.snk                               sfsd,
           aoh_rx_stream_if.snk                          rx,
           aoh_lo_drop_if.snk                            lo_drop,
    input  ca_enable_t                                   ca_enable,
    input  vt_record_t                                   vt_record,
    output logic                  [  RECORD_INDEX_W-1:0] sweep_index,
    output logic                                         sweep_phase,
    output logic                                         record_valid,
    output status_record_t                               record,
    output logic                  [         LANES*8-1:0] drop_data,
    output logic                  [           LANES-1:0] drop_spe,
    output logic                  [           LANES-1:0] drop_j1,
    output logic                  [           LANES-1:0] drop_v5,
    output logic                  [           LANES-1:0] drop_ais,
    output logic                  [QUARTERS*QTIME_W-1:0] drop_tag
);

  localparam logic [2:0] ERDI_NONE = 3'b001;
  localparam logic [2:0] ERDI_PAYLOAD = 3'b010;
  localparam logic [2:0] ERDI_SERVER = 3'b101;
  localparam logic [2:0] ERDI_CONNECTIVITY = 3'b110;
  localparam logic [REI_P_W:0] REI_P_SAT = (1 << REI_P_W) - 1;
  localparam logic [REI_L_ACC_W:0] REI_L_SAT = (1 << REI_L_ACC_W) - 1;

  typedef struct packed {
    logic ais;
    logic lop;
    logic ones;
  } ptr_flags_t;

  typedef struct packed {
    logic lom;
    logic pdi;
    logic rdi_p;
    logic vc_ais;
    logic tim;
    logic plm;
    logic uneq;
  } poh_flags_t;

  typedef struct packed {
    logic server;
    logic ones;
  } group_flags_t;

  localparam int STS12_PER_LANE = 4;

  ptr_flags_t ptr_table[LANES][ROUNDS];
  poh_flags_t poh_table[LANES][ROUNDS];
  logic [REI_P_W-1:0] rei_table[LANES][ROUNDS];
  head_state_t own_table[LANES][STS3_PER_LANE];
  head_state_t [LANES-1:0] own_now;
  logic [ROUNDS-1:0] ais_table[LANES];

  logic clearing;
  round_t sweep_round;
  logic slot_read;
  logic slot_send;
  logic port_send;
  logic vt_send;
  port_t send_port;

  // Step the sweep, clearing the tables in the first sweep after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_index <= '0;
      sweep_phase <= 1'b0;
      clearing    <= 1'b1;
    end else begin
      sweep_phase <= !sweep_phase;
      if (sweep_phase) begin
        if (sweep_index == RECORD_INDEX_W'(SWEEP_RECORDS - 1)) begin
          sweep_index <= '0;
          clearing    <= 1'b0;
        end else begin
          sweep_index <= sweep_index + 1'b1;
        end
      end
    end
  end

  assign sweep_round = round_t'(sweep_index);
  assign slot_read = !sweep_phase && (sweep_index < RECORD_INDEX_W'(SWEEP_SLOT_RECORDS));
  assign slot_send = sweep_phase && (sweep_index < RECORD_INDEX_W'(SWEEP_SLOT_RECORDS));
  assign port_send   = sweep_phase && (sweep_index >= RECORD_INDEX_W'(SWEEP_SLOT_RECORDS)) &&
      (sweep_index < RECORD_INDEX_W'(SWEEP_PORT_END));
  assign vt_send = sweep_phase && (VT_RECORDS != 0) && (sweep_index == RECORD_INDEX_W'(VT_RECORD));
  assign send_port = port_t'(sweep_index - RECORD_INDEX_W'(SWEEP_SLOT_RECORDS));

  // Register the port state
  logic [PORTS-1:0] port_fail;
  logic [PORTS-1:0] port_lost;
  port_flags_t [PORTS-1:0] port_flags;
  logic [PORTS-1:0][REI_L_ACC_W-1:0] rei_l_acc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_fail  <= '0;
      port_lost  <= '0;
      port_flags <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        port_fail[p] <= line_st.sec[p].los || line_st.sec[p].lof || line_st.line[p].ais_l ||
            (line_st.sec[p].tim_s && cfg.std[p] == STD_SDH && ca_enable.sdh_tim_s_ais[p]);
        port_lost[p] <= line_st.sec[p].los || line_st.sec[p].lof;
        port_flags[p] <= '{
            rdi_l: line_st.line[p].rdi_l,
            ais_l: line_st.line[p].ais_l,
            tim_s: line_st.sec[p].tim_s,
            lof: line_st.sec[p].lof,
            oof: line_st.sec[p].oof,
            los: line_st.sec[p].los
        };
      end
    end
  end

  // Sum the B2 errors of each port until its record is sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rei_l_acc <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        logic [  REI_L_ACC_W:0] sum;
        logic [REI_L_ACC_W-1:0] base;
        base = (port_send && send_port == port_t'(p)) ? '0 : rei_l_acc[p];
        sum  = {1'b0, base} + {1'b0, line_st.count[p].b2_errors};
        if (!line_st.count[p].valid) begin
          rei_l_acc[p] <= base;
        end else if (sum > REI_L_SAT) begin
          rei_l_acc[p] <= REI_L_ACC_W'(REI_L_SAT);
        end else begin
          rei_l_acc[p] <= sum[REI_L_ACC_W-1:0];
        end
      end
    end
  end

  // Take the server defects of a group, the signal fail of the selector
  // The all-ones pointer is left out because it forces AIS at once, before AIS-P is declared.
  function automatic logic group_server(input logic ais, input logic lop, input logic member_server,
                                        input logic vc_ais, input logic fail);
    return ais || lop || member_server || vc_ais || fail;
  endfunction

  // Compute the action of a head for its whole group
  function automatic slot_ca_t group_action(
      input ptr_flags_t ptr, input group_flags_t members, input logic uneq, input logic tim,
      input logic plm, input logic vc_ais, input std_e standard, input logic fail,
      input logic sdh_tim_ais, input logic sonet_tim_ais, input logic sonet_uneq_ais);
    logic server;
    logic ones;
    slot_ca_t result;
    server = group_server(ptr.ais, ptr.lop, members.server, vc_ais, fail);
    ones   = ptr.ones || members.ones;
    if (standard == STD_SDH) begin
      result.ais  = server || ones || uneq || (tim && sdh_tim_ais) || plm;
      result.rdi  = server || uneq || tim;
      result.erdi = {result.rdi, 2'b00};
    end else begin
      result.ais = server || ones || plm || (uneq && sonet_uneq_ais) || (tim && sonet_tim_ais);
      if (server) begin
        result.erdi = ERDI_SERVER;
      end else if (uneq || tim) begin
        result.erdi = ERDI_CONNECTIVITY;
      end else if (plm) begin
        result.erdi = ERDI_PAYLOAD;
      end else begin
        result.erdi = ERDI_NONE;
      end
      result.rdi = result.erdi[2];
    end
    return result;
  endfunction

  // Merge the LOP-C, AIS-C and all-ones state of every group
  group_flags_t sts3_flags[LANES][STS3_PER_LANE];
  group_flags_t sts12_flags[LANES][STS12_PER_LANE];
  group_flags_t [LANES-1:0] sts48_flags;
  group_flags_t [QUARTERS-1:0] sts192_flags;
  group_flags_t sts768_flags;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int p = 0; p < STS3_PER_LANE; p++) begin
        sts3_flags[l][p] = '0;
        for (int k = 0; k < ROUNDS / STS3_PER_LANE; k++) begin
          sts3_flags[l][p].server |= ptr_table[l][p+STS3_PER_LANE*k].ais ||
              ptr_table[l][p+STS3_PER_LANE*k].lop;
          sts3_flags[l][p].ones |= ptr_table[l][p+STS3_PER_LANE*k].ones;
        end
      end
      for (int m = 0; m < STS12_PER_LANE; m++) begin
        sts12_flags[l][m] = '0;
        for (int k = 0; k < STS3_PER_LANE / STS12_PER_LANE; k++) begin
          sts12_flags[l][m] |= sts3_flags[l][m+STS12_PER_LANE*k];
        end
      end
      sts48_flags[l] = '0;
      for (int m = 0; m < STS12_PER_LANE; m++) begin
        sts48_flags[l] |= sts12_flags[l][m];
      end
    end

    // Take lanes 4g to 4g + 3, or lanes g, g + 4, g + 8 and g + 12 in 1 x 768 mode
    for (int g = 0; g < QUARTERS; g++) begin
      sts192_flags[g] = '0;
      for (int i = 0; i < LANES_PER_QUARTER; i++) begin
        sts192_flags[g] |= (cfg.mode == LINE_1X768) ? sts48_flags[g+QUARTERS*i] :
            sts48_flags[LANES_PER_QUARTER*g+i];
      end
    end
    sts768_flags = '0;
    for (int l = 0; l < LANES; l++) begin
      sts768_flags |= sts48_flags[l];
    end
  end

  // Update the tables and read the swept round
  slot_flags_t [LANES-1:0] read_flags;
  logic [LANES-1:0][REI_P_W-1:0] read_rei;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    port_t lane_port_index;
    assign lane_port_index = lane_port(lane_t'(l), cfg.mode);

    // Clear the swept slot in the first sweep, then let the records overwrite it
    always_ff @(posedge clk) begin
      if (slot_read && clearing) begin
        // Start every slot in LOP, as the pointer interpreter does, so a through slot sends
        // AIS-P until its first pointer record shows it in frame
        ptr_table[l][sweep_round] <= '{ais: 1'b0, lop: 1'b1, ones: 1'b0};
        poh_table[l][sweep_round] <= '0;
      end

      if (ptr_evt.valid[l]) begin
        ptr_table[l][ptr_evt.round[l]] <= '{
            ais: ptr_evt.evt[l].ais,
            lop: ptr_evt.evt[l].lop,
            ones: ptr_evt.evt[l].ones
        };
      end

      if (poh_evt.valid[l]) begin
        poh_table[l][poh_evt.round[l]] <= '{
            lom: poh_evt.evt[l].lom,
            pdi: poh_evt.evt[l].pdi,
            rdi_p: poh_evt.evt[l].rdi,
            vc_ais: poh_evt.evt[l].vc_ais,
            tim: poh_evt.evt[l].tim,
            plm: poh_evt.evt[l].plm,
            uneq: poh_evt.evt[l].uneq
        };
      end
    end

    // Keep a count that arrives in the cycle its slot is read
    logic [  REI_P_W:0] rei_sum;
    logic [REI_P_W-1:0] rei_base;

    assign rei_base = (slot_read && sweep_round == poh_evt.round[l]) ? '0 :
        rei_table[l][poh_evt.round[l]];
    assign rei_sum = {1'b0, rei_base} + {1'b0, poh_evt.evt[l].b3_errors};

    always_ff @(posedge clk) begin
      if (slot_read) begin
        rei_table[l][sweep_round] <= '0;
      end
      if (poh_evt.valid[l]) begin
        rei_table[l][poh_evt.round[l]] <= (rei_sum > REI_P_SAT) ? REI_P_W'(REI_P_SAT) :
            rei_sum[REI_P_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (slot_read) begin
        read_flags[l] <= '{
            lom: poh_table[l][sweep_round].lom,
            pdi: poh_table[l][sweep_round].pdi,
            rdi_p: poh_table[l][sweep_round].rdi_p,
            vc_ais: poh_table[l][sweep_round].vc_ais,
            tim: poh_table[l][sweep_round].tim,
            plm: poh_table[l][sweep_round].plm,
            uneq: poh_table[l][sweep_round].uneq,
            lop: ptr_table[l][sweep_round].lop,
            ais: ptr_table[l][sweep_round].ais
        };
        read_rei[l] <= rei_table[l][sweep_round];
      end
    end

    // Decide the group at its head, so every member copies one result
    group_flags_t members;
    head_state_t  own;

    always_comb begin
      unique case (cfg.ctype[l][sweep_round[3:0]])
        CT_STS3C:   members = sts3_flags[l][sweep_round[3:0]];
        CT_STS12C:  members = sts12_flags[l][sweep_round[1:0]];
        CT_STS48C:  members = sts48_flags[l];
        CT_STS192C: members = sts192_flags[(cfg.mode == LINE_1X768) ? (l % 4) : (l / 4)];
        CT_STS768C: members = sts768_flags;
        default:    members = '0;
      endcase
    end

    assign own.sf = !clearing && sfsd.sf[l][sweep_round];
    assign own.sd = !clearing && sfsd.sd[l][sweep_round];
    assign own.server = !clearing && group_server(
        ptr_table[l][sweep_round].ais,
        ptr_table[l][sweep_round].lop,
        members.server,
        poh_table[l][sweep_round].vc_ais,
        port_fail[lane_port_index]
    );
    assign own.ca = clearing ? '0 : group_action(
        ptr_table[l][sweep_round],
        members,
        poh_table[l][sweep_round].uneq,
        poh_table[l][sweep_round].tim,
        poh_table[l][sweep_round].plm,
        poh_table[l][sweep_round].vc_ais,
        cfg.std[lane_port_index],
        port_fail[lane_port_index],
        ca_enable.sdh_tim_ais[lane_port_index],
        ca_enable.sonet_tim_ais[lane_port_index],
        ca_enable.sonet_uneq_ais[lane_port_index]
    );

    always_ff @(posedge clk) begin
      if (slot_read) begin
        own_now[l] <= own;
        if (sweep_round < round_t'(STS3_PER_LANE)) begin
          own_table[l][sweep_round[3:0]] <= own;
        end
      end
    end
  end

  // Take the head's action
  head_state_t [LANES-1:0] final_ca;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ctype_e ct;
      lane_t  head;
      ct   = cfg.ctype[l][sweep_round[3:0]];
      head = head_lane(ct, lane_t'(l), cfg.mode);
      unique case (ct)
        CT_STS3C:   final_ca[l] = own_table[l][sweep_round[3:0]];
        CT_STS12C:  final_ca[l] = own_table[l][{2'b00, sweep_round[1:0]}];
        CT_STS48C:  final_ca[l] = own_table[l][0];
        CT_STS192C: final_ca[l] = own_table[head][0];
        CT_STS768C: final_ca[l] = own_table[0][0];
        default:    final_ca[l] = own_now[l];
      endcase
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_ais
    always_ff @(posedge clk) begin
      if (slot_send) begin
        ais_table[l][sweep_round] <= final_ca[l].ca.ais && !clearing;
      end
    end
  end

  // Build the record
  lane_record_t [LANES-1:0] slot_payload;
  port_record_t port_payload;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      slot_payload[l] = '{
          ca: final_ca[l].ca,
          server: final_ca[l].server,
          sf: final_ca[l].sf,
          sd: final_ca[l].sd,
          rei: read_rei[l],
          flags: read_flags[l]
      };
    end
    port_payload = '{
        flags: port_flags[send_port],
        rdi_l: port_fail[send_port],
        sf: sfsd.sf_line[send_port],
        sd: sfsd.sd_line[send_port],
        rei_l: rei_l_acc[send_port],
        pass: line_st.pass[send_port]
    };
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !xrst_n) begin
      record_valid <= 1'b0;
    end else begin
      record_valid <= (slot_send || port_send || vt_send) && !clearing;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_send) begin
      record <= '{index: sweep_index, payload: slot_payload};
    end else if (port_send) begin
      record <= '{index: sweep_index, payload: PAYLOAD_W'(port_payload)};
    end else if (vt_send) begin
      record <= '{index: sweep_index, payload: PAYLOAD_W'(vt_record)};
    end
  end

  // Read the drop AIS of the group head, so a group switches in one cycle
  logic [LANES-1:0] head_ais;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      round_t round;
      round = rx.qt[l/LANES_PER_QUARTER].round;
      unique case (cfg.ctype[l][round[3:0]])
        CT_STS3C:   head_ais[l] = ais_table[l][{2'b00, round[3:0]}];
        CT_STS12C:  head_ais[l] = ais_table[l][{4'b0000, round[1:0]}];
        CT_STS48C:  head_ais[l] = ais_table[l][0];
        CT_STS192C: head_ais[l] = ais_table[head_lane(CT_STS192C, lane_t'(l), cfg.mode)][0];
        CT_STS768C: head_ais[l] = ais_table[0][0];
        default:    head_ais[l] = ais_table[l][round];
      endcase
    end
  end

  // Drive the drop bus one cycle after the stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_spe <= '0;
      drop_j1  <= '0;
      drop_v5  <= '0;
      drop_ais <= '0;
      drop_tag <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        logic   quiet;
        logic   ais;
        round_t round;
        port_t  port;
        round = rx.qt[l/LANES_PER_QUARTER].round;
        port = lane_port(lane_t'(l), cfg.mode);
        quiet = rx.hold[l/LANES_PER_QUARTER] || port_lost[port] || clearing;
        ais   = port_fail[port] || (!clearing && (head_ais[l] || ptr_table[l][round].ones))
            || lo_drop.ais[l];
        drop_spe[l] <= rx.spe[l] && !quiet;
        drop_j1[l]  <= rx.j1[l] && !quiet;
        drop_v5[l]  <= (rx.v5[l] || lo_drop.v5[l]) && !quiet;
        drop_ais[l] <= ais;
      end
      drop_tag <= rx.qt;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic   ais;
      round_t round;
      round = rx.qt[l/LANES_PER_QUARTER].round;
      ais = port_fail[lane_port(lane_t'(l), cfg.mode)] ||
          (!clearing && (head_ais[l] || ptr_table[l][round].ones)) || lo_drop.ais[l];
      drop_data[8*l+:8] <= ais ? 8'hFF : rx.data[l];
    end
  end

endmodule
