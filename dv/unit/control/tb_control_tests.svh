// addresses from the register map
localparam bit [11:0] AId = 12'h000;
localparam bit [11:0] AControl = 12'h004;
localparam bit [11:0] AStatus = 12'h008;
localparam bit [11:0] AApplyEvent = 12'h00C;
localparam bit [11:0] AR0Sq = 12'h010;
localparam bit [11:0] AWindow = 12'h024;
localparam bit [11:0] AChiScale = 12'h028;
localparam bit [11:0] ACdfSelect = 12'h02C;
localparam bit [11:0] AStatEvent = 12'h030;
localparam bit [11:0] ACdf0 = 12'h400;
localparam bit [11:0] ACdf1 = 12'h800;

localparam bit [11:0] Listed[61] = '{
    12'h000,
    12'h004,
    12'h008,
    12'h00C,
    12'h010,
    12'h014,
    12'h018,
    12'h01C,
    12'h020,
    12'h024,
    12'h028,
    12'h02C,
    12'h030,
    12'h040,
    12'h044,
    12'h048,
    12'h04C,
    12'h050,
    12'h054,
    12'h058,
    12'h060,
    12'h064,
    12'h068,
    12'h06C,
    12'h070,
    12'h074,
    12'h078,
    12'h080,
    12'h084,
    12'h088,
    12'h08C,
    12'h090,
    12'h094,
    12'h098,
    12'h0A0,
    12'h0A4,
    12'h0A8,
    12'h0AC,
    12'h0B0,
    12'h0B4,
    12'h0B8,
    12'h100,
    12'h104,
    12'h108,
    12'h10C,
    12'h110,
    12'h114,
    12'h120,
    12'h124,
    12'h128,
    12'h12C,
    12'h130,
    12'h134,
    12'h138,
    12'h140,
    12'h144,
    12'h148,
    12'h14C,
    12'h150,
    12'h154,
    12'h158
};

localparam bit [11:0] Unlisted[16] = '{
    12'h034,
    12'h038,
    12'h03C,
    12'h05C,
    12'h07C,
    12'h0BC,
    12'h0C0,
    12'h0FC,
    12'h118,
    12'h11C,
    12'h13C,
    12'h15C,
    12'h200,
    12'h3FC,
    12'hC00,
    12'hFFC
};

localparam bit [11:0] Staged[27] = '{
    12'h010,
    12'h014,
    12'h018,
    12'h01C,
    12'h020,
    12'h028,
    12'h02C,
    12'h040,
    12'h044,
    12'h048,
    12'h04C,
    12'h050,
    12'h060,
    12'h064,
    12'h068,
    12'h06C,
    12'h070,
    12'h080,
    12'h084,
    12'h088,
    12'h08C,
    12'h090,
    12'h0A0,
    12'h0A4,
    12'h0A8,
    12'h0AC,
    12'h0B0
};

task automatic reset_both();
  rst_n_async   <= 1'b0;
  presetn_async <= 1'b0;
  idle_pclk(4);
  idle_clk(4);
  rst_n_async   <= 1'b1;
  presetn_async <= 1'b1;
  idle_pclk(20);
  idle_clk(20);
endtask

task automatic wait_settled();
  while (!must_perform()) @(posedge pclk);
endtask

// reset values and every listed register readable or refused as the map says
task automatic test_reset_values(input bit full_tables);
  bit [31:0] rdata;
  expect_rd(AId, 32'h4C50_0100, "ID");
  expect_rd(AStatus, 32'h0000_000C, "STATUS after reset");
  expect_rd(AApplyEvent, 32'h0, "APPLY_EVENT after reset");
  expect_rd(AStatEvent, 32'h0, "STAT_EVENT after reset");
  expect_rd(AR0Sq, 32'd4727, "R0_SQ reset");
  expect_rd(12'h014, 32'd5, "RMIN_SQ reset");
  expect_rd(12'h018, 32'd0, "REGIONS reset");
  expect_rd(12'h01C, {16'd573, 16'd344}, "ETA_BOUND01 reset");
  expect_rd(12'h020, 32'd688, "ETA_BOUND2 reset");
  expect_rd(AWindow, 32'd16, "WINDOW reset");
  expect_rd(AChiScale, 32'd4096, "CHI_SCALE reset");
  expect_rd(ACdfSelect, 32'd0, "CDF_SELECT reset");
  for (int r = 0; r < 4; r++) begin
    bit [11:0] base;
    base = 12'h040 + 12'(r * 'h20);
    expect_rd(base + 12'h00, {13'd0, 3'd6, 16'hF800}, "HIST reset");
    expect_rd(base + 12'h04, 32'd16, "MIN_ENTRIES reset");
    expect_rd(base + 12'h08, {16'd512, 16'd2048}, "FALLBACK reset");
    expect_rd(base + 12'h0C, 32'd64, "RMS_FLOOR reset");
    expect_rd(base + 12'h10, 32'd0, "CUTS reset");
  end
  for (int j = 0; j < 256; j++) begin
    if (full_tables || j % 17 == 0 || j == 255) begin
      expect_rd(ACdf0 + 12'(4 * j), 32'(cdf_reset_table[j]), "CDF0 reset");
      expect_rd(ACdf1 + 12'(4 * j), 32'(cdf_reset_table[j]), "CDF1 reset");
    end
  end
  foreach (Listed[i]) rd(Listed[i], rdata);
endtask

task automatic test_refusals();
  bit err;
  bit [31:0] rdata;
  foreach (Unlisted[i]) begin
    rd(Unlisted[i], rdata);
    check(last_err, $sformatf("read of unlisted 0x%03h accepted", Unlisted[i]));
    expect_wr(Unlisted[i], 32'hFFFF_FFFF, 1, "unlisted");
  end
  for (int i = 0; i < 8; i++) begin
    bit [11:0] addr;
    addr = 12'($urandom()) | 12'($urandom_range(1, 3));
    rd(addr, rdata);
    check(last_err, "unaligned read accepted");
    expect_wr(addr, 32'h0, 1, "unaligned");
  end
  foreach (Listed[i]) begin
    apb(1, Listed[i], 32'h0000_0010, 4'h7, err, rdata);
    check(err, "partial strobe accepted");
  end
  rd(AControl, rdata);
  check(last_err, "read of CONTROL accepted");
  foreach (Listed[i]) begin
    if (Listed[i] inside {AId, AStatus, AApplyEvent, AStatEvent} || Listed[i] >= 12'h100 ||
          (Listed[i] >= 12'h040 && (Listed[i] % 'h20) inside {'h14, 'h18})) begin
      expect_wr(Listed[i], 32'h1, 1, "read-only");
    end
  end
  expect_wr(AWindow, 32'd0, 1, "WINDOW 0");
  expect_wr(AWindow, 32'd65, 1, "WINDOW 65");
  expect_wr(AWindow, 32'h80, 1, "WINDOW 128");
  expect_wr(AWindow, 32'd64, 0, "WINDOW 64");
  expect_wr(AWindow, 32'd1, 0, "WINDOW 1");
  expect_rd(AWindow, 32'd1, "WINDOW readback");
  expect_wr(AWindow, 32'hFFFF_FF10, 0, "WINDOW upper bits");
  expect_rd(AWindow, 32'd16, "WINDOW field");
endtask

task automatic test_staged_access(input int rounds);
  bit [31:0] rdata;
  for (int n = 0; n < rounds; n++) begin
    foreach (Staged[i]) begin
      bit [31:0] value;
      value = $urandom();
      if (Staged[i] == ACdfSelect) value[0] = 1'b0;
      wr(Staged[i], value);
      rd(Staged[i], rdata);
    end
  end
  wr(ACdfSelect, 0);
endtask

task automatic apply_and_start();
  wr(AControl, 32'h1);
  check(!last_err, "apply refused");
  pulse_event();
endtask

task automatic test_apply();
  bit [31:0] rdata;
  bit [15:0] seq;
  wr(AR0Sq, 32'd1234);
  wr(AControl, 32'h1);
  check(!last_err, "apply refused");
  expect_rd(AStatus, 32'h0000_000D, "STATUS pending");
  expect_wr(AR0Sq, 32'd99, 1, "staged write while pending");
  expect_wr(12'h050, 32'd99, 1, "region write while pending");
  expect_wr(AControl, 32'h1, 1, "second apply");
  expect_wr(AControl, 32'h3, 1, "second apply with clear");
  expect_rd(AR0Sq, 32'd1234, "staged readback while pending");
  seq = next_seq;
  pulse_event();
  idle_clk(2);
  expect_rd(AApplyEvent, {15'd0, 1'b1, seq}, "APPLY_EVENT");
  expect_wr(AR0Sq, 32'd4000, 0, "staged write after apply");

  // apply performed in the same cycle as a first beat waits for the next one
  seq = next_seq;
  event_align = 1;
  wr(AControl, 32'h1);
  check(!last_err, "aligned apply refused");
  check(!event_align, "first beat not aligned with the apply");
  rd(AStatus, rdata);
  check(rdata[0], "apply with a first beat not pending");
  expect_rd(AApplyEvent, {15'd0, 1'b1, seq - 16'd1}, "APPLY_EVENT unchanged");
  pulse_event();
  expect_rd(AApplyEvent, {15'd0, 1'b1, seq + 16'd1}, "APPLY_EVENT following event");
endtask

task automatic wait_bank_free();
  idle_clk(LastUse + 4);
endtask

task automatic test_cdf();
  bit [31:0] rdata;
  // bank 0 active: refused, bank 1 free
  expect_wr(ACdf0 + 12'd8, 32'd100, 1, "write to the active bank");
  wait_bank_free();
  for (int j = 0; j < 256; j++) begin
    wr(ACdf1 + 12'(4 * j), 32'(j * 128));
    check(!last_err, "write to a free bank refused");
  end
  expect_rd(ACdf1 + 12'd40, 32'd1280, "CDF1 readback");

  // decreasing and over 1.0 refuse the apply
  wr(ACdfSelect, 32'h1);
  wr(ACdf1 + 12'd40, 32'd1);
  expect_rd(AStatus, 32'h0000_0004, "bank 1 invalid");
  expect_wr(AControl, 32'h1, 1, "apply of a decreasing bank");
  wr(ACdf1 + 12'd40, 32'd1280);
  wr(ACdf1 + 12'd1020, 32'h8001);
  expect_wr(AControl, 32'h3, 1, "apply of a bank over 1.0");
  wr(ACdf1 + 12'd1020, 32'h8000);
  expect_rd(AStatus, 32'h0000_000C, "bank 1 valid at 0x8000");

  // pending bank refused, then active bank and the bank still in flight
  pulse_event();
  wr(AControl, 32'h1);
  check(!last_err, "apply of a valid bank refused");
  expect_wr(ACdf1 + 12'd16, 32'd512, 1, "write to the pending bank");
  pulse_event();
  expect_wr(ACdf0 + 12'd16, 32'd0, 1, "write to a bank in flight");
  expect_wr(ACdf1 + 12'd16, 32'd512, 1, "write to the new active bank");
  rd(AStatus, rdata);
  wait_bank_free();
  expect_rd(AStatus, 32'h0000_000E, "bank 0 free");
  wr(ACdf0 + 12'd16, cdf_reset_table[4]);
  check(!last_err, "write to a free bank refused");

  // back to bank 0, with bank 1 in flight
  wr(ACdfSelect, 32'h0);
  pulse_event();
  apply_and_start();
  expect_wr(ACdf1 + 12'd16, 32'd512, 1, "write to bank 1 in flight");
  expect_wr(ACdf0 + 12'd16, cdf_reset_table[4], 1, "write to the active bank 0");
  wait_bank_free();
  expect_wr(ACdf1 + 12'd16, 32'd512, 0, "write to bank 1 after its last use");
endtask

task automatic force_count(input int slot, input bit [31:0] value);
  force_value = value;
  @(negedge clk);
  case (slot)
    0: force dut.u_counters.g_slot[0].g_counter.u_counter.value = force_value;
    8: force dut.u_counters.g_slot[8].g_counter.u_counter.value = force_value;
    default: force dut.u_counters.g_slot[22].g_counter.u_counter.value = force_value;
  endcase
  @(negedge clk);
  case (slot)
    0: release dut.u_counters.g_slot[0].g_counter.u_counter.value;
    8: release dut.u_counters.g_slot[8].g_counter.u_counter.value;
    default: release dut.u_counters.g_slot[22].g_counter.u_counter.value;
  endcase
  m_count[slot] = value;
endtask

task automatic test_counters();
  bit [31:0] rdata;
  traffic = 1;
  idle_clk(300);
  for (int i = 0; i < 23; i++) begin
    if (!(i inside {6, 7, 15})) rd(12'h100 + 12'(4 * i), rdata);
  end
  // clear with steps in the same cycle
  wr(AControl, 32'h2);
  check(!last_err, "clear refused");
  rd(12'h120, rdata);
  traffic = 0;
  idle_clk(4);
  force_count(0, 32'hFFFF_FFF0);
  force_count(8, 32'hFFFF_FFF0);
  force_count(22, 32'hFFFF_FF80);
  traffic = 1;
  idle_clk(60);
  expect_rd(12'h100, 32'hFFFF_FFFF, "EVENTS_IN saturated");
  expect_rd(12'h120, 32'hFFFF_FFFF, "CH_IN saturated");
  expect_rd(12'h158, 32'hFFFF_FFFF, "NE_SENT saturated");
  wr(AControl, 32'h2);
  rd(12'h120, rdata);
  check(rdata < 32'h1000, "clear of a saturated counter");
  traffic = 0;
  idle_clk(4);
endtask

// one reset of a domain alone at a phase of an access in flight
task automatic reset_during_access(input bit core, input int phase, input int length);
  bit [31:0] rdata;
  bit err;
  bit [31:0] value;
  value = $urandom();
  fork
    apb(1, AChiScale, value, 4'hF, err, rdata);
    begin
      if (core) begin
        idle_clk(phase);
        rst_n_async <= 1'b0;
        idle_clk(length);
        rst_n_async <= 1'b1;
      end else begin
        idle_pclk(phase);
        presetn_async <= 1'b0;
        idle_pclk(length);
        presetn_async <= 1'b1;
      end
    end
  join
  // first cycle after the reset ends, then once the bridge settled
  rd(AR0Sq, rdata);
  wait_settled();
  rd(AChiScale, rdata);
  expect_rd(AId, 32'h4C50_0100, "ID after a reset");
endtask

task automatic test_resets();
  bit [31:0] rdata;
  wait_settled();
  for (int phase = 0; phase < 14; phase++) begin
    reset_during_access(1, phase, $urandom_range(1, 6));
    reset_during_access(0, phase, $urandom_range(1, 6));
  end

  // held core reset: refused and not performed
  rst_n_async <= 1'b0;
  idle_pclk(20);
  idle_clk(20);
  rd(AId, rdata);
  check(last_err && last_performed == 0, "access during a core reset taken");
  wr(AChiScale, 32'd77);
  check(last_err && last_performed == 0, "write during a core reset taken");

  // taken again within 16 pclk plus 16 clk cycles of the release
  rst_n_async <= 1'b1;
  #(16 * 2 * longint'(pclk_half) + 16 * 2 * ClkHalf);
  @(posedge pclk);
  rd(AId, rdata);
  check(!last_err && last_performed == 1 && rdata == 32'h4C50_0100,
        "access after the core reset bound");
  expect_rd(AChiScale, 32'd4096, "CHI_SCALE back to reset");

  // APB reset alone leaves the configuration
  wr(AChiScale, 32'd321);
  presetn_async <= 1'b0;
  idle_pclk(3);
  presetn_async <= 1'b1;
  @(posedge pclk);
  rd(AId, rdata);
  wait_settled();
  expect_rd(AChiScale, 32'd321, "configuration kept over an APB reset");
endtask

task automatic test_random(input int count);
  bit [31:0] rdata;
  bit err;
  traffic = 1;
  for (int n = 0; n < count; n++) begin
    int pick;
    bit [11:0] addr;
    pick = $urandom_range(0, 9);
    if (pick < 4) addr = Listed[$urandom_range(0, $size(Listed)-1)];
    else if (pick < 6) addr = Staged[$urandom_range(0, $size(Staged)-1)];
    else if (pick < 8) addr = 12'h400 + 12'($urandom_range(0, 511) * 4);
    else addr = 12'($urandom());
    if ($urandom_range(0, 1) == 1) begin
      bit [31:0] value;
      value = $urandom();
      if (addr >= 12'h400 && addr < 12'hC00) value = 32'($urandom_range(0, 32768));
      if (addr == AControl) value = value & 32'h3;
      apb(1, addr, value, ($urandom_range(0, 7) == 0) ? 4'($urandom()) : 4'hF, err, rdata);
    end else begin
      rd(addr, rdata);
    end
    if ($urandom_range(0, 4) == 0) idle_pclk($urandom_range(0, 40));
  end
  traffic = 0;
  idle_clk(4);
endtask

initial begin
  int unsigned periods[3];
  // both resets assert at once, so a random start state is cleared
  rst_n_async   = 1'b0;
  presetn_async = 1'b0;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  build_default_table();
  model_reset();
  // equal, faster and slower APB clock, each from a random phase
  periods[0] = ClkHalf;
  periods[1] = 350 + $urandom_range(0, 40);
  periods[2] = 2900 + $urandom_range(0, 400);
  idle_clk(3);
  for (int ratio = 0; ratio < 3; ratio++) begin
    pclk_half = periods[ratio];
    pclk_kick = $urandom_range(1, 2 * periods[ratio]);
    reset_both();
    wait_settled();
    test_reset_values(ratio == 0);
    test_refusals();
    test_staged_access(2);
    test_apply();
    test_cdf();
    test_counters();
    test_resets();
    test_random(300);
  end
  $display("tb_control: %0d passed, %0d failed", passed, failed);
  $finish;
end
