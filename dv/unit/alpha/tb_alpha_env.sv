module tb_alpha_env
  import lpw_pkg::*;
  import tb_alpha_model_pkg::*;
  import tb_unit_pkg::*;
#(
    parameter int unsigned LANES = 64,
    parameter int EVENTS = 90
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int Groups = LANES / AlphaGroupSize;
  localparam int PhaseCycles = LANES / RefsPerCycle;
  localparam int Directed = 8;
  localparam int FirstStart = 20;
  localparam real Pi = 3.14159265358979323846;

  // dut ports
  logic ctx_valid;
  ctx_t ctx;
  logic target_load;
  logic target_phase;
  target_t [LANES-1:0] targets;
  logic ref_valid;
  logic ref_phase;
  ref_t [RefsPerCycle-1:0] refs;

  logic term_ctx_valid;
  ctx_t term_ctx;
  ctx_t term_ctx_seen;
  ctx_t term_ctx_noise;
  logic term_valid;
  logic term_phase;
  logic term_first;
  logic term_last;
  logic [LANES-1:0][RefsPerCycle-1:0][ExpWidth-1:0] next_exps;
  term_t [LANES-1:0][RefsPerCycle-1:0] terms;

  logic alpha_ctx_valid;
  ctx_t alpha_ctx;
  logic alpha_valid;
  logic alpha_phase;
  logic [AlphaGroupWidth-1:0] alpha_group;
  logic signed [AlphaGroupSize-1:0][AlphaWidth-1:0] alphas;

  // events
  int start_cycle[EVENTS];
  ctx_t event_ctx[EVENTS];
  bit occupied[EVENTS][2][LANES];
  bit primary[EVENTS][LANES];
  int eta[EVENTS][2][LANES];
  int phi[EVENTS][2][LANES];
  int pt[EVENTS][LANES];
  int expected[EVENTS][2][LANES];
  real float_sum[EVENTS][2][LANES];

  int cycle;
  real worst_error;
  real lowest_sum;
  real highest_sum;
  int compared;
  int accuracy_points;
  longint octaves;

  lpw_pair_array #(
      .LANES(LANES)
  ) u_pair_array (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .target_load(target_load),
      .target_phase(target_phase),
      .targets(targets),
      .ref_valid(ref_valid),
      .ref_phase(ref_phase),
      .refs(refs),
      .term_ctx_valid(term_ctx_valid),
      .term_ctx(term_ctx),
      .term_valid(term_valid),
      .term_phase(term_phase),
      .term_first(term_first),
      .term_last(term_last),
      .next_exps(next_exps),
      .terms(terms)
  );

  lpw_accum_log #(
      .LANES(LANES)
  ) u_accum_log (
      .clk(clk),
      .rst_n(rst_n),
      .term_ctx_valid(term_ctx_valid),
      .term_ctx(term_ctx_seen),
      .term_valid(term_valid),
      .term_phase(term_phase),
      .term_first(term_first),
      .term_last(term_last),
      .terms(terms),
      .next_exps(next_exps),
      .alpha_ctx_valid(alpha_ctx_valid),
      .alpha_ctx(alpha_ctx),
      .alpha_valid(alpha_valid),
      .alpha_phase(alpha_phase),
      .alpha_group(alpha_group),
      .alphas(alphas)
  );

  // stimulus helpers
  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int wrap_angle(input int value);
    int folded = (value + 720) % 1440;
    if (folded < 0) folded += 1440;
    return folded - 720;
  endfunction

  function automatic int clamp_eta(input int value);
    if (value < -2048) return -2048;
    if (value > 2047) return 2047;
    return value;
  endfunction

  function automatic int log_uniform_pt(input int low_bits, input int high_bits);
    real exponent = low_bits + (high_bits - low_bits) * real'($urandom_range(100000)) / 100000.0;
    int  value = int'($floor(2.0 ** exponent));
    if (value < 1) value = 1;
    if (value > 65535) value = 65535;
    return value;
  endfunction

  function automatic int radius_sq(input real radius);
    real lsb = radius * 720.0 / Pi;
    return int'($floor(lsb * lsb + 0.5));
  endfunction

  function automatic ctx_t random_ctx();
    logic [$bits(ctx_t)-1:0] bits;
    for (int position = 0; position < $bits(ctx_t); position++) begin
      bits[position] = 1'($urandom);
    end
    return ctx_t'(bits);
  endfunction

  // the context is defined only with its strobe, so show noise around it
  always @(posedge clk) term_ctx_noise <= random_ctx();
  assign term_ctx_seen = term_ctx_valid ? term_ctx : term_ctx_noise;

  task automatic set_window(input int index, input int r0_sq, input int rmin_sq);
    event_ctx[index].cfg.r0_sq   = Dr2Width'(r0_sq);
    event_ctx[index].cfg.rmin_sq = Dr2Width'(rmin_sq);
  endtask

  task automatic clear_event(input int index);
    event_ctx[index] = random_ctx();
    for (int phase = 0; phase < 2; phase++) begin
      for (int slot = 0; slot < LANES; slot++) begin
        occupied[index][phase][slot] = 0;
        eta[index][phase][slot] = pick(-2048, 2047);
        phi[index][phase][slot] = pick(-1024, 1023);
        if (phase == 0) begin
          primary[index][slot] = 1'($urandom);
          pt[index][slot] = pick(0, 65535);
        end
      end
    end
  endtask

  task automatic place(input int index, input int phase, input int slot, input int eta_value,
                       input int phi_value, input int pt_value, input bit pv);
    occupied[index][phase][slot] = 1;
    eta[index][phase][slot] = clamp_eta(eta_value);
    phi[index][phase][slot] = wrap_angle(phi_value);
    if (phase == 0) begin
      pt[index][slot] = pt_value;
      primary[index][slot] = pv;
    end
  endtask

  task automatic random_event(input int index, input bit sweep);
    int centre_eta = pick(-1900, 1900);
    int centre_phi = pick(-720, 719);
    int spread = pick(2, 400);
    int pv_percent = pick(0, 4) == 0 ? pick(0, 100) : 100;
    int low_bits = pick(0, 12);
    int high_bits = pick(low_bits + 1, 16);
    int counts[2];
    bit scattered = pick(0, 9) == 0;
    clear_event(index);
    if (sweep) begin
      set_window(index, radius_sq(0.1 + 0.7 * real'($urandom_range(1000)) / 1000.0), 5);
    end else begin
      int r0_sq = radius_sq(0.1 + 0.7 * real'($urandom_range(1000)) / 1000.0);
      set_window(index, r0_sq, pick(0, 1) == 1 ? 5 : pick(0, r0_sq / 2));
    end
    for (int phase = 0; phase < 2; phase++) begin
      counts[phase] = pick(0, 5) == 0 ? LANES : pick(0, LANES);
      for (int slot = 0; slot < LANES; slot++) begin
        if (scattered ? pick(0, LANES) < counts[phase] : slot < counts[phase]) begin
          place(index, phase, slot, centre_eta + pick(-spread, spread), centre_phi + pick(
                -spread, spread), log_uniform_pt(low_bits, high_bits), pick(0, 99) < pv_percent);
        end
      end
    end
  endtask

  // one primary reference and targets at log-uniform distances within the cone
  task automatic single_reference_event(input int index);
    int r0_sq = radius_sq(0.1 + 0.7 * real'($urandom_range(1000)) / 1000.0);
    int centre_eta = pick(-1700, 1700);
    int centre_phi = pick(-720, 719);
    clear_event(index);
    set_window(index, r0_sq, 5);
    place(index, 0, 0, centre_eta, centre_phi, log_uniform_pt(0, 16), 1);
    for (int phase = 0; phase < 2; phase++) begin
      for (int slot = phase; slot < LANES; slot++) begin
        real distance = $sqrt(
            2.0 ** ($ln(
                6.0
            ) / $ln(
                2.0
            ) + ($ln(
                real'(r0_sq)
            ) - $ln(
                6.0
            )) / $ln(
                2.0
            ) * real'($urandom_range(
                1000
            )) / 1000.0)
        );
        real angle = 2.0 * Pi * real'($urandom_range(1000)) / 1000.0;
        place(index, phase, slot, centre_eta + int'($floor(distance * $cos(angle) + 0.5)),
              centre_phi + int'($floor(distance * $sin(angle) + 0.5)), log_uniform_pt(0, 16), 0);
      end
    end
  endtask

  task automatic directed_event(input int index, input int kind);
    clear_event(index);
    case (kind)
      // pairs straddling phi = +-pi
      0: begin
        set_window(index, 4727, 5);
        for (int phase = 0; phase < 2; phase++) begin
          for (int slot = 0; slot < LANES; slot++) begin
            place(index, phase, slot, pick(-20, 20), slot % 2 == 1 ? pick(700, 719) : pick(
                  -720, -700), log_uniform_pt(0, 16), 1);
          end
        end
      end
      // pairs exactly at r0 and rmin, and coincident candidates
      1: begin
        int offsets[12][2] = '{
            '{0, 0},
            '{1, 2},
            '{2, 1},
            '{1, 1},
            '{2, 2},
            '{3, 4},
            '{4, 3},
            '{0, 5},
            '{4, 2},
            '{0, 4},
            '{-3, -4},
            '{-2, -2}
        };
        set_window(index, 25, 5);
        for (int slot = 0; slot < LANES; slot++) begin
          place(index, 0, slot, 100 + offsets[slot%12][0], 719 + offsets[slot%12][1],
                log_uniform_pt(0, 16), 1);
          place(index, 1, slot, 100 + pick(-1, 1), 719 + pick(-1, 1), 1, 0);
        end
      end
      // no primary-vertex charged candidate
      2: begin
        set_window(index, 4727, 5);
        for (int slot = 0; slot < LANES; slot++) begin
          place(index, 0, slot, pick(-30, 30), pick(-30, 30), log_uniform_pt(0, 16), 0);
          place(index, 1, slot, pick(-30, 30), pick(-30, 30), 1, 0);
        end
      end
      // both eta edges
      3: begin
        int edges[8] = '{-2048, -2047, -1900, -1793, 2047, 2046, 1900, 1792};
        set_window(index, 131071, 0);
        for (int phase = 0; phase < 2; phase++) begin
          for (int slot = 0; slot < LANES; slot++) begin
            place(index, phase, slot, edges[(slot+phase)%8], pick(-200, 200), log_uniform_pt(0, 16),
                  1);
          end
        end
      end
      // largest and smallest terms
      4: begin
        set_window(index, 131071, 4);
        place(index, 0, 0, 0, 0, 65535, 1);
        place(index, 1, 0, 1, 2, 1, 0);
        place(index, 0, 1, -1000, -300, 1, 1);
        place(index, 1, 1, -745, -45, 1, 0);
        place(index, 0, 2, 1000, 600, 1, 1);
        place(index, 0, 3, 1255, 855, 1, 1);
      end
      // full lanes, every term at its largest
      5: begin
        set_window(index, 131071, 0);
        for (int slot = 0; slot < LANES; slot++) begin
          place(index, 0, slot, 500 + slot % 2, 300, 65535, 1);
          place(index, 1, slot, 500 + pick(-1, 2), 300 + pick(-1, 1), 1, 0);
        end
      end
      // empty event
      6: begin
        set_window(index, 4727, 5);
      end
      // full lanes, dense cone at the largest radius
      default: begin
        set_window(index, radius_sq(0.8), 5);
        for (int phase = 0; phase < 2; phase++) begin
          for (int slot = 0; slot < LANES; slot++) begin
            place(index, phase, slot, pick(-150, 150), pick(-150, 150), log_uniform_pt(0, 16), 1);
          end
        end
      end
    endcase
  endtask

  // expected alphas from the arithmetic specification
  task automatic predict(input int index);
    longint r0_sq = longint'(event_ctx[index].cfg.r0_sq);
    longint rmin_sq = longint'(event_ctx[index].cfg.rmin_sq);
    for (int phase = 0; phase < 2; phase++) begin
      for (int slot = 0; slot < LANES; slot++) begin
        model_float_t partial[4];
        model_float_t total;
        real sum = 0.0;
        foreach (partial[p]) partial[p] = '{exponent: 0, mantissa: 0};
        for (int reference = 0; reference < LANES; reference++) begin
          longint dr2;
          int which = 2 * (reference % 2) + (reference / 2) % 2;
          if (!occupied[index][0][reference] || !primary[index][reference]) continue;
          dr2 = kept_dr2(
              eta[index][phase][slot],
              phi[index][phase][slot],
              eta[index][0][reference],
              phi[index][0][reference],
              r0_sq,
              rmin_sq
          );
          if (dr2 < 0) continue;
          partial[which] = add(partial[which], pair_term(dr2, pt[index][reference]));
          sum += real'(pt[index][reference]) * real'(pt[index][reference]) / real'(dr2);
        end
        total = add(add(partial[0], partial[1]), add(partial[2], partial[3]));
        expected[index][phase][slot] = log_alpha(total);
        float_sum[index][phase][slot] = sum;
      end
    end
  endtask

  initial begin
    automatic int next_start = FirstStart;
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed * 1009 + LANES));
    for (int index = 0; index < EVENTS; index++) begin
      if (index < Directed) directed_event(index, index);
      else if (index % 3 == 0) single_reference_event(index);
      else random_event(index, index % 3 == 1);
      predict(index);
      start_cycle[index] = next_start;
      next_start += SlotCycles + (pick(0, 2) == 0 ? pick(1, 60) : 0);
    end
  end

  // drive the ingest side
  function automatic ref_t reference_of(input int index, input int slot);
    ref_t result;
    model_float_t square = pt_squared(pt[index][slot] == 0 ? 1 : pt[index][slot]);
    result.valid = occupied[index][0][slot] && primary[index][slot];
    result.eta = EtaWidth'(eta[index][0][slot]);
    result.phi = PhiWidth'(phi[index][0][slot]);
    result.pt_sq.exp = ExpWidth'(square.exponent);
    result.pt_sq.man = TermManWidth'(square.mantissa);
    return result;
  endfunction

  task automatic drive_idle();
    ctx_valid <= 1'b0;
    ctx <= random_ctx();
    target_load <= 1'b0;
    target_phase <= 1'($urandom);
    ref_valid <= 1'b0;
    ref_phase <= 1'($urandom);
    for (int slot = 0; slot < LANES; slot++) begin
      targets[slot] <= target_t'($urandom);
    end
    for (int stream = 0; stream < RefsPerCycle; stream++) begin
      refs[stream] <= ref_t'({$urandom, $urandom});
    end
  endtask

  always @(negedge clk) begin
    drive_idle();
    if (rst_n) begin
      for (int index = 0; index < EVENTS; index++) begin
        automatic int offset = cycle - start_cycle[index];
        for (int phase = 0; phase < 2; phase++) begin
          automatic int load = phase == 1 ? TimeNeutralLoad : TimeSwap;
          if (offset == load) begin
            if (phase == 0) begin
              ctx_valid <= 1'b1;
              ctx <= event_ctx[index];
            end
            target_load  <= 1'b1;
            target_phase <= 1'(phase);
            for (int slot = 0; slot < LANES; slot++) begin
              target_t target;
              target.valid = occupied[index][phase][slot];
              target.eta   = EtaWidth'(eta[index][phase][slot]);
              target.phi   = PhiWidth'(phi[index][phase][slot]);
              targets[slot] <= target;
            end
          end
          if (offset >= load && offset < load + PhaseCycles) begin
            ref_valid <= 1'b1;
            ref_phase <= 1'(phase);
            for (int stream = 0; stream < RefsPerCycle; stream++) begin
              refs[stream] <= reference_of(index, 2 * (offset - load) + stream);
            end
          end
        end
      end
    end
  end

  // check the alpha side
  task automatic note_failure(input string text);
    fail($sformatf("LANES=%0d cycle %0d: %s", LANES, cycle, text));
  endtask

  task automatic check_alpha(input int index, input int phase, input int slot, input int actual);
    real sum = float_sum[index][phase][slot];
    if (actual != expected[index][phase][slot]) begin
      note_failure($sformatf(
                   "event %0d phase %0d slot %0d alpha %0d expected %0d",
                   index,
                   phase,
                   slot,
                   actual,
                   expected[index][phase][slot]
                   ));
      return;
    end
    passed++;
    compared++;
    if (sum > 0.0) begin
      real reference_alpha = float_alpha(sum);
      real error = real'(actual) / 512.0 - reference_alpha;
      if (error < 0.0) error = -error;
      if (reference_alpha >= -8.0 && reference_alpha <= 40.0) begin
        accuracy_points++;
        octaves |= 64'd1 << int'($floor(reference_alpha + 8.0));
        if (error > worst_error) worst_error = error;
        if (reference_alpha < lowest_sum) lowest_sum = reference_alpha;
        if (reference_alpha > highest_sum) highest_sum = reference_alpha;
      end
    end else if (actual != -32768) begin
      note_failure($sformatf(
                   "event %0d phase %0d slot %0d empty cone gave %0d", index, phase, slot, actual));
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      automatic bit ctx_due = 0;
      automatic bit alpha_due = 0;
      for (int index = 0; index < EVENTS; index++) begin
        automatic int offset = cycle - start_cycle[index];
        if (offset == TimeAlphaCharged) begin
          ctx_due = 1;
          if (alpha_ctx_valid && alpha_ctx == event_ctx[index]) passed++;
          else note_failure($sformatf("event %0d token missing or wrong", index));
        end
        for (int phase = 0; phase < 2; phase++) begin
          automatic int first = phase == 1 ? TimeAlphaNeutral : TimeAlphaCharged;
          if (offset >= first && offset < first + Groups) begin
            alpha_due = 1;
            if (!alpha_valid || alpha_phase != 1'(phase) ||
                alpha_group != AlphaGroupWidth'(offset - first)) begin
              note_failure(
                  $sformatf(
                  "event %0d phase %0d group %0d not presented", index, phase, offset - first));
            end else begin
              passed++;
              for (int position = 0; position < AlphaGroupSize; position++) begin
                automatic int slot = (offset - first) * AlphaGroupSize + position;
                if (occupied[index][phase][slot]) begin
                  check_alpha(index, phase, slot, int'($signed(alphas[position])));
                end
              end
            end
          end
        end
      end
      if (!ctx_due && alpha_ctx_valid) note_failure("token without an event");
      if (!alpha_due && alpha_valid) note_failure("alphas without an event");
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  initial begin
    done = 0;
    compared = 0;
    accuracy_points = 0;
    octaves = 0;
    worst_error = 0.0;
    lowest_sum = 1.0e9;
    highest_sum = -1.0e9;
    wait (cycle > 0);
    wait (cycle > start_cycle[EVENTS-1] + TimeAlphaNeutral + Groups + 20);
    done = 1;
  end

endmodule
