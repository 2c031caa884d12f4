package tb_stats_ref_pkg;
  import lpw_pkg::*;

  typedef logic [159:0] wide_t;

  function automatic longint unsigned recip10_ref(input int unsigned index);
    longint unsigned numerator;
    longint unsigned denominator;
    numerator   = 64'd1 << 28;
    denominator = 64'd2049 + 2 * index;
    return (2 * numerator + denominator) / (2 * denominator) - 65536;
  endfunction

  function automatic int floor_log2(input wide_t value);
    floor_log2 = -1;
    for (int i = 0; i < $bits(wide_t); i++) begin
      if (value[i]) floor_log2 = i;
    end
  endfunction

  // reciprocal index of a positive integer
  function automatic void recip_index(input wide_t value, output int k, output int x);
    wide_t shifted;
    k = floor_log2(value);
    shifted = (value << 10) >> k;
    x = int'(shifted[9:0]);
  endfunction

  function automatic int alpha_bin(input int alpha, input region_cfg_t rc);
    int distance;
    int bin;
    distance = alpha - int'(rc.offset);
    bin = distance >>> int'(rc.width_shift);
    if (bin < 0) bin = 0;
    if (bin > Bins - 1) bin = Bins - 1;
    return bin;
  endfunction

  // median, rms and gain of one region from its histogram
  function automatic region_stats_t region_stats(input int hist[Bins], input region_cfg_t rc,
                                                 input int unsigned chi);
    region_stats_t result;
    int total;
    int s;
    int floor_rms;
    int rms;
    int b;
    int count;
    int left;
    int numerator;
    int k;
    int x;
    longint unsigned q;
    longint median;
    wide_t a0, a1, a2, mq, n, lhs, rhs, p, d, big_q;
    int e;
    int kq;
    bit measured;

    result = '0;
    total  = 0;
    for (int i = 0; i < Bins; i++) total += hist[i];
    s = int'(rc.width_shift);
    floor_rms = (rc.rms_floor == 0) ? 1 : int'(rc.rms_floor);
    result.total = HistCountWidth'(total);
    measured = 1'b0;
    a0 = '0;
    n = '0;

    if (total == 0 || total < int'(rc.min_entries)) begin
      result.fallback = 1'b1;
      median = longint'(rc.fallback_median);
      rms = (int'(rc.fallback_rms) > floor_rms) ? int'(rc.fallback_rms) : floor_rms;
    end else begin
      count = 0;
      b = 0;
      for (int i = 0; i < Bins; i++) begin
        count += hist[i];
        if (2 * count >= total) begin
          b = i;
          break;
        end
      end
      left = count - hist[b];
      numerator = total - 2 * left;
      recip_index(wide_t'(hist[b]), k, x);
      q = (longint'(numerator) * (65536 + recip10_ref(x))) >> (8 + k);
      if (q > 1024) q = 1024;
      median = longint'(rc.offset) + ((((longint'(b) << 10) + q) << s) + 512 >>> 10);

      a1 = '0;
      a2 = '0;
      for (int i = 0; i < b; i++) begin
        a0 += wide_t'(hist[i]);
        a1 += wide_t'(hist[i]) * wide_t'(2 * i + 1);
        a2 += wide_t'(hist[i]) * wide_t'(2 * i + 1) * wide_t'(2 * i + 1);
      end
      mq  = (wide_t'(b) << 11) + wide_t'(2 * q);
      n   = (a2 << 20) + a0 * mq * mq - ((a1 * mq) << 11);
      lhs = n << (2 * s);
      rhs = (wide_t'(floor_rms) * wide_t'(floor_rms) * a0) << 22;
      if (a0 == 0 || lhs < rhs) begin
        result.floored = 1'b1;
        rms = floor_rms;
      end else begin
        measured = 1'b1;
        rms = 0;
      end
    end
    result.median = MedianWidth'(median);

    if (chi == 0) begin
      result.gain_zero = 1'b1;
    end else begin
      if (measured) begin
        p = wide_t'(chi) * a0;
        d = n;
        e = 22 - 2 * s;
      end else begin
        p = wide_t'(chi);
        d = wide_t'(rms) * wide_t'(rms);
        e = 0;
      end
      recip_index(d, k, x);
      big_q = p * wide_t'(65536 + recip10_ref(x));
      kq = floor_log2(big_q);
      result.gain_sig = GainSigWidth'(big_q >> (kq - 16));
      result.gain_exp = GainExpWidth'(kq - 16 - 17 - k + e);
    end
    return result;
  endfunction

endpackage
