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
localparam bit [11:0] ASnapshotSeq = 12'h118;
localparam bit [11:0] ACdf0 = 12'h400;
localparam bit [11:0] ACdf1 = 12'h800;

localparam bit [11:0] Listed[62] = '{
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
    12'h118,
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
    12'h0F8,
    12'h0FC,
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
  expect_wr(AControl, 32'h7, 1, "second apply with clear and snapshot");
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

// counter slots and the three balances of the specification
localparam int SlotEventsIn = 0;
localparam int SlotEventsOut = 1;
localparam int SlotEventsDropped = 2;
localparam int SlotBadType = 5;
localparam int SlotChIn = 8;
localparam int SlotChDiscard = 9;
localparam int SlotChSent = 14;
localparam int SlotNeIn = 16;
localparam int SlotNeCut = 20;
localparam int SlotNeSent = 22;

typedef bit [22:0][31:0] counter_set_t;

task automatic read_counters(output counter_set_t values);
  values = '0;
  for (int i = 0; i < 23; i++) begin
    if (!(i inside {6, 7, 15})) rd(12'h100 + 12'(4 * i), values[i]);
  end
endtask

task automatic check_balance(input counter_set_t v, input string what);
  check(v[0] == v[1] + v[2], $sformatf(
        "%s: EVENTS_IN 0x%08h, out and dropped 0x%08h", what, v[0], v[1] + v[2]));
  check(v[8] == v[9] + v[10] + v[11] + v[12] + v[13] + v[14], $sformatf(
        "%s: CH_IN 0x%08h does not balance", what, v[8]));
  check(v[16] == v[17] + v[18] + v[19] + v[20] + v[21] + v[22], $sformatf(
        "%s: NE_IN 0x%08h does not balance", what, v[16]));
endtask

// a balanced set near the top, forced into the counter flops for one cycle with the
// counters' own step checks off, because the jump is no step
`define LPW_FORCE_COUNTER(slot) \
  force dut.u_counters.u_bank.g_slot[slot].g_counter.u_counter.value = preload[slot];
`define LPW_RELEASE_COUNTER(slot) \
  release dut.u_counters.u_bank.g_slot[slot].g_counter.u_counter.value;

task automatic preload_counters();
  preload = '0;
  preload[SlotEventsIn] = 32'hFFFF_FFEC;
  preload[SlotEventsOut] = 32'hFFFF_FFE0;
  preload[SlotEventsDropped] = 32'h0000_000C;
  preload[SlotBadType] = 32'hFFFF_FFFE;
  preload[SlotChIn] = 32'hFFFF_FE00;
  preload[SlotChDiscard] = 32'h0000_0010;
  preload[SlotChSent] = 32'hFFFF_FDF0;
  preload[SlotNeIn] = 32'hFFFF_FF00;
  preload[SlotNeCut] = 32'h0000_0100;
  preload[SlotNeSent] = 32'hFFFF_FE00;
  $assertoff(0, dut.u_counters);
  @(negedge clk);
  `LPW_FORCE_COUNTER(0)
  `LPW_FORCE_COUNTER(1)
  `LPW_FORCE_COUNTER(2)
  `LPW_FORCE_COUNTER(5)
  `LPW_FORCE_COUNTER(8)
  `LPW_FORCE_COUNTER(9)
  `LPW_FORCE_COUNTER(14)
  `LPW_FORCE_COUNTER(16)
  `LPW_FORCE_COUNTER(20)
  `LPW_FORCE_COUNTER(22)
  @(negedge clk);
  `LPW_RELEASE_COUNTER(0)
  `LPW_RELEASE_COUNTER(1)
  `LPW_RELEASE_COUNTER(2)
  `LPW_RELEASE_COUNTER(5)
  `LPW_RELEASE_COUNTER(8)
  `LPW_RELEASE_COUNTER(9)
  `LPW_RELEASE_COUNTER(14)
  `LPW_RELEASE_COUNTER(16)
  `LPW_RELEASE_COUNTER(20)
  `LPW_RELEASE_COUNTER(22)
  m_count = preload;
  @(negedge clk);
  @(negedge clk);
  $asserton(0, dut.u_counters);
endtask

// snapshot in mid-traffic, the registers held until the next one, clear alone, clear
// and snapshot in one write, and the refused write that changes neither
task automatic test_counters();
  counter_set_t first;
  counter_set_t again;
  counter_set_t before_clear;
  counter_set_t after_clear;
  bit [31:0] rdata;
  bit [31:0] seq;
  traffic = 1;
  idle_clk(300);
  for (int i = 0; i < 23; i++) begin
    if (!(i inside {6, 7, 15})) rd(12'h100 + 12'(4 * i), rdata);
  end

  rd(ASnapshotSeq, rdata);
  seq = rdata;
  expect_wr(AControl, 32'h4, 0, "snapshot");
  expect_rd(ASnapshotSeq, seq + 1, "snapshot number after a snapshot");
  read_counters(first);
  check_balance(first, "snapshot in traffic");
  check(first[SlotEventsIn] != 0 && first[SlotBadType] != 0, "snapshot saw no traffic");
  idle_clk(200);
  read_counters(again);
  check(again == first, "counter registers changed without a snapshot");

  expect_wr(AControl, 32'h2, 0, "clear");
  read_counters(again);
  check(again == first, "clear changed the counter registers");
  expect_rd(ASnapshotSeq, seq + 1, "snapshot number after a clear");
  idle_clk(200);
  expect_wr(AControl, 32'h6, 0, "clear and snapshot");
  read_counters(before_clear);
  check_balance(before_clear, "clear and snapshot");
  check(before_clear[SlotEventsIn] != 0, "clear and snapshot took the cleared counts");
  expect_wr(AControl, 32'h4, 0, "snapshot after a clear");
  read_counters(after_clear);
  check_balance(after_clear, "snapshot after a clear");

  // an apply refused takes the clear and the snapshot of its write with it. Random first
  // beats stop meanwhile, because one between the two writes would take the pending apply.
  traffic = 0;
  expect_wr(AControl, 32'h1, 0, "apply");
  expect_wr(AControl, 32'h7, 1, "apply, clear and snapshot while pending");
  traffic = 1;
  read_counters(again);
  check(again == after_clear, "refused write took a snapshot");
  expect_rd(ASnapshotSeq, seq + 3, "snapshot number after a refused write");
  expect_wr(AControl, 32'h4, 0, "snapshot while pending");
  read_counters(again);
  check_balance(again, "snapshot while pending");
  check(again[SlotEventsIn] >= after_clear[SlotEventsIn], "refused write cleared the counters");
  pulse_event();
  traffic = 0;
  idle_clk(4);
endtask

// counters wrap modulo 2^32, and a snapshot taken after the wrap still balances
task automatic test_wrap();
  counter_set_t values;
  traffic = 0;
  idle_clk(4);
  expect_wr(AControl, 32'h2, 0, "clear before the preload");
  idle_clk(4);
  preload_counters();
  expect_wr(AControl, 32'h4, 0, "snapshot of the preload");
  read_counters(values);
  check_balance(values, "preload");
  traffic = 1;
  idle_clk(600);
  expect_wr(AControl, 32'h4, 0, "snapshot after the wrap");
  read_counters(values);
  check_balance(values, "after the wrap");
  foreach (preload[slot]) begin
    if (preload[slot] > 32'h8000_0000) begin
      check(values[slot] < preload[slot], $sformatf(
            "counter %0d did not wrap: 0x%08h", slot, values[slot]));
    end
  end
  traffic = 0;
  idle_clk(4);
endtask

// accesses after a reset, in the first cycle after it ends and once the bridge settled
task automatic after_reset();
  bit [31:0] rdata;
  rd(AR0Sq, rdata);
  wait_settled();
  rd(AChiScale, rdata);
  expect_rd(AId, 32'h4C50_0100, "ID after a reset");
endtask

// one APB reset alone at a phase of a write in flight
task automatic apb_reset_during_access(input int phase, input int length);
  bit [31:0] rdata;
  bit err;
  bit [31:0] value;
  value = $urandom();
  fork
    apb(1, AChiScale, value, 4'hF, err, rdata);
    begin
      idle_pclk(phase);
      presetn_async <= 1'b0;
      idle_pclk(length);
      presetn_async <= 1'b1;
    end
  join
  after_reset();
endtask

// one core reset alone, asserted a delay after an access to CHI_SCALE is called
task automatic core_reset_during_access(input bit write, input longint delay, input int length);
  bit [31:0] rdata;
  bit err;
  bit [31:0] value;
  value = $urandom();
  if (!write) wr(AChiScale, value);
  fork
    apb(write, AChiScale, value, write ? 4'hF : 4'h0, err, rdata);
    begin
      // the release waits half a clk period, because a fall in the time step of a rising clk
      // edge would otherwise count that edge and could leave a pulse of no width
      #(delay);
      rst_n_async <= 1'b0;
      #(ClkHalf);
      idle_clk(length);
      rst_n_async <= 1'b1;
    end
  join
  after_reset();
endtask

// The core reset is swept in steps of half the faster clock's half period, each with a
// random offset inside the step, from the call of the access to past its end. The span
// is timed on an access without a reset, so that the sweep reaches the cycles in which
// the acknowledge crosses back to pclk at every clock ratio.
task automatic core_reset_sweep(input bit write);
  bit [31:0] rdata;
  bit err;
  longint start;
  longint span;
  longint step;
  if (!write) wr(AChiScale, $urandom());
  start = $time;
  apb(write, AChiScale, $urandom(), write ? 4'hF : 4'h0, err, rdata);
  span = $time - start + 4 * longint'(pclk_half) + 4 * ClkHalf;
  if (span < 28 * ClkHalf) span = 28 * ClkHalf;
  step = ((pclk_half < ClkHalf) ? pclk_half : ClkHalf) / 2;
  for (longint delay = 0; delay < span; delay += step) begin
    longint jitter;
    int length;
    jitter = $urandom_range(0, int'(step) - 1);
    length = $urandom_range(1, 6);
    core_reset_during_access(write, delay + jitter, length);
  end
endtask

task automatic test_resets();
  bit [31:0] rdata;
  wait_settled();
  core_reset_sweep(1);
  core_reset_sweep(0);
  for (int phase = 0; phase < 14; phase++) begin
    apb_reset_during_access(phase, $urandom_range(1, 6));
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
      if (addr == AControl) value = value & 32'h7;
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
    test_wrap();
    test_resets();
    test_random(300);
  end
  $display("tb_control: %0d passed, %0d failed", passed, failed);
  $finish;
end
