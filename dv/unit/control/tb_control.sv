module tb_control;

  import lpw_pkg::*;
  import tb_unit_pkg::*;

  localparam int unsigned ClkHalf = 870;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned XferTimeout = 3000;
  localparam int unsigned LastUse = 212;

  // clocks and resets
  logic clk = 1'b0;
  logic pclk = 1'b0;
  int unsigned pclk_half = ClkHalf;
  int unsigned pclk_kick = 0;
  logic rst_n_async = 1'b1;
  logic presetn_async = 1'b1;
  logic rst_n;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // core side stimulus
  logic event_start = 1'b0;
  logic [SeqWidth-1:0] event_seq = '0;
  logic stats_valid = 1'b0;
  logic [SeqWidth-1:0] stats_seq = '0;
  region_stats_t [Regions-1:0] stats = '0;
  ingest_count_t ingest_count = '0;
  logic retire_valid = 1'b0;
  retire_t retire = '0;
  cfg_t cfg_next;
  logic [CdfBanks-1:0][CdfEntries-1:0][WeightWidth-1:0] cdf_table;

  int unsigned seed = 1;

  always #(ClkHalf) clk = !clk;

  always begin
    #(pclk_half) pclk = !pclk;
    if (pclk_kick != 0) begin
      #(pclk_kick);
      pclk_kick = 0;
    end
  end

  lpw_reset_sync u_core_reset (
      .clk(clk),
      .arst_n(rst_n_async),
      .rst_n(rst_n)
  );

  lpw_control dut (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_async(rst_n_async),
      .pclk(pclk),
      .presetn_async(presetn_async),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .event_start(event_start),
      .event_seq(event_seq),
      .stats_valid(stats_valid),
      .stats_seq(stats_seq),
      .stats(stats),
      .ingest_count(ingest_count),
      .retire_valid(retire_valid),
      .retire(retire),
      .cfg_next(cfg_next),
      .cdf_table(cdf_table)
  );

  // reference model of the register map

  typedef struct {
    bit active;
    bit write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [3:0] strb;
    int performed;
    bit exp_err;
    bit [31:0] exp_rdata;
    bit core_reset;
    longint core_reset_time;
    longint start_time;
  } xfer_t;

  cfg_t m_staged;
  cfg_t m_active;
  bit m_pending;
  bit [15:0] m_apply_seq;
  bit m_apply_seen;
  bit [15:0] m_stat_seq;
  bit m_stat_seen;
  region_stats_t [Regions-1:0] m_stat;
  logic [CdfBanks-1:0][CdfEntries-1:0][WeightWidth-1:0] m_bank;
  bit [22:0][31:0] m_count;
  bit [22:0][31:0] m_snapshot;
  bit [15:0] m_snapshot_seq;
  bit [22:0][31:0] m_step;
  longint m_cycle = 0;
  longint m_last_start[2];
  bit m_started[2];
  bit [15:0] cdf_reset_table[256];

  xfer_t cur;
  xfer_t abandoned;
  longint core_release_time = 0;
  longint apb_release_time = 0;

  // entry j is round(32768 * erf(sqrt(j / 32))), summed as a series
  function automatic real erf_series(input real x);
    real term;
    real sum;
    sum  = x;
    term = x;
    for (int n = 1; n < 120; n++) begin
      term = -term * x * x / n;
      sum  = sum + term / (2 * n + 1);
    end
    return 2.0 / $sqrt(3.14159265358979323846) * sum;
  endfunction

  function automatic void build_default_table();
    for (int j = 0; j < 256; j++) begin
      real v;
      v = 32768.0 * erf_series($sqrt(j / 32.0));
      cdf_reset_table[j] = 16'($rtoi(v + 0.5));
    end
  endfunction

  function automatic cfg_t spec_default();
    cfg_t c;
    c.r0_sq = 17'd4727;
    c.rmin_sq = 17'd5;
    c.region_last = 2'd0;
    c.eta_bound[0] = 12'd344;
    c.eta_bound[1] = 12'd573;
    c.eta_bound[2] = 12'd688;
    c.window = 7'd16;
    c.chi_scale = 16'd4096;
    c.cdf_bank = 1'b0;
    for (int r = 0; r < 4; r++) begin
      c.region[r].offset = -16'sd2048;
      c.region[r].width_shift = 3'd6;
      c.region[r].min_entries = 13'd16;
      c.region[r].fallback_median = 16'sd2048;
      c.region[r].fallback_rms = 16'd512;
      c.region[r].rms_floor = 16'd64;
      c.region[r].weight_cut = 16'd0;
      c.region[r].pt_cut = 16'd0;
    end
    return c;
  endfunction

  function automatic void model_reset();
    m_staged = spec_default();
    m_active = spec_default();
    m_pending = 0;
    m_apply_seq = 0;
    m_apply_seen = 0;
    m_stat_seq = 0;
    m_stat_seen = 0;
    m_stat = '0;
    for (int b = 0; b < 2; b++) begin
      for (int j = 0; j < 256; j++) begin
        m_bank[b][j] = cdf_reset_table[j];
      end
      m_started[b] = 0;
      m_last_start[b] = 0;
    end
    m_count = '0;
    m_snapshot = '0;
    m_snapshot_seq = '0;
    m_step = '0;
  endfunction

  function automatic bit bank_valid(input int b);
    for (int j = 0; j < 256; j++) begin
      if (m_bank[b][j] > 16'h8000) return 0;
      if (j > 0 && m_bank[b][j] < m_bank[b][j-1]) return 0;
    end
    return 1;
  endfunction

  function automatic bit bank_in_flight(input int b, input bit starting, input bit start_bank);
    if (starting && start_bank == b[0]) return 1;
    return m_started[b] && (m_cycle - m_last_start[b] <= LastUse);
  endfunction

  // register kinds
  localparam int KNone = 0;
  localparam int KId = 1;
  localparam int KControl = 2;
  localparam int KStatus = 3;
  localparam int KApplyEvent = 4;
  localparam int KStaged = 5;
  localparam int KStatEvent = 6;
  localparam int KRegion = 7;
  localparam int KStatTotal = 8;
  localparam int KStatMedian = 9;
  localparam int KCounter = 10;
  localparam int KCdf = 11;

  function automatic void decode(input bit [11:0] addr, output int kind, output int index,
                                 output int sub);
    int a;
    a = addr;
    kind = KNone;
    index = 0;
    sub = 0;
    if (a % 4 != 0) return;
    if (a == 'h000) kind = KId;
    else if (a == 'h004) kind = KControl;
    else if (a == 'h008) kind = KStatus;
    else if (a == 'h00C) kind = KApplyEvent;
    else if (a >= 'h010 && a <= 'h02C) begin
      kind  = KStaged;
      index = (a - 'h010) / 4;
    end else if (a == 'h030) kind = KStatEvent;
    else if (a >= 'h040 && a < 'h0C0) begin
      index = (a - 'h040) / 'h20;
      sub   = (a - 'h040) % 'h20;
      if (sub <= 'h10) kind = KRegion;
      else if (sub == 'h14) kind = KStatTotal;
      else if (sub == 'h18) kind = KStatMedian;
    end else if (a >= 'h100 && a <= 'h158) begin
      index = (a - 'h100) / 4;
      if (!(a inside {'h11C, 'h13C})) kind = KCounter;
    end else if (a >= 'h400 && a < 'hC00) begin
      kind  = KCdf;
      index = (a >= 'h800);
      sub   = (a % 'h400) / 4;
    end
  endfunction

  function automatic bit [31:0] staged_read(input int index);
    case (index)
      0: return 32'(m_staged.r0_sq);
      1: return 32'(m_staged.rmin_sq);
      2: return 32'(m_staged.region_last);
      3: return {4'd0, m_staged.eta_bound[1], 4'd0, m_staged.eta_bound[0]};
      4: return 32'(m_staged.eta_bound[2]);
      5: return 32'(m_staged.window);
      6: return 32'(m_staged.chi_scale);
      default: return 32'(m_staged.cdf_bank);
    endcase
  endfunction

  function automatic bit [31:0] region_read(input int r, input int sub);
    case (sub)
      'h00: return {13'd0, m_staged.region[r].width_shift, m_staged.region[r].offset};
      'h04: return 32'(m_staged.region[r].min_entries);
      'h08: return {m_staged.region[r].fallback_rms, m_staged.region[r].fallback_median};
      'h0C: return 32'(m_staged.region[r].rms_floor);
      default: return {m_staged.region[r].pt_cut, m_staged.region[r].weight_cut};
    endcase
  endfunction

  // one access against the state before the clock edge; updates go to the
  // flags for the edge
  function automatic void model_access(
      input bit write, input bit [11:0] addr, input bit [31:0] wdata, input bit [3:0] strb,
      input bit starting, input bit start_bank, output bit err, output bit [31:0] rdata,
      output bit do_apply, output bit do_clear, output bit do_snapshot);
    int kind;
    int index;
    int sub;
    bit read_only;
    decode(addr, kind, index, sub);
    err = 0;
    rdata = 0;
    do_apply = 0;
    do_clear = 0;
    do_snapshot = 0;
    read_only = kind inside {KId, KStatus, KApplyEvent, KStatEvent, KStatTotal, KStatMedian,
                             KCounter};
    if (kind == KNone) err = 1;
    else if (write) begin
      if (strb != 4'hF) err = 1;
      else if (read_only) err = 1;
      else if ((kind == KStaged || kind == KRegion) && m_pending) err = 1;
      else if (kind == KStaged && index == 5 && (wdata[6:0] == 0 || wdata[6:0] > 64)) err = 1;
      else if (kind == KControl && wdata[0] && (m_pending || !bank_valid(m_staged.cdf_bank)))
        err = 1;
      else if (kind == KCdf && (index == m_active.cdf_bank ||
                                (m_pending && index == m_staged.cdf_bank) ||
                                bank_in_flight(
              index, starting, start_bank
          )))
        err = 1;
    end else if (kind == KControl) err = 1;

    if (err || write) begin
      if (!err && kind == KControl) begin
        do_apply = wdata[0];
        do_clear = wdata[1];
        do_snapshot = wdata[2];
      end
      return;
    end

    case (kind)
      KId: rdata = 32'h4C50_0100;
      KStatus: begin
        rdata[0] = m_pending;
        rdata[1] = m_active.cdf_bank;
        rdata[2] = bank_valid(0);
        rdata[3] = bank_valid(1);
        rdata[4] = bank_in_flight(0, starting, start_bank);
        rdata[5] = bank_in_flight(1, starting, start_bank);
      end
      KApplyEvent: rdata = {15'd0, m_apply_seen, m_apply_seq};
      KStatEvent: rdata = {15'd0, m_stat_seen, m_stat_seq};
      KStaged: rdata = staged_read(index);
      KRegion: rdata = region_read(index, sub);
      KStatTotal:
      rdata = {14'd0, m_stat[index].floored, m_stat[index].fallback, 3'd0, m_stat[index].total};
      KStatMedian: rdata = {{14{m_stat[index].median[17]}}, m_stat[index].median};
      KCounter: rdata = m_snapshot[index];
      KCdf: rdata = {16'd0, m_bank[index][sub]};
      default: rdata = 0;
    endcase
  endfunction

  function automatic void model_write(input bit [11:0] addr, input bit [31:0] wdata);
    int kind;
    int index;
    int sub;
    decode(addr, kind, index, sub);
    if (kind == KStaged) begin
      case (index)
        0: m_staged.r0_sq = wdata[16:0];
        1: m_staged.rmin_sq = wdata[16:0];
        2: m_staged.region_last = wdata[1:0];
        3: begin
          m_staged.eta_bound[0] = wdata[11:0];
          m_staged.eta_bound[1] = wdata[27:16];
        end
        4: m_staged.eta_bound[2] = wdata[11:0];
        5: m_staged.window = wdata[6:0];
        6: m_staged.chi_scale = wdata[15:0];
        default: m_staged.cdf_bank = wdata[0];
      endcase
    end else if (kind == KRegion) begin
      case (sub)
        'h00: begin
          m_staged.region[index].offset = wdata[15:0];
          m_staged.region[index].width_shift = wdata[18:16];
        end
        'h04: m_staged.region[index].min_entries = wdata[12:0];
        'h08: begin
          m_staged.region[index].fallback_median = wdata[15:0];
          m_staged.region[index].fallback_rms = wdata[31:16];
        end
        'h0C: m_staged.region[index].rms_floor = wdata[15:0];
        default: begin
          m_staged.region[index].weight_cut = wdata[15:0];
          m_staged.region[index].pt_cut = wdata[31:16];
        end
      endcase
    end else if (kind == KCdf) begin
      m_bank[index][sub] = wdata[15:0];
    end
  endfunction

  // the counts presented in a cycle reach the counters at the following edge, an event's
  // record all together and a discarded beat's candidates in IN and DISCARD together
  function automatic void model_steps();
    retire_t r;
    r = retire_valid ? retire : '0;
    m_step = '0;
    m_step[0] = 32'(retire_valid);
    m_step[1] = 32'(r.event_out);
    m_step[2] = 32'(r.event_dropped);
    m_step[3] = 32'(r.event_overlong);
    m_step[4] = 32'(r.event_truncated);
    m_step[5] = 32'(ingest_count.bad_type);
    m_step[8] = 32'(r.charged_input.total) + 32'(ingest_count.charged_discard);
    m_step[9] = 32'(ingest_count.charged_discard);
    m_step[10] = 32'(r.charged_input.truncated);
    m_step[11] = 32'(r.charged_input.bad_phi);
    m_step[12] = 32'(r.charged_pileup);
    m_step[13] = 32'(r.charged_dropped);
    m_step[14] = 32'(r.charged_sent);
    m_step[16] = 32'(r.neutral_input.total) + 32'(ingest_count.neutral_discard);
    m_step[17] = 32'(ingest_count.neutral_discard);
    m_step[18] = 32'(r.neutral_input.truncated);
    m_step[19] = 32'(r.neutral_input.bad_phi);
    m_step[20] = 32'(r.neutral_cut);
    m_step[21] = 32'(r.neutral_dropped);
    m_step[22] = 32'(r.neutral_sent);
  endfunction

  // counters wrap modulo 2^32
  function automatic void model_count();
    for (int slot = 0; slot < 23; slot++) m_count[slot] = m_count[slot] + m_step[slot];
  endfunction

  // the model steps with the core clock; a performed access is seen at the
  // core half's register strobe, and its payload must be one the master issued
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      model_reset();
    end else begin
      bit err;
      bit [31:0] rdata;
      bit do_apply;
      bit do_clear;
      bit do_snapshot;
      bit write_ok;
      bit starting;
      bit start_bank;
      bit [11:0] addr;
      bit [31:0] wdata;
      bit [3:0] strb;
      bit write;

      starting   = event_start;
      start_bank = m_pending ? m_staged.cdf_bank : m_active.cdf_bank;
      check(cfg_next == (m_pending ? m_staged : m_active), "cfg_next differs from the model");
      check(cdf_table == m_bank, "cdf_table differs from the model");

      do_apply = 0;
      do_clear = 0;
      do_snapshot = 0;
      write_ok = 0;
      if (dut.reg_valid) begin
        write = dut.reg_req.write;
        addr  = dut.reg_req.addr;
        wdata = dut.reg_req.wdata;
        strb  = dut.reg_req.strb;
        model_access(write, addr, wdata, strb, starting, start_bank, err, rdata, do_apply, do_clear,
                     do_snapshot);
        write_ok = write && !err;
        if (abandoned.active && abandoned.performed == 0 && abandoned.write == write &&
            abandoned.addr == addr && (!write || (abandoned.wdata == wdata &&
            abandoned.strb == strb))) begin
          abandoned.performed++;
        end else if (cur.active && cur.write == write && cur.addr == addr &&
                     (!write || (cur.wdata == wdata && cur.strb == strb))) begin
          cur.performed++;
          check(cur.performed == 1, $sformatf("access to 0x%03h performed twice", addr));
          check(!cur.core_reset, $sformatf(
                "access to 0x%03h performed after a core reset met it", addr));
          cur.exp_err   = err;
          cur.exp_rdata = rdata;
        end else begin
          check(0, $sformatf("access to 0x%03h performed without a request", addr));
        end
      end

      // updates of the edge, counters first: the snapshot holds the counts from before
      // the edge, and a clear restarts from the step due at it
      if (do_snapshot) begin
        m_snapshot_seq++;
        m_snapshot = m_count;
        m_snapshot[6] = 32'(m_snapshot_seq);
      end
      if (do_clear) m_count = m_step;
      else model_count();
      model_steps();
      if (starting && m_pending) begin
        m_active = m_staged;
        m_pending = 0;
        m_apply_seq = event_seq;
        m_apply_seen = 1;
      end else if (do_apply) begin
        m_pending = 1;
      end
      if (write_ok) model_write(addr, wdata);
      if (stats_valid) begin
        m_stat_seq = stats_seq;
        m_stat_seen = 1;
        m_stat = stats;
      end
      if (starting) begin
        m_last_start[start_bank] = m_cycle;
        m_started[start_bank] = 1;
      end
    end
    m_cycle++;
  end

  // an access is met by a core reset that falls from its setup up to the pclk edge that
  // samples its pready; a fall in the time step of that edge comes after the sample
  always @(negedge rst_n_async) begin
    if (cur.active && !cur.core_reset) begin
      cur.core_reset = 1;
      cur.core_reset_time = $time;
    end
    if (abandoned.active) abandoned.core_reset = 1;
  end

  always @(posedge rst_n_async) core_release_time = $time;
  always @(posedge presetn_async) apb_release_time = $time;

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_control: watchdog expired");
  end

  // APB master

  // the bridge must take an access again within 16 pclk plus 16 clk cycles of
  // a reset release
  function automatic bit must_perform();
    longint bound;
    bound = 16 * 2 * longint'(pclk_half) + 16 * 2 * ClkHalf + 2 * pclk_half;
    return rst_n_async && presetn_async && ($time - core_release_time > bound) &&
        ($time - apb_release_time > bound);
  endfunction

  bit last_err;
  bit [31:0] last_rdata;
  int last_performed;
  bit [22:0][31:0] preload;

  // a transfer that an APB reset cuts off is left to the model as abandoned
  task automatic apb(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                     input bit [3:0] strb, output bit err, output bit [31:0] rdata);
    int unsigned wait_cycles;
    bit required;
    err   = 0;
    rdata = 0;
    // start from a falling pclk edge, because a call that follows a clk edge can
    // otherwise set psel in the same step as a rising pclk edge
    @(negedge pclk);
    if (!presetn_async) begin
      @(posedge pclk);
      return;
    end
    required = must_perform();
    cur = '{
        active: 1,
        write: write,
        addr: addr,
        wdata: wdata,
        strb: strb,
        performed: 0,
        exp_err: 0,
        exp_rdata: 0,
        core_reset: !rst_n_async,
        core_reset_time: $time,
        start_time: $time
    };
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = strb;
    @(posedge pclk);
    if (!presetn_async) begin
      abandon();
      return;
    end
    #1;
    penable = 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge pclk);
      if (!presetn_async || !cur.active) begin
        abandon();
        return;
      end
      wait_cycles++;
      if (wait_cycles > XferTimeout) begin
        $fatal(1, "tb_control: access to 0x%03h never completed", addr);
      end
    end while (!pready);
    err   = pslverr;
    rdata = prdata;
    settle(required);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic abandon();
    psel = 1'b0;
    penable = 1'b0;
    if (cur.active) begin
      abandoned  = cur;
      cur.active = 0;
    end
  endtask

  // score the answer against the model
  task automatic settle(input bit required);
    bit err;
    bit [31:0] rdata;
    string kind;
    string what;
    longint late;
    kind  = cur.write ? "write" : "read";
    err   = pslverr;
    rdata = prdata;
    late  = $time - cur.core_reset_time;
    check(!(pslverr && !pready), "PSLVERR without PREADY");
    if (cur.core_reset) begin
      // refused and not performed, whatever the model made of it before the reset
      what = $sformatf("%s 0x%03h answered OKAY %0t after a core reset", kind, cur.addr, late);
      check(err, what);
      check(rdata == 0, "access met by a core reset returned data");
      if (!err) abandoned.active = 0;
    end else if (!err) begin
      check(cur.performed == 1, $sformatf("access to 0x%03h answered OKAY unperformed", cur.addr));
      check(!cur.exp_err, $sformatf("access to 0x%03h answered OKAY, model refuses", cur.addr));
      if (!cur.write) begin
        check(rdata == cur.exp_rdata, $sformatf(
              "read 0x%03h gave 0x%08h, model 0x%08h", cur.addr, rdata, cur.exp_rdata));
      end
      abandoned.active = 0;
    end else begin
      check(rdata == 0, "refused access returned data");
      if (cur.performed == 1) begin
        check(cur.exp_err, $sformatf("access to 0x%03h refused, model accepts", cur.addr));
      end
      if (cur.performed == 0) begin
        check(!required, $sformatf("access to 0x%03h not taken after the bridge settled", cur.addr
              ));
      end
    end
    last_err = err;
    last_rdata = rdata;
    last_performed = cur.performed;
    cur.active = 0;
  endtask

  task automatic wr(input bit [11:0] addr, input bit [31:0] wdata);
    bit err;
    bit [31:0] rdata;
    apb(1, addr, wdata, 4'hF, err, rdata);
  endtask

  task automatic rd(input bit [11:0] addr, output bit [31:0] rdata);
    bit err;
    apb(0, addr, 0, 4'h0, err, rdata);
  endtask

  task automatic expect_wr(input bit [11:0] addr, input bit [31:0] wdata, input bit refuse,
                           input string what);
    wr(addr, wdata);
    check(last_err == refuse, $sformatf(
          "%s: write 0x%03h refusal %0d, expected %0d", what, addr, last_err, refuse));
  endtask

  task automatic expect_rd(input bit [11:0] addr, input bit [31:0] value, input string what);
    bit [31:0] rdata;
    rd(addr, rdata);
    check(!last_err && rdata == value, $sformatf(
          "%s: read 0x%03h gave 0x%08h, expected 0x%08h", what, addr, rdata, value));
  endtask

  task automatic idle_pclk(input int n);
    repeat (n) @(posedge pclk);
  endtask

  task automatic idle_clk(input int n);
    repeat (n) @(posedge clk);
  endtask

  // core side drivers

  bit traffic = 0;
  int unsigned event_gap = 86;
  bit [15:0] next_seq = 0;

  bit event_request = 0;
  bit event_align = 0;
  bit count_request = 0;
  ingest_count_t count_ingest_value;

  // directed first beat in the next core cycle
  task automatic pulse_event();
    event_request = 1;
    while (event_request) @(posedge clk);
  endtask

  // the candidates of one class in an event: stored ones passed or kept, the rest
  // pile-up or cut, and the open beats' truncated and illegal-phi ones
  function automatic void random_class(output input_count_t input_counts, output int unsigned rest,
                                       output int unsigned passed);
    int unsigned stored;
    if ($urandom_range(0, 15) == 0) begin
      stored = 64;
      input_counts.truncated = 8'($urandom_range(0, 108));
      input_counts.bad_phi = 8'(108 - input_counts.truncated);
    end else begin
      stored = $urandom_range(0, 64);
      input_counts.truncated = (stored == 64) ? 8'($urandom_range(0, 20)) : 8'd0;
      input_counts.bad_phi = 8'($urandom_range(0, 3) == 0 ? $urandom_range(0, 20) : 0);
    end
    input_counts.total = 8'(stored + input_counts.truncated + input_counts.bad_phi);
    passed = $urandom_range(0, stored);
    rest = stored - passed;
  endfunction

  function automatic retire_t random_record();
    retire_t r;
    int unsigned rest;
    int unsigned passed;
    r = '0;
    r.event_dropped = $urandom_range(0, 3) == 0;
    r.event_out = !r.event_dropped;
    r.event_overlong = $urandom_range(0, 7) == 0;
    random_class(r.charged_input, rest, passed);
    r.charged_pileup = 7'(rest);
    if (r.event_dropped) r.charged_dropped = 7'(passed);
    else r.charged_sent = 7'(passed);
    random_class(r.neutral_input, rest, passed);
    r.neutral_cut = 7'(rest);
    if (r.event_dropped) r.neutral_dropped = 7'(passed);
    else r.neutral_sent = 7'(passed);
    r.event_truncated = (r.charged_input.truncated != 0) || (r.neutral_input.truncated != 0);
    return r;
  endfunction

  // random first beats, statistics and counter steps
  initial begin
    int unsigned since_event;
    logic [95:0] noise;
    since_event = 0;
    forever begin
      @(posedge clk);
      event_start  <= 1'b0;
      stats_valid  <= 1'b0;
      ingest_count <= '0;
      retire_valid <= 1'b0;
      since_event++;
      if (event_request || (event_align && dut.u_bridge.u_apb_core.take) || (traffic && rst_n && since_event >= event_gap &&
                            $urandom_range(
              0, 3
          ) == 0)) begin
        event_start <= 1'b1;
        event_seq   <= next_seq;
        next_seq++;
        since_event   = 0;
        event_request = 0;
        event_align   = 0;
      end
      if (count_request) begin
        ingest_count <= count_ingest_value;
        count_request = 0;
      end
      if (traffic && rst_n) begin
        if ($urandom_range(0, 40) == 0) begin
          stats_valid <= 1'b1;
          stats_seq   <= 16'($urandom());
          for (int r = 0; r < 4; r++) begin
            noise = {$urandom(), $urandom(), $urandom()};
            stats[r] <= noise[$bits(region_stats_t)-1:0];
          end
        end
        // two candidates a beat at most, in a discarded beat or of an illegal type
        if ($urandom_range(0, 2) == 0) begin
          ingest_count_t beat;
          beat = '0;
          for (int w = 0; w < 2; w++) begin
            case ($urandom_range(
                0, 3
            ))
              0: beat.charged_discard++;
              1: beat.neutral_discard++;
              2: beat.bad_type++;
              default: ;
            endcase
          end
          ingest_count <= beat;
        end
        if ($urandom_range(0, 7) == 0) begin
          retire_valid <= 1'b1;
          retire <= random_record();
        end
      end
    end
  end

  `include "tb_control_tests.svh"

endmodule
