// Tests of the receive section and line testbench

// Frame at every byte offset of each quarter, with a reset in mid-traffic between offsets
task automatic test_align_192();
  int offsets[PORTS] = '{0, 1, 2, 3};
  setup(1'b0, 4'b1010, 0, offsets);
  for (int round = 0; round < LANES_PER_QUARTER; round++) begin
    $display("offset round %0d: offsets %0d %0d %0d %0d", round, (round + 0) % 4, (round + 1) % 4,
             (round + 2) % 4, (round + 3) % 4);
    wait_in_frame(2.2);
    run_frames(0.2);
    for (int p = 0; p < PORTS; p++) begin
      logic [31:0] status;
      reg_read(1'b0, 32'h100 * p + 32'h04, status);
      expect_true(status[1:0] == 2'b00 && status[11:8] == 4'((p + round) % 4), $sformatf(
                  "port %0d STATUS %h after framing", p, status));
    end
    rst_n <= 1'b0;
    for (int p = 0; p < PORTS; p++) gen[p].slip(1);
    repeat (3) @(posedge clk);
    release_with_access();
  end
endtask

// Frame at every byte offset of the word in 1 x STS-768 mode
task automatic test_align_768();
  int offsets[PORTS] = '{0, 0, 0, 0};
  setup(1'b1, 4'b0000, 9 * 90 * 768 - 4000, offsets);
  for (int offset = 0; offset < LANES; offset++) begin
    logic [31:0] status;
    $display("offset %0d", offset);
    wait_in_frame(1.2);
    reg_read(1'b0, 32'h04, status);
    expect_true(status[1:0] == 2'b00 && status[11:8] == 4'(offset), $sformatf(
                "STATUS %h at offset %0d", status, offset));
    wait_position(0, 8, 90 * 768 - 400);
    rst_n <= 1'b0;
    gen[0].slip(1);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
  end
  wait_in_frame(1.2);
  run_frames(2.2);
  expect_true(b1_reports[0] > 0, "no B1 report after the last alignment");
endtask

// OOF and LOF entry and exit on both standards, with AIS-L held under LOF
task automatic test_oof_lof();
  int offsets[PORTS] = '{1, 2, 3, 0};
  longint oof_at[PORTS];
  longint lof_at[PORTS];
  longint if_at[PORTS];
  longint lof_clear_at[PORTS];
  setup(1'b0, 4'b1010, 0, offsets);
  for (int p = 0; p < PORTS; p++) gen[p].k2 = 8'h07;
  wait_in_frame(2.2);
  run_frames(25);
  for (int p = 0; p < PORTS; p++)
    expect_true(st.line[p].ais_l, $sformatf("port %0d AIS-L not declared", p));

  $display("three errored framing patterns");
  wait_position(0, 5, 0);
  for (int p = 0; p < PORTS; p++) gen[p].corrupt_frames = 3;
  run_frames(4);
  for (int p = 0; p < PORTS; p++)
    expect_true(!st.sec[p].oof, $sformatf("port %0d OOF after 3 frames", p));

  $display("errored framing patterns until LOF");
  for (int p = 0; p < PORTS; p++) begin
    gen[p].corrupt_frames = 34;
    oof_at[p] = 0;
    lof_at[p] = 0;
    if_at[p] = 0;
    lof_clear_at[p] = 0;
  end
  for (int c = 0; c < 64 * FRAME; c++) begin
    @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      if (oof_at[p] == 0 && st.sec[p].oof) oof_at[p] = cycle;
      if (lof_at[p] == 0 && st.sec[p].lof) lof_at[p] = cycle;
      if (lof_at[p] != 0 && if_at[p] == 0 && !st.sec[p].oof) if_at[p] = cycle;
      if (if_at[p] != 0 && lof_clear_at[p] == 0 && !st.sec[p].lof) lof_clear_at[p] = cycle;
      if (st.sec[p].lof && !st.line[p].ais_l)
        fail($sformatf("port %0d AIS-L cleared under LOF", p));
      if (st.sec[p].oof && st.count[p].valid) fail($sformatf("port %0d counts under OOF", p));
    end
  end
  for (int p = 0; p < PORTS; p++) begin
    $display(
        "port %0d OOF at %0d, LOF after %0d cycles, in frame at %0d, LOF cleared after %0d cycles",
        p, oof_at[p], lof_at[p] - oof_at[p], if_at[p], lof_clear_at[p] - if_at[p]);
    expect_true(lof_at[p] - oof_at[p] == 24 * FRAME, $sformatf(
                "port %0d LOF not 24 frames after OOF", p));
    expect_true(lof_clear_at[p] - if_at[p] == 24 * FRAME, $sformatf(
                "port %0d LOF not cleared 24 frames after IF", p));
  end
  expect_true(oof_at[1] - oof_at[0] > FRAME / 2, "SDH port declared OOF with the SONET port");
endtask

// A slip across the 16-byte word during B1 accumulation
task automatic test_slip_768();
  int offsets[PORTS] = '{10, 0, 0, 0};
  longint confirm_at;
  longint first_b1;
  setup(1'b1, 4'b0000, 0, offsets);
  wait_in_frame(2.2);
  run_frames(2.5);
  $display("slip of 9 bytes in row 5");
  wait_position(0, 5, 1000);
  gen[0].slip(9);
  run_frames(3.5);
  wait_in_frame(3);
  confirm_at = cycle;
  first_b1   = 0;
  for (int c = 0; c < 3 * FRAME && first_b1 == 0; c++) begin
    @(posedge clk);
    if (st.b1_valid[0]) first_b1 = cycle;
  end
  $display("in frame at %0d, first B1 after %0d cycles", confirm_at, first_b1 - confirm_at);
  expect_true(first_b1 - confirm_at > FRAME + 4 * 90 * 48,
              "B1 reported before the second frame after IF");
  expect_true(first_b1 - confirm_at < 2 * FRAME + 4 * 90 * 48,
              "B1 not reported in the second frame after IF");
  run_frames(1);
endtask

// A slip on one port of 4 x STS-192 leaves the other ports in frame
task automatic test_slip_192();
  int offsets[PORTS] = '{0, 1, 2, 3};
  longint confirm_at;
  longint first_b1;
  setup(1'b0, 4'b0100, 0, offsets);
  wait_in_frame(2.2);
  run_frames(2.5);
  $display("slip of 3 bytes on port 2 in row 6");
  wait_position(2, 6, 5000);
  gen[2].slip(3);
  for (int c = 0; c < 8 * FRAME; c++) begin
    @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      if (p != 2 && (st.sec[p].oof || s_frm.hold[p]))
        fail($sformatf("port %0d disturbed by the slip", p));
    end
  end
  expect_true(!st.sec[2].oof && !st.sec[2].lof, "port 2 not back in frame");
  expect_true(b1_reports[2] < b1_reports[0], "port 2 reported B1 through its realignment");
endtask

// Random errors: B1, B2 and REI-L counts per frame and in the counters
task automatic test_ber();
  int offsets[PORTS] = '{3, 0, 2, 1};
  logic [31:0] value;
  int b1_base[PORTS];
  int b2_base[PORTS];
  int rei_base[PORTS];
  int use_768;
  int frames;
  if (!$value$plusargs("wide=%d", use_768)) use_768 = 0;
  if (!$value$plusargs("frames=%d", frames)) frames = 6;
  setup(use_768 != 0, 4'b0101, 0, offsets);
  wait_in_frame(2.2);
  run_frames(2.2);
  wait_position(0, 3, 0);
  for (int p = 0; p < ports; p++) begin
    reg_read(1'b0, 32'h100 * p + 32'h0C, value);
    reg_read(1'b1, 32'h100 * p + 32'h0C, value);
    reg_read(1'b1, 32'h100 * p + 32'h10, value);
    b1_base[p] = fm[p].b1_total;
    b2_base[p] = lm[p].b2_total;
    rei_base[p] = lm[p].rei_total;
    gen[p].error_mean = 1500;
  end
  for (int f = 0; f < frames; f++) begin
    for (int p = 0; p < ports; p++) begin
      int value = (f == 1) ? 6144 : (f == 2) ? 6145 : $urandom % 8192;
      gen[p].m1 = value % 256;
      gen[p].m0 = value / 256;
    end
    run_frames(1);
    $display("frame %0d: B1 total %0d, B2 total %0d, REI total %0d on port 0", f,
             fm[0].b1_total - b1_base[0], lm[0].b2_total - b2_base[0],
             lm[0].rei_total - rei_base[0]);
  end
  for (int p = 0; p < ports; p++) gen[p].error_mean = 0;
  run_frames(1);
  wait_position(0, 3, 0);
  for (int p = 0; p < ports; p++) begin
    reg_read(1'b0, 32'h100 * p + 32'h0C, value);
    expect_true(value == 32'(fm[p].b1_total - b1_base[p]), $sformatf(
                "port %0d B1_COUNT %0d, expected %0d", p, value, fm[p].b1_total - b1_base[p]));
    reg_read(1'b1, 32'h100 * p + 32'h0C, value);
    expect_true(value == 32'(lm[p].b2_total - b2_base[p]), $sformatf(
                "port %0d B2_COUNT %0d, expected %0d", p, value, lm[p].b2_total - b2_base[p]));
    reg_read(1'b1, 32'h100 * p + 32'h10, value);
    expect_true(value == 32'(lm[p].rei_total - rei_base[p]), $sformatf(
                "port %0d REI_COUNT %0d, expected %0d", p, value, lm[p].rei_total - rei_base[p]));
    expect_true(fm[p].b1_total - b1_base[p] > 0, $sformatf("port %0d saw no B1 errors", p));
    expect_true(lm[p].b2_total - b2_base[p] > 0, $sformatf("port %0d saw no B2 errors", p));
    expect_true(!st.sec[p].oof, $sformatf("port %0d out of frame", p));
  end
endtask

// J0 acceptance, TIM-S and CRC-7 in both formats
task automatic test_j0_tim();
  int offsets[PORTS] = '{0, 1, 2, 3};
  trace_t trace;
  trace_t other;
  logic [31:0] value;
  int frames;
  if (!$value$plusargs("frames=%d", frames)) frames = 72;
  trace = make_trace16("ALORA J0 TRACE");
  other = make_trace16("OTHER TRACE");
  setup(1'b0, 4'b0110, 0, offsets);
  // Use each standard's format on ports 0 and 1, and the other format on ports 2 and 3
  gen[0].j0_message[0] = 8'h5A;
  gen[1].j0_message = trace;
  gen[1].j0_sixteen = 1'b1;
  gen[2].j0_message[0] = 8'hA5;
  gen[3].j0_message = trace;
  gen[3].j0_sixteen = 1'b1;
  reg_write(1'b0, 32'h200, 32'h5);
  fm[2].j0_format  = 1;
  fm[2].tim_enable = 1;
  fm[2].trace_restart();
  reg_write(1'b0, 32'h300, 32'h6);
  fm[3].j0_format  = 2;
  fm[3].tim_enable = 1;
  fm[3].trace_restart();
  reg_write(1'b0, 32'h000, 32'h4);
  fm[0].tim_enable = 1;
  reg_write(1'b0, 32'h100, 32'h4);
  fm[1].tim_enable = 1;
  for (int w = 0; w < 4; w++) begin
    reg_write(1'b0, 32'h120 + 4 * w, {trace[4*w+3], trace[4*w+2], trace[4*w+1], trace[4*w]});
    reg_write(1'b0, 32'h320 + 4 * w, {trace[4*w+3], trace[4*w+2], trace[4*w+1], trace[4*w]});
    for (int b = 0; b < 4; b++) begin
      fm[1].expected[4*w+b] = trace[4*w+b];
      fm[3].expected[4*w+b] = trace[4*w+b];
    end
  end
  reg_write(1'b0, 32'h020, 32'h5A);
  fm[0].expected[0] = 8'h5A;
  reg_write(1'b0, 32'h220, 32'h11);
  fm[2].expected[0] = 8'h11;
  wait_in_frame(2.2);
  run_frames(8);
  expect_true(!st.sec[0].tim_s && st.sec[2].tim_s, "1-byte TIM-S state after acceptance");
  reg_read(1'b0, 32'h030, value);
  expect_true(value[7:0] == 8'h5A, "port 0 accepted J0");
  reg_read(1'b0, 32'h230, value);
  expect_true(value[7:0] == 8'hA5, "port 2 accepted J0");

  $display("change the 1-byte traces");
  gen[0].j0_message[0] = 8'h3C;
  gen[2].j0_message[0] = 8'h11;
  run_frames(6);
  expect_true(st.sec[0].tim_s && !st.sec[2].tim_s, "1-byte TIM-S state after a new trace");

  $display("corrupt one 16-byte message on port 1");
  gen[1].j0_message[5] = 8'h7F;
  run_frames(16);
  gen[1].j0_message = trace;
  run_frames(frames);
  reg_read(1'b0, 32'h108, value);
  expect_true(value[4], "port 1 J0_CRC event not set");
  expect_true(fm[1].accepted_valid && !st.sec[1].tim_s, "port 1 16-byte trace not accepted");
  reg_read(1'b0, 32'h104, value);
  expect_true(value[4], "port 1 J0_VALID not set");
  for (int w = 0; w < 4; w++) begin
    reg_read(1'b0, 32'h130 + 4 * w, value);
    expect_true(value == {trace[4*w+3], trace[4*w+2], trace[4*w+1], trace[4*w]},
                "port 1 accepted trace");
  end

  $display("expect another trace on port 1");
  reg_write(1'b0, 32'h120, {other[3], other[2], other[1], other[0]});
  for (int b = 0; b < 4; b++) fm[1].expected[b] = other[b];
  run_frames(2);
  expect_true(st.sec[1].tim_s, "port 1 TIM-S not declared");
  reg_read(1'b0, 32'h108, value);
  expect_true(value[3], "port 1 TIM_S event not set");
endtask

// Section DCC against the generator, and LOS on one port
task automatic test_sdcc_los();
  int offsets[PORTS] = '{2, 3, 0, 1};
  logic [31:0] value;
  setup(1'b0, 4'b1100, 0, offsets);
  check_dcc_truth = 1'b1;
  wait_in_frame(2.2);
  run_frames(3);
  $display("LOS on port 2");
  los[2] <= 1'b1;
  run_frames(1.5);
  expect_true(st.sec[2].los && s_frm.hold[2] && !s_frm.hold[1], "LOS not shown on port 2 alone");
  los[2] <= 1'b0;
  run_frames(3);
  reg_read(1'b0, 32'h208, value);
  expect_true(value[0], "port 2 LOS event not set");
  reg_write(1'b0, 32'h208, 32'h1);
  reg_read(1'b0, 32'h208, value);
  expect_true(!value[0], "port 2 LOS event not cleared");

  // Raise LOS on a SONET port as well
  $display("LOS on port 0");
  los[0] <= 1'b1;
  run_frames(1.5);
  expect_true(st.sec[0].los && s_frm.hold[0] && !s_frm.hold[1], "LOS not shown on port 0 alone");
  los[0] <= 1'b0;
  run_frames(3);
  for (int p = 0; p < PORTS; p++) begin
    $display("port %0d: %0d section and %0d line DCC bytes", p, sdcc_seen[p], ldcc_seen[p]);
    expect_true(sdcc_seen[p] >= ((p == 0 || p == 2) ? 3 * 5 : 3 * 7), $sformatf(
                "port %0d too few section DCC bytes", p));
  end
endtask

// K1/K2, AIS-L, RDI-L, S1, REI-L, pass-through bytes and line DCC
task automatic test_line_oh();
  int offsets[PORTS] = '{1, 1, 3, 3};
  int unsigned reserved_offsets[4] = '{32'h0040, 32'h00FC, 32'h0400, 32'hFFFC};
  logic [31:0] value;
  setup(1'b0, 4'b1010, 0, offsets);
  check_dcc_truth = 1'b1;
  reg_write(1'b1, 32'h100, 32'h1);
  lm[1].m0_enable = 1'b1;
  wait_in_frame(2.2);
  run_frames(2.1);

  $display("K1/K2 with a glitch, then a steady change");
  for (int p = 0; p < PORTS; p++) begin
    gen[p].k1 = 8'h21;
    gen[p].k2 = 8'h40;
    gen[p].e1 = 8'hE1;
    gen[p].f1 = 8'hF1;
    gen[p].e2 = 8'hE2;
    gen[p].m1 = 300 + 100 * p;
    gen[p].m0 = (300 + 100 * p) / 256;
  end
  run_frames(2);
  for (int p = 0; p < PORTS; p++) gen[p].k1 = 8'h22;
  run_frames(4);
  reg_read(1'b1, 32'h014, value);
  expect_true(value[15:0] == 16'h4022, $sformatf("port 0 APS %h", value));

  $display("AIS-L and RDI-L");
  for (int p = 0; p < PORTS; p++) gen[p].k2 = (p < 2) ? 8'h47 : 8'h46;
  run_frames(7);
  expect_true(st.line[0].ais_l && st.line[1].ais_l && st.line[2].rdi_l && st.line[3].rdi_l,
              "AIS-L or RDI-L");
  for (int p = 0; p < PORTS; p++) begin
    gen[p].k2 = 8'h40;
    gen[p].s1 = 8'h04;
    gen[p].m1 = 1600 + p;
    gen[p].m0 = (1600 + p) / 256;
  end
  run_frames(9);
  expect_true(!st.line[0].ais_l && !st.line[2].rdi_l, "AIS-L or RDI-L not cleared");

  $display("REI-L at the top of the M0/M1 range");
  for (int value = 1536; value <= 1537; value++) begin
    int reports = count_reports[1];
    gen[1].m1 = value % 256;
    gen[1].m0 = value / 256;
    run_frames(2);
    expect_true(count_reports[1] > reports, "port 1 gave no frame count");
  end
  reg_read(1'b1, 32'h018, value);
  expect_true(value[7:0] == 8'h04, "port 0 S1 not accepted");
  reg_read(1'b1, 32'h01C, value);
  expect_true(value[23:0] == 24'hE2F1E1, $sformatf("port 0 PASS %h", value));
  reg_read(1'b1, 32'h008, value);
  expect_true(value[3:0] == 4'hD, $sformatf("port 0 EVENT %h", value));
  reg_read(1'b1, 32'h208, value);
  expect_true(value[3:0] == 4'hE, $sformatf("port 2 EVENT %h", value));
  reg_write(1'b1, 32'h008, 32'h5);
  reg_read(1'b1, 32'h008, value);
  expect_true(value[3:0] == 4'h8, $sformatf("port 0 EVENT %h after clearing bits 0 and 2", value));

  $display("reserved offsets");
  foreach (reserved_offsets[i]) begin
    reg_write(1'b0, reserved_offsets[i], 32'hFFFF_FFFF);
    reg_write(1'b1, reserved_offsets[i], 32'hFFFF_FFFF);
    reg_read(1'b0, reserved_offsets[i], value);
    expect_true(value == 0, $sformatf("framer offset %h reads %h", reserved_offsets[i], value));
    reg_read(1'b1, reserved_offsets[i], value);
    expect_true(value == 0, $sformatf("line offset %h reads %h", reserved_offsets[i], value));
  end

  $display("restart port 1");
  @(posedge clk);
  cfg.restart[1] <= 1'b1;
  lm[1].restart();
  fm[1].trace_restart();
  @(posedge clk);
  cfg.restart[1] <= 1'b0;
  reg_read(1'b1, 32'h114, value);
  expect_true(value == 0, "port 1 APS not cleared by restart");
  run_frames(4);
  for (int p = 0; p < PORTS; p++) begin
    expect_true(count_reports[p] > 20, $sformatf("port %0d too few frame counts", p));
    expect_true(ldcc_seen[p] > 9 * 20, $sformatf("port %0d too few line DCC bytes", p));
  end
endtask

task automatic run_test(string name);
  case (name)
    "align_192": test_align_192();
    "align_768": test_align_768();
    "oof_lof":   test_oof_lof();
    "slip_768":  test_slip_768();
    "slip_192":  test_slip_192();
    "ber":       test_ber();
    "j0_tim":    test_j0_tim();
    "sdcc_los":  test_sdcc_los();
    "line_oh":   test_line_oh();
    default:     fail($sformatf("unknown test %s", name));
  endcase
endtask
