// Elastic store and pointer generator testbench

`timescale 1ps / 1ps

module tb_esgen;
  import aoh_pkg::*;

  localparam int TX_HALF = 10000;
  localparam int WATCHDOG_FRAMES = 400;
  localparam int CENTER = 8;
  localparam int NO_EVENT = -1;

  // Clocks and resets
  logic tx_clk;
  logic rx_clk;
  logic tx_rst_n;
  logic rx_rst_n;
  logic rx_xrst_n;
  logic tx_xrst_n;
  logic rx_busy_tx;
  int   rx_half;

  // Units and their connections
  aoh_cfg_if cfg_tx ();
  aoh_reg_if reg_es ();
  aoh_reg_if reg_gen ();
  aoh_rx_stream_if rx ();
  aoh_es_rd_if es_rd ();
  aoh_tx_ca_if ca ();
  aoh_tx_stream_if tx ();
  aoh_tx_stream_if tx_xc ();
  aoh_reg_if reg_xc ();
  aoh_reg_if reg_txoh ();
  aoh_reg_if reg_trace ();
  aoh_lo_add_if lo_add ();
  aoh_ndf_if repaired_ndf ();
  aoh_ndf_if spacing_hold ();

  aoh_rst_xing u_rst_xing (
      .clk_a        (rx_clk),
      .rst_a_n      (rx_rst_n),
      .clk_b        (tx_clk),
      .rst_b_n      (tx_rst_n),
      .xrst_a_n     (rx_xrst_n),
      .xrst_b_n     (tx_xrst_n),
      .peer_a_busy_b(rx_busy_tx)
  );

  aoh_es u_es (
      .rx_clk   (rx_clk),
      .rx_xrst_n(rx_xrst_n),
      .tx_clk   (tx_clk),
      .tx_rst_n (tx_rst_n),
      .tx_xrst_n(tx_xrst_n),
      .cfg_tx   (cfg_tx),
      .regs     (reg_es),
      .in       (rx),
      .rd       (es_rd)
  );

  aoh_ptrgen u_ptrgen (
      .clk  (tx_clk),
      .rst_n(tx_rst_n),
      .cfg  (cfg_tx),
      .regs (reg_gen),
      .es   (es_rd),
      .ca   (ca),
      .hold (spacing_hold),
      .out  (tx)
  );

  // Cross-connect and transmit overhead behind the pointer generator
  logic [LANES*8-1:0] line_data;
  logic [  LANES-1:0] add_req_spe;
  logic [  LANES-1:0] add_req_j1;
  logic [  LANES-1:0] add_req_v5;
  logic [QTIME_W-1:0] add_tag;
  logic [  PORTS-1:0] sdcc_ready;
  logic [  PORTS-1:0] ldcc_ready;

  aoh_xc u_xc (
      .clk  (tx_clk),
      .rst_n(tx_rst_n),
      .cfg  (cfg_tx),
      .regs (reg_xc),
      .ca   (ca),
      .in   (tx),
      .out  (tx_xc),
      .ndf  (repaired_ndf),
      .hold (spacing_hold)
  );

  aoh_txoh u_txoh (
      .clk        (tx_clk),
      .rst_n      (tx_rst_n),
      .cfg        (cfg_tx),
      .regs       (reg_txoh),
      .trace      (reg_trace),
      .in         (tx_xc),
      .ca         (ca),
      .lo         (lo_add),
      .ndf        (repaired_ndf),
      .line_data  (line_data),
      .add_req_spe(add_req_spe),
      .add_req_j1 (add_req_j1),
      .add_req_v5 (add_req_v5),
      .add_tag    (add_tag),
      .add_data   ('0),
      .sdcc_data  ('0),
      .sdcc_valid ('0),
      .sdcc_ready (sdcc_ready),
      .ldcc_data  ('0),
      .ldcc_valid ('0),
      .ldcc_ready (ldcc_ready)
  );

  assign lo_add.req_own = '0;
  assign lo_add.req_spe = '0;
  assign lo_add.req_v5 = '0;
  assign lo_add.own = '0;
  assign lo_add.data = '0;
  assign reg_txoh.req = 1'b0;
  assign reg_txoh.we = 1'b0;
  assign reg_txoh.addr = '0;
  assign reg_txoh.wdata = '0;
  assign reg_trace.req = 1'b0;
  assign reg_trace.we = 1'b0;
  assign reg_trace.addr = '0;
  assign reg_trace.wdata = '0;

  // Test selection
  string       test_name;
  int unsigned seed;
  int          ppm;
  int          run_frames;
  int          spacing;
  int          inc_level;
  int          dec_level;
  int          errors;
  bit          map_768;
  bit          map_768c;

  // Receive model state
  int          rx_row         [QUARTERS];
  int          rx_col         [QUARTERS];
  int          rx_round       [QUARTERS];
  int          rx_frame       [QUARTERS];
  int          rx_ptr         [   LANES] [ROUNDS];
  int          rx_action      [   LANES] [ROUNDS];
  int          rx_seq         [   LANES] [ROUNDS];
  longint      rx_count       [   LANES] [ROUNDS];
  realtime     rx_last        [   LANES] [ROUNDS];
  int          rx_drop        [   LANES] [ROUNDS];
  int          rx_move        [   LANES] [ROUNDS];
  int          rx_just        [   LANES] [ROUNDS];
  bit          rx_silent      [QUARTERS];
  bit          rx_mute        [   LANES] [ROUNDS];

  // Transmit monitor state
  bit          check_on;
  longint      tx_cycle;
  longint      tx_column;
  int          tx_frame;
  int          mon_prev       [   LANES] [ROUNDS];
  bit          mon_prev_ok    [   LANES] [ROUNDS];
  int          mon_h1         [   LANES] [ROUNDS];
  int          mon_ptr        [   LANES] [ROUNDS];
  bit          mon_ptr_ok     [   LANES] [ROUNDS];
  int          mon_expect     [   LANES] [ROUNDS];
  int          mon_mark       [   LANES] [ROUNDS];
  bit          mon_ais        [   LANES] [ROUNDS];
  int          mon_since      [   LANES] [ROUNDS];
  int          mon_inc        [   LANES] [ROUNDS];
  int          mon_dec        [   LANES] [ROUNDS];
  int          mon_ndf        [   LANES] [ROUNDS];
  int          mon_col_byte   [   LANES] [ROUNDS];
  longint      mon_col_stamp  [   LANES] [ROUNDS];
  int          mon_marks      [   LANES] [ROUNDS];
  bit          mon_two_marks  [   LANES] [ROUNDS];
  int          mon_length     [   LANES] [ROUNDS];
  int          mon_held       [   LANES] [ROUNDS];
  bit          mon_excused    [   LANES] [ROUNDS];
  int          length_errors;
  int          mark_count_errors;
  int          wrap_count;
  int          mon_breaks     [   LANES] [ROUNDS];
  int          seq_breaks;
  int          skew_errors;
  int          ptr_errors;
  int          mark_misses;
  int          spacing_errors;
  int          ais_bytes;
  int          ais_h1h2;

  // Output head monitor behind the transmit overhead unit
  int          out_frame;
  int          out_h1         [   LANES] [ROUNDS];
  int          out_ptr        [   LANES] [ROUNDS];
  bit          out_ptr_ok     [   LANES] [ROUNDS];
  int          out_since      [   LANES] [ROUNDS];
  bit          out_after_ndf  [   LANES] [ROUNDS];
  int          out_ndf_frame  [   LANES] [ROUNDS];
  int          out_ndfs;
  int          out_justs;
  int          out_late_justs;
  int          out_close;

  // Justification model per head
  bit          model_on       [   LANES] [ROUNDS];
  longint      model_base     [   LANES] [ROUNDS];
  longint      model_reads    [   LANES] [ROUNDS];
  longint      model_h1_in    [   LANES] [ROUNDS];
  longint      model_h2_in    [   LANES] [ROUNDS];
  int          model_quiet    [   LANES] [ROUNDS];
  int          model_inc      [   LANES] [ROUNDS];
  int          model_dec      [   LANES] [ROUNDS];
  int          model_fill_lo;
  int          model_fill_hi;

  // Test plan cover points
  typedef enum int {
    PG_INC,
    PG_DEC,
    PG_NDF,
    PG_AIS
  } pointer_event_e;

  typedef enum int {
    FILL_AT_INC,
    FILL_ABOVE_INC,
    FILL_BELOW_DEC,
    FILL_AT_DEC
  } fill_place_e;

  covergroup cover_esgen with function sample (pointer_event_e kind, ctype_e group);
    event_cp: coverpoint kind {
      bins inc = {PG_INC}; bins dec = {PG_DEC}; bins ndf = {PG_NDF}; bins ais = {PG_AIS};
    }
    group_cp: coverpoint group {
      bins sts1 = {CT_STS1};
      bins sts3c = {CT_STS3C};
      bins sts12c = {CT_STS12C};
      bins sts48c = {CT_STS48C};
      bins sts192c = {CT_STS192C};
      bins sts768c = {CT_STS768C};
    }
    ptrgen_event: cross event_cp, group_cp;
  endgroup

  // Fill of a head at an H1 where the spacing allows a justification
  covergroup cover_hysteresis with function sample (fill_place_e place);
    hysteresis: coverpoint place {
      bins inc_at_level = {FILL_AT_INC};
      bins hold_above_inc = {FILL_ABOVE_INC};
      bins hold_below_dec = {FILL_BELOW_DEC};
      bins dec_at_level = {FILL_AT_DEC};
    }
  endgroup

  cover_esgen cover_events = new;
  cover_hysteresis cover_levels = new;

  // Clocks
  initial begin
    tx_clk = 1'b0;
    forever #(TX_HALF) tx_clk = ~tx_clk;
  end

  initial begin
    rx_clk = 1'b0;
    #(3217);
    forever #(rx_half) rx_clk = ~rx_clk;
  end

  // Group geometry of the concatenation map
  function automatic ctype_e slot_type(input int lane, input int round);
    return cfg_tx.ctype[lane][round%16];
  endfunction

  function automatic int head_lane_of(input int lane, input int round);
    return int'(head_lane(slot_type(lane, round), lane_t'(lane), cfg_tx.mode));
  endfunction

  function automatic int head_round_of(input int lane, input int round);
    return int'(head_round(slot_type(lane, round), round_t'(round)));
  endfunction

  function automatic bit is_head(input int lane, input int round);
    return head_lane_of(lane, round) == lane && head_round_of(lane, round) == round;
  endfunction

  function automatic int port_of(input int lane);
    return map_768 ? 0 : lane / 4;
  endfunction

  // Pointer offset of a position, -1 outside the SPE columns
  function automatic int offset_of(input int row, input int col);
    if (col < TOH_COLS) begin
      return -1;
    end
    return ((row + 6) % 9) * SPE_COLS + col - TOH_COLS;
  endfunction

  function automatic int wrap(input int value);
    return (value % OFFSETS + OFFSETS) % OFFSETS;
  endfunction

  // Concatenation maps
  task automatic load_map();
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < STS3_PER_LANE; r++) begin
        ctype_e ct;
        if (map_768c) begin
          ct = CT_STS768C;
        end else if (map_768) begin
          ct = (l % 4 == 0) ? CT_STS192C : (l % 4 == 1) ? CT_STS48C : (l % 4 == 2) ? CT_STS3C : CT_STS1;
        end else begin
          case (l)
            0, 12: ct = CT_STS3C;
            1, 14: ct = CT_STS12C;
            2, 15: ct = CT_STS48C;
            4, 5, 6, 7: ct = CT_STS192C;
            default: ct = CT_STS1;
          endcase
        end
        cfg_tx.ctype[l][r] = ct;
      end
    end
  endtask

  // Receive stream: a model of the pointer interpreter's marks
  task automatic rx_reset_model();
    for (int q = 0; q < QUARTERS; q++) begin
      rx_row[q]   = 2;
      rx_col[q]   = map_768 ? 40 : 10 + 23 * q;
      rx_round[q] = 0;
      rx_frame[q] = 0;
    end
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < ROUNDS; r++) begin
        rx_ptr[l][r]    = 100 + 37 * l + 5 * (r % 16);
        rx_action[l][r] = 0;
        rx_seq[l][r]    = 0;
        rx_count[l][r]  = 0;
        rx_last[l][r]   = 0;
        rx_drop[l][r]   = 0;
        rx_move[l][r]   = NO_EVENT;
        rx_just[l][r]   = 0;
        rx_mute[l][r]   = 1'b0;
      end
    end
  endtask

  always @(posedge rx_clk) begin
    for (int q = 0; q < QUARTERS; q++) begin
      int row;
      int col;
      int round;
      row   = rx_row[q];
      col   = rx_col[q];
      round = rx_round[q];
      rx.qt[q] <= '{
          fs: (row == 0 && col == 0 && round == 0),
          row: row_t'(row),
          col: col_t'(col),
          round: round_t'(round)
      };
      for (int p = 0; p < LANES_PER_QUARTER; p++) begin
        int lane;
        int head_l;
        int head_r;
        bit spe;
        bit mark;
        lane   = 4 * q + p;
        head_l = head_lane_of(lane, round);
        head_r = head_round_of(lane, round);
        // Decide the head's frame at H1 and let members copy it
        if (row == 3 && col == 0) begin
          if (head_l == lane && head_r == round) begin
            rx_action[lane][round] = 0;
            if (rx_move[lane][round] != NO_EVENT) begin
              rx_ptr[lane][round]  = rx_move[lane][round];
              rx_move[lane][round] = NO_EVENT;
            end else if (rx_just[lane][round] != 0) begin
              rx_action[lane][round] = rx_just[lane][round];
              rx_ptr[lane][round]    = wrap(rx_ptr[lane][round] + rx_just[lane][round]);
              rx_just[lane][round]   = 0;
            end
          end else begin
            rx_action[lane][round] = rx_action[head_l][head_r];
            rx_ptr[lane][round]    = rx_ptr[head_l][head_r];
          end
        end
        spe = (col >= TOH_COLS && !(row == 3 && col == 3 && rx_action[lane][round] == 1)) ||
            (row == 3 && col == 2 && rx_action[lane][round] == -1);
        mark = spe && (offset_of(row, col) == rx_ptr[lane][round]);
        rx.data[lane] <= byte_t'(rx_seq[lane][round]);
        // Number the line's SPE bytes, so a byte that is not passed leaves a gap
        if (spe) begin
          rx_seq[lane][round] = (rx_seq[lane][round] + 1) % 256;
        end
        if (spe && !mark && rx_drop[lane][round] > 0) begin
          rx_drop[lane][round]--;
          spe = 1'b0;
        end
        if (rx_silent[q] || rx_mute[lane][round] || !rx_rst_n) begin
          spe  = 1'b0;
          mark = 1'b0;
        end
        rx.spe[lane] <= spe;
        rx.j1[lane]  <= mark;
        if (spe) begin
          rx_count[lane][round] = rx_count[lane][round] + 1;
          rx_last[lane][round]  = $realtime;
        end
      end
      // Advance the quarter's frame position
      rx_round[q]++;
      if (rx_round[q] == ROUNDS) begin
        rx_round[q] = 0;
        rx_col[q]++;
        if (rx_col[q] == COLS) begin
          rx_col[q] = 0;
          rx_row[q]++;
          if (rx_row[q] == ROWS) begin
            rx_row[q] = 0;
            rx_frame[q]++;
          end
        end
      end
    end
  end

  assign rx.hold = '0;
  assign rx.poh  = '0;
  assign rx.v5   = '0;

  // Transmit monitor
  task automatic monitor_reset();
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < ROUNDS; r++) begin
        mon_prev_ok[l][r]   = 1'b0;
        mon_ptr_ok[l][r]    = 1'b0;
        mon_expect[l][r]    = -1;
        mon_mark[l][r]      = -1;
        mon_ais[l][r]       = 1'b0;
        mon_since[l][r]     = 100;
        mon_col_stamp[l][r] = -1;
        mon_marks[l][r]     = 0;
        mon_two_marks[l][r] = 1'b0;
        mon_length[l][r]    = -1;
        mon_held[l][r]      = 0;
        mon_excused[l][r]   = 1'b0;
        model_on[l][r]      = 1'b0;
      end
    end
  endtask

  task automatic monitor_clear_counts();
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < ROUNDS; r++) begin
        mon_inc[l][r]   = 0;
        mon_dec[l][r]   = 0;
        mon_ndf[l][r]   = 0;
        mon_breaks[l][r] = 0;
        model_inc[l][r] = 0;
        model_dec[l][r] = 0;
      end
    end
    seq_breaks     = 0;
    skew_errors    = 0;
    ptr_errors     = 0;
    mark_misses    = 0;
    spacing_errors = 0;
    length_errors  = 0;
    mark_count_errors = 0;
    wrap_count     = 0;
    ais_bytes      = 0;
    ais_h1h2       = 0;
    model_fill_lo  = 99;
    model_fill_hi  = -99;
  endtask

  // Bytes of a slot in its store when the word now on the output was polled. A byte driven here
  // counts in the fill about 5.7 transmit cycles later, and the monitor sees a word 4 cycles
  // after its poll.
  function automatic longint stored_count(input int lane, input int round);
    realtime in_flight;
    in_flight = 9.75 * 2 * TX_HALF;
    return rx_count[lane][round] - (($realtime - rx_last[lane][round] < in_flight) ? 1 : 0);
  endfunction

  // Sample the fill at both ends of the hysteresis
  function automatic void sample_levels(input longint fill, input bit spaced);
    if (!spaced || dec_level - inc_level < 3) return;
    if (fill == inc_level) cover_levels.sample(FILL_AT_INC);
    if (fill == inc_level + 1) cover_levels.sample(FILL_ABOVE_INC);
    if (fill == dec_level - 1) cover_levels.sample(FILL_BELOW_DEC);
    if (fill == dec_level) cover_levels.sample(FILL_AT_DEC);
  endfunction

  // Run the justification model at a head's H1
  task automatic model_step(input int lane, input int round, input bit ndf);
    longint fill;
    if (!model_on[lane][round]) begin
      if (!ndf) begin
        return;
      end
      // Start from the centre set at the H2 of the previous frame
      model_on[lane][round]    = 1'b1;
      model_base[lane][round]  = model_h2_in[lane][round];
      model_reads[lane][round] = OFFSETS;
      model_quiet[lane][round]  = 0;
    end
    fill = CENTER + (model_h1_in[lane][round] - model_base[lane][round]) - model_reads[lane][round];
    if (fill < model_fill_lo) model_fill_lo = int'(fill);
    if (fill > model_fill_hi) model_fill_hi = int'(fill);
    sample_levels(fill, model_quiet[lane][round] >= spacing);
    if (model_quiet[lane][round] >= spacing && fill >= dec_level) begin
      model_dec[lane][round]++;
      model_quiet[lane][round] = 0;
      model_reads[lane][round] += OFFSETS + 1;
    end else if (model_quiet[lane][round] >= spacing && fill <= inc_level) begin
      model_inc[lane][round]++;
      model_quiet[lane][round] = 0;
      model_reads[lane][round] += OFFSETS - 1;
    end else begin
      model_quiet[lane][round]++;
      model_reads[lane][round] += OFFSETS;
    end
  endtask

  task automatic monitor_head_pointer(input int lane, input int round, input int h2);
    int h1;
    int value;
    int old;
    bit ndf;
    bit inc;
    bit dec;
    h1    = mon_h1[lane][round];
    value = ((h1 & 3) << 8) | h2;
    // A mark away from the pointer is followed by NDF in the next frame, which excuses its SPE
    mon_excused[lane][round] = (h1 == 8'hFF && h2 == 8'hFF) || ((h1 >> 4) == 4'b1001);
    old   = mon_ptr[lane][round];
    inc   = 1'b0;
    dec   = 1'b0;
    ndf   = 1'b0;

    // Close the pointer frame that ended at this H1
    if (check_on && mon_ptr_ok[lane][round] && !mon_ais[lane][round] &&
        mon_mark[lane][round] != mon_expect[lane][round]) begin
      ptr_errors++;
      $display("%0t: slot %0d: mark at %0d, pointer %0d", $time, 16 * round + lane,
               mon_mark[lane][round], mon_expect[lane][round]);
    end
    // A decrement from 0 puts one mark on H3 and the next on offset 782
    if (check_on && mon_ptr_ok[lane][round] && !mon_ais[lane][round] &&
        !mon_excused[lane][round] && mon_marks[lane][round] != (mon_expect[lane][round] < 0 ? 0 :
                                   mon_two_marks[lane][round] ? 2 : 1)) begin
      mark_count_errors++;
      $display("%0t: slot %0d: %0d marks in the pointer frame of pointer %0d", $time,
               16 * round + lane, mon_marks[lane][round], mon_expect[lane][round]);
    end
    mon_mark[lane][round] = -1;
    mon_marks[lane][round] = 0;
    mon_two_marks[lane][round] = 1'b0;

    if (h1 == 8'hFF && h2 == 8'hFF) begin
      if (check_on && !mon_ais[lane][round]) cover_events.sample(PG_AIS, slot_type(lane, round));
      mon_ais[lane][round]    = 1'b1;
      mon_ptr_ok[lane][round] = 1'b0;
      return;
    end
    mon_ais[lane][round] = 1'b0;
    if (((h1 >> 2) & 3) != 2'b10) begin
      $error("slot %0d: SS bits %0b", 16 * round + lane, (h1 >> 2) & 3);
      errors++;
    end
    if ((h1 >> 4) == 4'b1001) begin
      ndf = 1'b1;
    end else if ((h1 >> 4) != 4'b0110) begin
      $error("slot %0d: NDF bits %04b", 16 * round + lane, h1 >> 4);
      errors++;
    end else if (mon_ptr_ok[lane][round] && value == (old ^ 10'h2AA)) begin
      inc = 1'b1;
    end else if (mon_ptr_ok[lane][round] && value == (old ^ 10'h155)) begin
      dec = 1'b1;
    end else if (!mon_ptr_ok[lane][round] || value != old) begin
      if (check_on) begin
        ptr_errors++;
        $display("%0t: slot %0d: pointer %0d after %0d without NDF", $time, 16 * round + lane,
                 value, old);
      end
    end

    // Count adjustments and their spacing
    if (ndf || inc || dec) begin
      if (check_on && (inc || dec) && mon_since[lane][round] < spacing) begin
        spacing_errors++;
      end
      mon_since[lane][round] = 0;
    end else begin
      mon_since[lane][round]++;
    end
    if (inc) mon_inc[lane][round]++;
    if (dec) mon_dec[lane][round]++;
    if (ndf) mon_ndf[lane][round]++;
    if (check_on && inc) cover_events.sample(PG_INC, slot_type(lane, round));
    if (check_on && dec) cover_events.sample(PG_DEC, slot_type(lane, round));
    if (check_on && ndf) cover_events.sample(PG_NDF, slot_type(lane, round));
    if (ndf) begin
      old = value;
    end
    mon_ptr[lane][round]    = inc ? wrap(old + 1) : dec ? wrap(old - 1) : old;
    mon_expect[lane][round] = mon_ptr[lane][round];
    // An increment from 782 moves the mark into the next pointer frame
    if (inc && old == OFFSET_MAX) begin
      mon_expect[lane][round] = -1;
    end
    if (dec && old == 0) begin
      mon_two_marks[lane][round] = 1'b1;
    end
    if ((dec && old == 0) || (inc && old == OFFSET_MAX)) begin
      wrap_count++;
    end
    if (ndf) begin
      mon_ptr[lane][round]    = value;
      mon_expect[lane][round] = value;
    end
    mon_ptr_ok[lane][round] = 1'b1;
    model_step(lane, round, ndf);
  endtask

  always @(posedge tx_clk) begin
    if (tx_rst_n) begin
      int row;
      int col;
      int round;
      tx_cycle++;
      row   = int'(tx.tt.row);
      col   = int'(tx.tt.col);
      round = int'(tx.tt.round);
      if (tx.tt.fs) begin
        tx_frame++;
      end
      if (round == 0) begin
        tx_column++;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        int head_l;
        int head_r;
        int value;
        bit head;
        head_l = head_lane_of(lane, round);
        head_r = head_round_of(lane, round);
        head   = (head_l == lane && head_r == round);
        value  = int'(tx.data[lane]);

        // Pointer bytes
        if (row == 3 && col == 0) begin
          mon_h1[lane][round] = value;
          model_h1_in[lane][round] = stored_count(lane, round);
          if (!head && value != 8'h9B && value != 8'hFF) begin
            $error("slot %0d: member H1 0x%02h", 16 * round + lane, value);
            errors++;
          end
          if (value == 8'hFF && !tx.ais[lane]) begin
            $error("slot %0d: all-ones H1 without the AIS flag", 16 * round + lane);
            errors++;
          end
          if (value == 8'hFF) ais_h1h2++;
        end
        if (row == 3 && col == 1) begin
          if (head) begin
            monitor_head_pointer(lane, round, value);
            model_h2_in[lane][round] = stored_count(lane, round);
          end else if (value != 8'hFF) begin
            $error("slot %0d: member H2 0x%02h", 16 * round + lane, value);
            errors++;
          end

          // Settle the SPE lengths of the pointer frame with the head's word
          if (!mon_excused[head_l][head_r]) begin
            length_errors += mon_held[lane][round];
          end
          mon_held[lane][round] = 0;
        end
        if (tx.mark[lane] && !head) begin
          $error("slot %0d: justification mark on a member", 16 * round + lane);
          errors++;
        end

        // Payload bytes
        if (tx.spe[lane]) begin
          if (tx.ais[lane]) begin
            ais_bytes++;
            if (value != 8'hFF) begin
              $error("slot %0d: AIS byte 0x%02h", 16 * round + lane, value);
              errors++;
            end
            mon_prev_ok[lane][round] = 1'b0;
            mon_length[lane][round]  = -1;
          end else begin
            if (check_on && mon_prev_ok[lane][round] && value != (mon_prev[lane][round] + 1) % 256) begin
              seq_breaks++;
              mon_breaks[lane][round]++;
              if (seq_breaks < 10) begin
                $display("%0t: slot %0d: byte %0d after %0d", $time, 16 * round + lane, value,
                         mon_prev[lane][round]);
              end
            end
            mon_prev[lane][round]    = value;
            mon_prev_ok[lane][round] = 1'b1;

            // Members carry the head's byte of the same column
            if (head) begin
              mon_col_byte[lane][round]  = value;
              mon_col_stamp[lane][round] = tx_column;
            end else if (check_on && mon_col_stamp[head_l][head_r] == tx_column &&
                         mon_col_byte[head_l][head_r] != value) begin
              skew_errors++;
            end
          end
          if (tx.j1[lane]) begin
            mon_mark[lane][round] = (row == 3 && col == 2) ? OFFSET_MAX : offset_of(row, col);
            mon_marks[lane][round]++;
          end

          // Count the SPE from each mark to the next
          if (tx.j1[lane] && !tx.ais[lane]) begin
            if (check_on && mon_length[lane][round] >= 0 && mon_length[lane][round] != OFFSETS) begin
              mon_held[lane][round]++;
              $display("%0t: slot %0d: SPE of %0d bytes", $time, 16 * round + lane,
                       mon_length[lane][round]);
            end
            mon_length[lane][round] = 1;
          end else if (mon_length[lane][round] >= 0 && !tx.ais[lane]) begin
            mon_length[lane][round]++;
          end
        end
      end
    end
  end

  // Follow the pointer of every output head at the add stage of the transmit overhead unit
  task automatic out_monitor_reset();
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < ROUNDS; r++) begin
        out_ptr_ok[l][r]    = 1'b0;
        out_since[l][r]     = 100;
        out_after_ndf[l][r] = 1'b0;
        out_ndf_frame[l][r] = -100;
      end
    end
    out_ndfs       = 0;
    out_justs      = 0;
    out_late_justs = 0;
    out_close      = 0;
  endtask

  task automatic out_head_pointer(input int lane, input int round, input int h2);
    int  h1;
    int  value;
    bit  inc;
    bit  dec;
    h1    = out_h1[lane][round];
    value = ((h1 & 3) << 8) | h2;
    inc   = 1'b0;
    dec   = 1'b0;
    if (h1 == 8'hFF && h2 == 8'hFF) begin
      out_ptr_ok[lane][round] = 1'b0;
      return;
    end
    if ((h1 >> 4) == 4'b1001) begin
      out_ndfs++;
      out_since[lane][round]     = 0;
      out_after_ndf[lane][round] = 1'b1;
      out_ndf_frame[lane][round] = out_frame;
      out_ptr[lane][round]       = value;
      out_ptr_ok[lane][round]    = 1'b1;
      return;
    end
    if ((h1 >> 4) != 4'b0110) begin
      out_ptr_ok[lane][round] = 1'b0;
      return;
    end
    if (out_ptr_ok[lane][round] && value == (out_ptr[lane][round] ^ 10'h2AA)) begin
      inc = 1'b1;
    end else if (out_ptr_ok[lane][round] && value == (out_ptr[lane][round] ^ 10'h155)) begin
      dec = 1'b1;
    end
    if (inc || dec) begin
      out_justs++;
      if (out_after_ndf[lane][round] && out_since[lane][round] < spacing) begin
        out_close++;
        $display("%0t: output slot %0d: %s in output frame %0d, %0d frames after an NDF",
                 $time, slot_of(lane, round), inc ? "increment" : "decrement", out_frame,
                 out_since[lane][round] + 1);
      end else if (out_frame - out_ndf_frame[lane][round] <= spacing + 3) begin
        out_late_justs++;
      end
      out_since[lane][round]     = 0;
      out_after_ndf[lane][round] = 1'b0;
      out_ptr[lane][round]       = inc ? wrap(out_ptr[lane][round] + 1) : wrap(out_ptr[lane][round] - 1);
    end else begin
      out_since[lane][round]++;
      if (!out_ptr_ok[lane][round] || value != out_ptr[lane][round]) begin
        out_ptr[lane][round] = value;
      end
      out_ptr_ok[lane][round] = 1'b1;
    end
  endtask

  always @(posedge tx_clk) begin
    if (tx_rst_n) begin
      qtime_t pos;
      pos = u_txoh.u_path.pay_tt;
      if (pos.fs) begin
        out_frame++;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        int round;
        round = int'(pos.round);
        if (pos.row == 4'd3 && pos.col == 7'd0) begin
          out_h1[lane][round] = int'(u_txoh.u_path.pay_data[lane]);
        end
        if (pos.row == 4'd3 && pos.col == 7'd1 && is_head(lane, round)) begin
          out_head_pointer(lane, round, int'(u_txoh.u_path.pay_data[lane]));
        end
      end
    end
  end

  // Register access of the cross-connect
  task automatic xc_access(input bit we, input int addr, input logic [31:0] wdata,
                           output logic [31:0] rdata);
    int waited;
    @(posedge tx_clk);
    reg_xc.req   <= 1'b1;
    reg_xc.we    <= we;
    reg_xc.addr  <= REG_ADDR_W'(addr);
    reg_xc.wdata <= wdata;
    @(posedge tx_clk);
    reg_xc.req <= 1'b0;
    waited = 0;
    while (!reg_xc.ack) begin
      @(posedge tx_clk);
      waited++;
      if (waited > 64) begin
        $error("cross-connect access to 0x%04h not answered", addr);
        errors++;
        rdata = '0;
        return;
      end
    end
    rdata = reg_xc.rdata;
    if (reg_xc.err) begin
      $error("cross-connect access to 0x%04h answered with an error", addr);
      errors++;
    end
  endtask

  // Register access
  task automatic reg_access(input bit gen, input bit we, input int addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    int waited;
    @(posedge tx_clk);
    if (gen) begin
      reg_gen.req   <= 1'b1;
      reg_gen.we    <= we;
      reg_gen.addr  <= REG_ADDR_W'(addr);
      reg_gen.wdata <= wdata;
    end else begin
      reg_es.req   <= 1'b1;
      reg_es.we    <= we;
      reg_es.addr  <= REG_ADDR_W'(addr);
      reg_es.wdata <= wdata;
    end
    @(posedge tx_clk);
    reg_gen.req <= 1'b0;
    reg_es.req  <= 1'b0;
    waited = 0;
    while (!(gen ? reg_gen.ack : reg_es.ack)) begin
      @(posedge tx_clk);
      waited++;
      if (waited > 64) begin
        $error("register access to 0x%04h not answered", addr);
        errors++;
        rdata = '0;
        return;
      end
    end
    rdata = gen ? reg_gen.rdata : reg_es.rdata;
    if ($isunknown(rdata)) begin
      $error("register access to 0x%04h read unknown bits", addr);
      errors++;
    end
    if (gen ? reg_gen.err : reg_es.err) begin
      $error("register access to 0x%04h answered with an error", addr);
      errors++;
    end
  endtask

  function automatic int slot_of(input int lane, input int round);
    return 16 * round + lane;
  endfunction

  task automatic expect_reg(input bit gen, input int addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] value;
    reg_access(gen, 1'b0, addr, '0, value);
    if (value !== expected) begin
      $error("%s: read 0x%08h, expected 0x%08h", what, value, expected);
      errors++;
    end
  endtask

  // Waiting
  task automatic wait_frames(input int count);
    int target;
    target = tx_frame + count;
    while (tx_frame < target) begin
      @(posedge tx_clk);
    end
  endtask

  task automatic wait_position(input int row, input int col, input int round);
    do begin
      @(posedge tx_clk);
    end while (!(int'(tx.tt.row) == row && int'(tx.tt.col) == col && int'(tx.tt.round) == round));
  endtask

  initial begin
    int limit;
    limit = WATCHDOG_FRAMES;
    void'($value$plusargs("watchdog=%d", limit));
    #1;
    repeat (limit * CYCLES_PER_FRAME) @(posedge tx_clk);
    $error("watchdog: test %s still running after %0d frames", test_name, limit);
    $display("TEST %s FAIL", test_name);
    $finish;
  end

  // Bring both domains out of reset with a settled store
  task automatic start(input int settle_frames);
    tx_rst_n = 1'b0;
    rx_rst_n = 1'b0;
    reg_es.req = 1'b0;
    reg_gen.req = 1'b0;
    reg_es.we = 1'b0;
    reg_gen.we = 1'b0;
    reg_es.addr = '0;
    reg_gen.addr = '0;
    reg_es.wdata = '0;
    reg_gen.wdata = '0;
    reg_xc.req = 1'b0;
    reg_xc.we = 1'b0;
    reg_xc.addr = '0;
    reg_xc.wdata = '0;
    cfg_tx.mode = map_768 ? LINE_1X768 : LINE_4X192;
    cfg_tx.std = '0;
    cfg_tx.vote_8of10 = '0;
    cfg_tx.restart = '0;
    load_map();
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < ROUNDS; r++) begin
        ca.ca[l][r] = '0;
      end
    end
    ca.rx_lost = '0;
    ca.rdi_l = '0;
    ca.pass = '0;
    ca.rei_p_count = '0;
    ca.rei_l_count = '0;
    ca.sel_sf = '0;
    ca.sel_sd = '0;
    rx_silent  = '{default: 1'b0};
    check_on   = 1'b0;
    tx_frame   = 0;
    tx_cycle   = 0;
    tx_column  = 0;
    rx_reset_model();
    monitor_reset();
    monitor_clear_counts();
    out_monitor_reset();
    out_frame = 0;
    repeat (10) @(posedge tx_clk);
    rx_rst_n = 1'b1;
    @(posedge tx_clk);
    tx_rst_n = 1'b1;

    // Program the justification settings before the first decision
    if (inc_level != 5 || dec_level != 11 || spacing != 3) begin
      logic [31:0] value;
      reg_access(1'b1, 1'b1, 'h0000, inc_level, value);
      reg_access(1'b1, 1'b1, 'h0004, dec_level, value);
      reg_access(1'b1, 1'b1, 'h0008, spacing, value);
      $display("%0t: levels %0d and %0d, spacing %0d", $time, inc_level, dec_level, spacing);
    end
    $display("%0t: out of reset, settling for %0d frames", $time, settle_frames);
    wait_frames(settle_frames);
  endtask

  // Check the counters of a clean stretch
  task automatic check_clean(input string what);
    logic [31:0] slips;
    reg_access(1'b0, 1'b0, 'h0000, '0, slips);
    $display(
        "%0t: %s: %0d slips, %0d sequence breaks, %0d skewed bytes, %0d pointer errors, %0d spacing errors, %0d SPE length errors, %0d mark count errors, %0d output justifications within the spacing after an NDF",
        $time, what, slips, seq_breaks, skew_errors, ptr_errors, spacing_errors, length_errors,
        mark_count_errors, out_close);
    if (slips !== 0 || seq_breaks != 0 || skew_errors != 0 || ptr_errors != 0 || spacing_errors != 0 ||
        length_errors != 0 || mark_count_errors != 0 || out_close != 0) begin
      $error("%s: traffic not clean", what);
      errors++;
    end
  endtask

  // Compare justification counts with the model
  task automatic check_justifications(input int expect_sign);
    int heads;
    int total_inc;
    int total_dec;
    int model_total_inc;
    int model_total_dec;
    int worst;
    int exact;
    heads = 0;
    exact = 0;
    total_inc = 0;
    total_dec = 0;
    model_total_inc = 0;
    model_total_dec = 0;
    worst = 0;
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < ROUNDS; r++) begin
        if (is_head(l, r)) begin
          int diff_inc;
          int diff_dec;
          heads++;
          total_inc += mon_inc[l][r];
          total_dec += mon_dec[l][r];
          model_total_inc += model_inc[l][r];
          model_total_dec += model_dec[l][r];
          diff_inc = mon_inc[l][r] - model_inc[l][r];
          diff_dec = mon_dec[l][r] - model_dec[l][r];
          if (diff_inc < 0) diff_inc = -diff_inc;
          if (diff_dec < 0) diff_dec = -diff_dec;
          if (diff_inc == 0 && diff_dec == 0) exact++;
          if (diff_inc > worst) worst = diff_inc;
          if (diff_dec > worst) worst = diff_dec;
          if (!model_on[l][r]) begin
            $error("slot %0d: model never started", slot_of(l, r));
            errors++;
          end
        end
      end
    end
    $display(
        "%0t: %0d heads: %0d increments (model %0d), %0d decrements (model %0d), worst head differs by %0d",
        $time, heads, total_inc, model_total_inc, total_dec, model_total_dec, worst);
    $display("%0t: model fill at H1 ranged %0d to %0d", $time, model_fill_lo, model_fill_hi);
    if (worst > 1) begin
      $error("justification count differs from the model by more than one");
      errors++;
    end
    // Both follow the same drift, so a difference should stay rare
    if (exact * 10 < heads * 9) begin
      $error("only %0d of %0d heads match the model exactly", exact, heads);
      errors++;
    end
    if (expect_sign > 0 && (total_dec == 0 || total_inc != 0)) begin
      $error("expected decrements only");
      errors++;
    end
    if (expect_sign < 0 && (total_inc == 0 || total_dec != 0)) begin
      $error("expected increments only");
      errors++;
    end
    if (expect_sign == 0 && (total_inc != 0 || total_dec != 0)) begin
      $error("expected no justification");
      errors++;
    end
  endtask

  // Tests
  `include "esgen_tests.svh"

  initial begin
    errors = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ppm=%d", ppm)) ppm = 0;
    if (!$value$plusargs("frames=%d", run_frames)) run_frames = 8;
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 3;
    if (!$value$plusargs("inc_level=%d", inc_level)) inc_level = 5;
    if (!$value$plusargs("dec_level=%d", dec_level)) dec_level = 11;
    map_768c = $test$plusargs("sts768c");
    map_768  = $test$plusargs("map768") || map_768c;
    void'($urandom(seed));
    rx_half = TX_HALF - ppm / 100;
    $display("TEST %s: seed %0d, receive clock %0d ppm from transmit, %s", test_name, seed, ppm,
             map_768c ? "1 x STS-768c" : map_768 ? "1 x STS-768" : "4 x STS-192");
    run_test(test_name);
    if (errors == 0) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $error("test %s found %0d errors", test_name, errors);
      $display("TEST %s FAIL", test_name);
    end
    $finish;
  end

endmodule
