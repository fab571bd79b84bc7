// Pointer interpreter reference model

package hoptr_model_pkg;

  localparam int MAX_OFFSET = 782;
  localparam int CI_OFFSET = 1023;
  localparam logic [9:0] I_MASK = 10'b1010101010;
  localparam logic [9:0] D_MASK = 10'b0101010101;

  // Condition that took a head or member into LOP in its last frame
  localparam int LOP_NONE = 0;
  localparam int LOP_INVALID = 1;
  localparam int LOP_NDF = 2;
  localparam int LOP_WINDOW = 3;

  typedef enum int {
    M_NORM = 0,
    M_AIS  = 1,
    M_LOP  = 2
  } model_state_e;

  typedef enum int {
    W_AIS,
    W_NDF,
    W_NORMAL,
    W_INC,
    W_DEC,
    W_NEW,
    W_CI,
    W_INVALID
  } word_kind_e;

  typedef struct {
    model_state_e state;
    int active;
    int candidate;
    int candidate_count;
    int ais_count;
    int invalid_count;
    int ndf_count;
    int blocked;
    int window;
    int window_normal;
    int window_ais;
    bit ones;
    int lop_cause;
    longint pje_inc;
    longint pje_dec;
  } slot_model_t;

  typedef struct packed {
    logic ais;
    logic lop;
    logic ones;
    logic inc;
    logic dec;
    logic ndf;
  } record_t;

  // What the marks of a slot follow from its H3 byte on
  typedef struct {
    bit marked;
    bit head;
    int offset;
    bit inc;
    bit dec;
  } marking_t;

  function automatic int count_ones(input logic [15:0] value);
    int n = 0;
    for (int i = 0; i < 16; i++) n += int'(value[i]);
    return n;
  endfunction

  function automatic int nibble_matches(input logic [3:0] value, input logic [3:0] pattern);
    return 4 - count_ones({12'd0, value ^ pattern});
  endfunction

  function automatic slot_model_t fresh_slot(input slot_model_t old);
    slot_model_t s;
    s = '{state: M_LOP, default: 0};
    s.pje_inc = old.pje_inc;
    s.pje_dec = old.pje_dec;
    return s;
  endfunction

  function automatic bit pointer_vote(input int received, input int active, input bit vote_8of10,
                                      input bit increment);
    logic [9:0] flip;
    int i_flips;
    int d_flips;
    flip = 10'(received) ^ 10'(active);
    i_flips = count_ones({6'd0, flip & I_MASK});
    d_flips = count_ones({6'd0, flip & D_MASK});
    if (vote_8of10) begin
      if (increment) return (i_flips + (5 - d_flips)) >= 8;
      return (d_flips + (5 - i_flips)) >= 8;
    end
    if (increment) return i_flips >= 3 && d_flips <= 2;
    return d_flips >= 3 && i_flips <= 2;
  endfunction

  // Advance one slot by one frame, following the interface document
  function automatic record_t step(inout slot_model_t s, input logic [15:0] word, input bit member,
                                   input bit vote_8of10, input bit held);
    record_t rec;
    word_kind_e kind;
    model_state_e old_state;
    bit enabled;
    bit disabled;
    int offset;
    int zeros;
    bit window_fired;
    bit third;
    bit valid;
    bit adjust_ok;

    rec = '0;
    s.lop_cause = LOP_NONE;
    if (held) begin
      rec.ais  = (s.state == M_AIS);
      rec.lop  = (s.state == M_LOP);
      rec.ones = s.ones;
      return rec;
    end

    offset = int'(word[9:0]);
    zeros = 16 - count_ones(word);
    enabled = nibble_matches(word[15:12], 4'b1001) >= 3;
    disabled = nibble_matches(word[15:12], 4'b0110) >= 3;

    // tolerant window
    window_fired = 0;
    s.window_normal = ((zeros >= 2) && (member ? enabled : disabled)) ? s.window_normal + 1 : 0;
    s.window_ais = (zeros <= 1) ? s.window_ais + 1 : 0;
    if (s.window_normal == 3 || s.window_ais == 3) begin
      s.window = 0;
      s.window_normal = 0;
      s.window_ais = 0;
    end else begin
      s.window++;
      if (s.window == 8) begin
        window_fired = 1;
        s.window = 0;
        s.window_normal = 0;
        s.window_ais = 0;
      end
    end

    // classify
    if (word == 16'hffff) kind = W_AIS;
    else if (member) kind = (enabled && offset == CI_OFFSET) ? W_CI : W_INVALID;
    else if (enabled && offset <= MAX_OFFSET && zeros >= 3) kind = W_NDF;
    else if (disabled && s.state == M_NORM && offset == s.active) kind = W_NORMAL;
    else if (disabled && s.state == M_NORM && s.blocked == 0 &&
             pointer_vote(offset, s.active, vote_8of10, 1))
      kind = W_INC;
    else if (disabled && s.state == M_NORM && s.blocked == 0 &&
             pointer_vote(offset, s.active, vote_8of10, 0))
      kind = W_DEC;
    else if (disabled && offset <= MAX_OFFSET) kind = W_NEW;
    else kind = W_INVALID;

    // runs
    s.ais_count = (kind == W_AIS) ? s.ais_count + 1 : 0;
    s.ndf_count = (kind == W_NDF) ? s.ndf_count + 1 : 0;
    third = 0;
    if (member) begin
      s.candidate_count = (kind == W_CI) ? s.candidate_count + 1 : 0;
      third = (s.candidate_count == 3);
    end else if (kind == W_NEW) begin
      if (s.candidate_count > 0 && s.candidate == offset) s.candidate_count++;
      else begin
        s.candidate = offset;
        s.candidate_count = 1;
      end
      third = (s.candidate_count == 3);
    end else begin
      s.candidate_count = 0;
    end
    if (third && !member) s.candidate_count = 0;

    adjust_ok = (kind == W_INC || kind == W_DEC) && s.blocked == 0;
    if (member) valid = (kind == W_AIS || kind == W_CI);
    else if (s.state == M_NORM)
      valid = (kind == W_AIS || kind == W_NDF || kind == W_NORMAL || adjust_ok || third);
    else valid = (kind == W_AIS || kind == W_NDF || third);
    s.invalid_count = valid ? 0 : s.invalid_count + 1;

    old_state = s.state;

    // Name the rule that a LOP entry in this frame follows. Eight NDF enables also expire a
    // window that the frame before them restarted, so the NDF rule is named first.
    if (s.ndf_count >= 8 && !member) s.lop_cause = LOP_NDF;
    else if (s.invalid_count >= 8) s.lop_cause = LOP_INVALID;
    else if (window_fired) s.lop_cause = LOP_WINDOW;

    if (member) begin
      case (s.state)
        M_NORM: begin
          if (window_fired || s.invalid_count >= 8) s.state = M_LOP;
          else if (s.ais_count == 3) s.state = M_AIS;
        end
        M_AIS: begin
          if (window_fired || s.invalid_count >= 8) s.state = M_LOP;
          else if (third) s.state = M_NORM;
        end
        default: begin
          if (s.ais_count == 3) s.state = M_AIS;
          else if (third) s.state = M_NORM;
        end
      endcase
    end else begin
      case (s.state)
        M_NORM: begin
          if (window_fired || s.invalid_count >= 8 || s.ndf_count >= 8) s.state = M_LOP;
          else if (s.ais_count == 3) s.state = M_AIS;
          else if (kind == W_NDF || third) begin
            s.active = offset;
            rec.ndf  = 1;
          end else if (adjust_ok && kind == W_INC) begin
            s.active = (s.active == MAX_OFFSET) ? 0 : s.active + 1;
            rec.inc  = 1;
          end else if (adjust_ok && kind == W_DEC) begin
            s.active = (s.active == 0) ? MAX_OFFSET : s.active - 1;
            rec.dec  = 1;
          end
        end
        M_AIS: begin
          if (window_fired || s.invalid_count >= 8) s.state = M_LOP;
          else if (kind == W_NDF || third) begin
            s.state  = M_NORM;
            s.active = offset;
            rec.ndf  = 1;
          end
        end
        default: begin
          if (s.ais_count == 3) s.state = M_AIS;
          else if (third) begin
            s.state  = M_NORM;
            s.active = offset;
            rec.ndf  = 1;
          end
        end
      endcase
    end

    if (rec.ndf || rec.inc || rec.dec) s.blocked = 3;
    else if (s.blocked > 0) s.blocked--;
    if (rec.inc) s.pje_inc++;
    if (rec.dec) s.pje_dec++;

    if (s.state != M_LOP || old_state == M_LOP) s.lop_cause = LOP_NONE;
    if (s.state != old_state) begin
      s.ais_count = 0;
      s.candidate_count = 0;
      s.invalid_count = 0;
      s.ndf_count = 0;
    end

    s.ones   = (word == 16'hffff);
    rec.ais  = (s.state == M_AIS);
    rec.lop  = (s.state == M_LOP);
    rec.ones = s.ones;
    return rec;
  endfunction

  // Expected marks of one byte at row and column
  function automatic logic [2:0] expected_marks(input marking_t m, input int row, input int col);
    bit stuff;
    bit h3_data;
    bit spe;
    bit j1;
    bit poh;
    int position;
    if (!m.marked) return 3'b000;
    stuff = m.inc && row == 3 && col == 3;
    h3_data = m.dec && row == 3 && col == 2;
    position = ((row + 6) % 9) * 87 + col - 3;
    spe = (col >= 3 && !stuff) || h3_data;
    j1 = (col >= 3 && !stuff && position == m.offset) || (h3_data && m.offset == MAX_OFFSET);
    poh = m.head && ((col >= 3 && !stuff && (col - 3) == m.offset % 87) ||
                     (h3_data && m.offset % 87 == 86));
    return {spe, j1, poh};
  endfunction

endpackage
