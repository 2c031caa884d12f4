package tb_alpha_model_pkg;

  // plain float with an explicit exponent and mantissa, exponent 0 is zero
  typedef struct {
    int exponent;
    longint mantissa;
  } model_float_t;

  localparam int Bias = 128;
  localparam longint AccOne = 64'd1 << 24;

  function automatic int floor_log2(input longint value);
    int result = -1;
    while (value > 0) begin
      value = value >> 1;
      result++;
    end
    return result;
  endfunction

  function automatic longint recip7_entry(input int index);
    longint numerator = 64'd1 << 25;
    longint denominator = 257 + 2 * index;
    return (2 * numerator + denominator) / (2 * denominator) - 65536;
  endfunction

  function automatic longint log9_entry(input int index);
    real value = 65536.0 * $ln(1.0 + (2.0 * index + 1.0) / 1024.0) / $ln(2.0);
    return longint'($floor(value + 0.5));
  endfunction

  function automatic model_float_t pt_squared(input int pt);
    model_float_t result;
    longint square = longint'(pt) * pt;
    int lead = floor_log2(square);
    result.exponent = Bias + lead;
    if (lead < 16) result.mantissa = (square << (16 - lead)) & 64'hFFFF;
    else result.mantissa = (square >> (lead - 16)) & 64'hFFFF;
    return result;
  endfunction

  function automatic int wrap_phi(input int delta);
    if (delta >= 720) return delta - 1440;
    if (delta < -720) return delta + 1440;
    return delta;
  endfunction

  // dr2 of a kept pair, or -1
  function automatic longint kept_dr2(input int target_eta, input int target_phi, input int ref_eta,
                                      input int ref_phi, input longint r0_sq,
                                      input longint rmin_sq);
    int eta_delta = target_eta - ref_eta;
    int phi_delta = wrap_phi(target_phi - ref_phi);
    longint dr2;
    if (eta_delta >= 256 || eta_delta <= -256) return -1;
    if (phi_delta >= 256 || phi_delta <= -256) return -1;
    dr2 = longint'(eta_delta) * eta_delta + longint'(phi_delta) * phi_delta;
    if (!(rmin_sq < dr2 && dr2 < r0_sq)) return -1;
    return dr2;
  endfunction

  // term of a kept pair, in accumulator form
  function automatic model_float_t pair_term(input longint dr2, input int pt);
    model_float_t pt_float = pt_squared(pt);
    model_float_t result;
    int lead = floor_log2(dr2);
    longint index = ((dr2 << 7) >> lead) & 64'h7F;
    longint product = (65536 + pt_float.mantissa) * (65536 + recip7_entry(int'(index)));
    if (product >= (64'd1 << 33)) begin
      result.mantissa = (product >> 17) & 64'hFFFF;
      result.exponent = pt_float.exponent - lead;
    end else begin
      result.mantissa = (product >> 16) & 64'hFFFF;
      result.exponent = pt_float.exponent - lead - 1;
    end
    result.mantissa = result.mantissa << 8;
    return result;
  endfunction

  function automatic model_float_t add(input model_float_t a, input model_float_t b);
    model_float_t larger;
    model_float_t smaller;
    model_float_t result;
    int distance;
    longint total;
    if (a.exponent == 0) return b;
    if (b.exponent == 0) return a;
    if (a.exponent >= b.exponent) begin
      larger  = a;
      smaller = b;
    end else begin
      larger  = b;
      smaller = a;
    end
    distance = larger.exponent - smaller.exponent;
    total = AccOne + larger.mantissa;
    if (distance < 25) total += (AccOne + smaller.mantissa) >> distance;
    if (total >= 2 * AccOne) begin
      result.exponent = larger.exponent + 1;
      result.mantissa = (total >> 1) & (AccOne - 1);
    end else begin
      result.exponent = larger.exponent;
      result.mantissa = total & (AccOne - 1);
    end
    return result;
  endfunction

  function automatic int log_alpha(input model_float_t sum);
    longint scaled;
    longint rounded;
    if (sum.exponent == 0) return -32768;
    scaled  = longint'(sum.exponent - Bias) * 65536 + log9_entry(int'(sum.mantissa >> 15)) + 765507;
    rounded = (scaled + 64) >>> 7;
    if (rounded > 32767) rounded = 32767;
    if (rounded < -32767) rounded = -32767;
    return int'(rounded);
  endfunction

  function automatic real float_alpha(input real sum);
    real pi = 3.14159265358979323846;
    return ($ln(sum) + $ln(0.0625 / ((pi / 720.0) * (pi / 720.0)))) / $ln(2.0);
  endfunction

endpackage
