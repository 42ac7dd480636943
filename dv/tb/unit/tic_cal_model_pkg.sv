// Integer models of the acquisition pass, the tracker update and the offset and gain loops, written
// from the specification.
package tic_cal_model_pkg;
  import tic_pkg::*;

  typedef logic signed [159:0] wide_t;

  localparam int unsigned FRAC_SCALE = 256;

  // HELPERS
  function automatic wide_t floor_div(wide_t num, wide_t den);
    wide_t quotient = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) quotient -= 1;
    return quotient;
  endfunction

  function automatic int unsigned bitlen(wide_t value);
    int unsigned length = 0;
    for (int unsigned b = 0; b < 160; b++) begin
      if (value[b]) length = b + 1;
    end
    return length;
  endfunction

  function automatic wide_t isqrt(wide_t value);
    wide_t root = wide_t'($rtoi($sqrt(real'(value))));
    while (root * root > value) root -= 1;
    while ((root + 1) * (root + 1) <= value) root += 1;
    return root;
  endfunction

  function automatic wide_t clamp(wide_t value, wide_t low, wide_t high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int unsigned ways_of(mode_e mode);
    return mode == MODE_DUAL ? LANES / 2 : LANES;
  endfunction

  function automatic bit group_present(mode_e mode, logic [GROUPS-1:0] groups, int unsigned g);
    return groups[g] && (g == 0 || mode == MODE_DUAL);
  endfunction

  // Shared divider, floor(num / den) saturated to 2^26 - 1 when the quotient does not fit
  function automatic div_resp_t divide(div_req_t request);
    div_resp_t response = '0;
    wide_t num = wide_t'(request.num);
    wide_t den = wide_t'(request.den);
    response.valid = request.valid;
    response.tag   = request.tag;
    if (den == 0 || num >= (den << DIV_QUO_W)) begin
      response.saturated = 1'b1;
      response.quotient  = '1;
    end else begin
      response.quotient = DIV_QUO_W'(num / den);
    end
    return response;
  endfunction

  // ACQUISITION
  // The base of a channel is t, saturated to the event base field.
  function automatic solve_result_t model_solve(solve_req_t request, msd_state_t msd);
    solve_result_t result = '0;
    int unsigned ways = ways_of(request.mode);
    int unsigned reference = int'(request.est_ref) % ways;
    wide_t noise = wide_t'(request.sigma2) * 2 *
        (request.recursive ? (wide_t'(1) << 16) : (wide_t'(1) << request.block_log2));
    int unsigned clamps = 0;
    result.code = request.code;
    for (int unsigned l = 0; l < LANES; l++) result.base[l] = event_base_t'(request.skew[l]);
    for (int unsigned g = 0; g < GROUPS; g++) begin
      wide_t root[LANES];
      wide_t sum = 0;
      if (!group_present(request.mode, request.groups, g)) continue;
      for (int unsigned c = 0; c < ways; c++) begin
        wide_t excess = wide_t'(msd.msd[g*ways+c][0]) - noise;
        if (excess < 0) begin
          excess = 0;
          clamps++;
        end
        root[c] = isqrt(excess);
        sum += root[c];
      end
      if (sum == 0) continue;
      result.valid[g] = 1'b1;
      for (int unsigned m = 0; m < ways; m++) begin
        int unsigned lane = g * ways + m;
        int unsigned offset = (m + ways - reference) % ways;
        wide_t partial = 0;
        wide_t skew;
        wide_t total;
        wide_t step = wide_t'(request.step[lane]);
        wide_t code = wide_t'(request.code[lane]);
        wide_t moved;
        wide_t new_code;
        wide_t held;
        for (int unsigned i = 1; i <= offset; i++) partial += root[(reference+i)%ways];
        skew = floor_div(wide_t'(ways) * partial * (wide_t'(1) << 20) + sum / 2, sum) -
            wide_t'(offset) * (wide_t'(1) << 20);
        result.estimate[lane] = estimate_t'(skew);
        if (m == reference) continue;
        total = wide_t'(request.skew[lane]) + skew;
        moved = floor_div((total < 0 ? -total : total) + step / 2, step);
        if (total < 0) moved = -moved;
        new_code = clamp(code + moved, 0, 127);
        held = total - (new_code - code) * step;
        if (new_code != code + moved) begin
          result.rail[g]  = 1'b1;
          result.range[g] = 1'b1;
        end
        if (held > 31457 || held < -31457) result.range[g] = 1'b1;
        result.code[lane] = trim_code_t'(new_code);
        result.base[lane] =
            event_base_t'(clamp(total, -(2 ** (BASE_W - 1)), 2 ** (BASE_W - 1) - 1));
      end
    end
    result.clamps = (LANE_W + 1)'(clamps);
    return result;
  endfunction

  // TRACKER
  // What the tracker keeps from one read point to the next: y of the last run of each group,
  // whether the group ran, and whether that window waits to be taken.
  localparam int unsigned TRACK_LATE_SHIFT = 8;

  typedef struct {
    wide_t kept[LANES];
    bit    ran[GROUPS];
    bit    waits[GROUPS];
  } track_memory_t;

  // A change of the generation, which drops every window kept so far
  function automatic void model_track_drop(inout track_memory_t memory);
    memory.ran   = '{default: 1'b0};
    memory.waits = '{default: 1'b0};
  endfunction

  // y(m) of group g from the committed sums. Returns 0 when SP or SC_1 is zero.
  function automatic bit model_track_y(track_req_t request, acc_t [LANES-1:0][LAGS-1:0] msd,
                                       acc_t [LANES-1:0] power, int unsigned g,
                                       output wide_t y[LANES]);
    int unsigned ways = ways_of(request.mode);
    int unsigned base = g * ways;
    wide_t sum_c[LAGS];
    wide_t sum_p = 0;
    wide_t kappa_l[LAGS];
    wide_t deviation[LAGS][LANES];
    int unsigned shift;
    int unsigned shift1;
    for (int unsigned l = 0; l < LANES; l++) y[l] = 0;

    // Normalization
    for (int unsigned lag = 0; lag < LAGS; lag++) sum_c[lag] = 0;
    for (int unsigned c = 0; c < ways; c++) begin
      for (int unsigned lag = 0; lag < LAGS; lag++) sum_c[lag] += wide_t'(msd[base+c][lag]);
      sum_p += wide_t'(power[base+c]);
    end
    if (sum_p == 0 || sum_c[0] == 0) return 0;
    shift = bitlen(sum_p) > 32 ? bitlen(sum_p) - 32 : 0;
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      kappa_l[lag] = ((sum_c[lag] >> shift) << 17) / (sum_p >> shift);
      if (kappa_l[lag] > 2 ** 26 - 1) kappa_l[lag] = 2 ** 26 - 1;
      for (int unsigned c = 0; c < ways; c++) begin
        wide_t pair = wide_t'(power[base+c]) + wide_t'(power[base+(c+ways-lag-1)%ways]);
        deviation[lag][c] = wide_t'(msd[base+c][lag]) - ((kappa_l[lag] * pair) >>> 18);
      end
    end

    // Error and its normalization by the mean lag-1 MSD
    shift1 = bitlen(sum_c[0]) > 32 ? bitlen(sum_c[0]) - 32 : 0;
    for (int unsigned m = 0; m < ways; m++) begin
      wide_t acc = 0;
      wide_t error;
      wide_t magnitude;
      wide_t den = sum_c[0] >> shift1;
      for (int unsigned lag = 1; lag <= LAGS; lag++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          wide_t weight = wide_t'(request.weight[2*(lag-1)+j]);
          acc += weight * (deviation[lag-1][(m+ways-j)%ways] - deviation[lag-1][(m+lag+j)%ways]);
        end
      end
      error = acc >>> 12;
      magnitude = (error < 0 ? -error : error) >> shift1;
      if (magnitude * ways >= den * 32) magnitude = 2 ** 25 - 1;
      else magnitude = (magnitude * ways * (wide_t'(1) << 20)) / den;
      y[base+m] = error < 0 ? -magnitude : magnitude;
    end
    return 1;
  endfunction

  // Ring solve, filter and update of group g from y. ring returns r(m) and yring y'(m), for the
  // ring check.
  function automatic void model_track_update(track_req_t request, int unsigned g,
                                             wide_t y_in[LANES], inout track_result_t result,
                                             inout wide_t ring[LANES], inout wide_t yring[LANES]);
    int unsigned ways = ways_of(request.mode);
    int unsigned kappa = $clog2(ways);
    int unsigned base = g * ways;
    wide_t y[LANES];
    wide_t s1[LANES];
    wide_t s2[LANES];
    wide_t r[LANES];
    wide_t mean;
    wide_t total;
    wide_t leak;

    // Ring solve by two prefix sums, each less its mean
    total = 0;
    for (int unsigned m = 0; m < ways; m++) total += y_in[base+m];
    mean = total >>> kappa;
    for (int unsigned m = 0; m < ways; m++) begin
      y[m] = y_in[base+m] - mean;
      yring[base+m] = y[m];
    end
    total = 0;
    for (int unsigned m = 0; m < ways; m++) begin
      s1[m] = (m == 0 ? 0 : s1[m-1]) + y[m];
      total += s1[m];
    end
    mean = total >>> kappa;
    for (int unsigned m = 0; m < ways; m++) s1[m] -= mean;
    total = 0;
    for (int unsigned m = 0; m < ways; m++) begin
      s2[m] = (m == 0 ? 0 : s2[m-1]) + s1[m];
      total += s2[m];
    end
    mean = total >>> kappa;
    for (int unsigned m = 0; m < ways; m++) s2[m] -= mean;
    for (int unsigned m = 0; m < ways; m++) begin
      r[m] = -s2[(m+ways-1)%ways];
      ring[base+m] = r[m];
    end

    // Ring filter and update
    total = 0;
    for (int unsigned m = 0; m < ways; m++) begin
      total += wide_t'(request.skew[base+m]) * FRAC_SCALE + wide_t'(request.frac[base+m]);
    end
    leak = total >>> (kappa + 4);
    for (int unsigned m = 0; m < ways; m++) begin
      wide_t filtered = (wide_t'(request.filter[0]) * r[m] +
                         wide_t'(request.filter[1]) * (r[(m+ways-1)%ways] + r[(m+1)%ways]) +
                         wide_t'(request.filter[2]) * (r[(m+ways-2)%ways] + r[(m+2)%ways])) >>> 12;
      wide_t skew = wide_t'(request.skew[base+m]);
      wide_t position = skew * FRAC_SCALE + wide_t'(request.frac[base+m]);
      wide_t change = ((filtered <<< 8) >>> request.shift[g]) - leak;
      if ((skew == 31457 && change > 0) || (skew == -31457 && change < 0)) change = 0;
      position = clamp(position + change, -31457 * FRAC_SCALE, 31457 * FRAC_SCALE);
      result.skew[base+m] = skew_t'(position >>> 8);
      result.frac[base+m] = TRACK_FRAC'(position & 255);
    end
    result.valid[g] = 1'b1;
  endfunction

  // One read point of the tracker, which runs the groups of request.groups when run is set. A late
  // group (s of at least TRACK_LATE_SHIFT) keeps its own y and is updated from the y that its last
  // run kept, when that run was late too, found y, and the group also ran at the read point before
  // it. A change of the generation is modelled by model_track_drop.
  function automatic track_result_t model_track(
      inout track_memory_t memory, input bit run, input track_req_t request,
      input acc_t [LANES-1:0][LAGS-1:0] msd, input acc_t [LANES-1:0] power,
      output wide_t ring[LANES], output wide_t yring[LANES]);
    track_result_t result = '0;
    bit waited[GROUPS];
    bit ran_before[GROUPS];
    result.skew = request.skew;
    result.frac = request.frac;
    for (int unsigned l = 0; l < LANES; l++) begin
      ring[l]  = 0;
      yring[l] = 0;
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      waited[g] = memory.waits[g];
      ran_before[g] = memory.ran[g];
      memory.waits[g] = 1'b0;
      memory.ran[g] = 1'b0;
    end
    if (!run) return result;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      wide_t y[LANES];
      bit measured;
      if (!group_present(request.mode, request.groups, g)) continue;
      measured = model_track_y(request, msd, power, g, y);
      memory.ran[g] = 1'b1;
      if (request.shift[g] >= TRACK_LATE_SHIFT) begin
        if (waited[g]) model_track_update(request, g, memory.kept, result, ring, yring);
        for (int unsigned l = 0; l < LANES; l++) begin
          if (lane_group(request.mode, l) == 1'(g)) memory.kept[l] = y[l];
        end
        memory.waits[g] = measured && ran_before[g];
      end else if (measured) begin
        model_track_update(request, g, y, result, ring, yring);
      end
    end
    return result;
  endfunction

  // OFFSET AND GAIN LOOPS
  // count[g] is N of group g, and sum_z[l] and sum_q[l] are W1 and W2 of channel l. The new values
  // of the groups in request.groups are returned with their fractions, and every other lane is zero.
  // gain_kept marks a group whose Pm is zero, so its gains and fractions are left as they are.
  function automatic og_result_t model_og_loop(og_run_t request, coef_set_t work,
                                               wide_t count[GROUPS], wide_t sum_z[LANES],
                                               wide_t sum_q[LANES]);
    og_result_t  result = '0;
    int unsigned ways = ways_of(request.mode);
    int unsigned kappa = $clog2(ways);
    for (int unsigned g = 0; g < GROUPS; g++) begin
      int unsigned base = g * ways;
      int unsigned nu;
      wide_t m1[LANES];
      wide_t m2[LANES];
      wide_t sum_m1 = 0;
      wide_t sum_m2 = 0;
      wide_t sum_o = 0;
      wide_t sum_g = 0;
      wide_t power_mean;
      wide_t largest;
      int lambda;
      int h;
      if (!group_present(request.mode, request.groups, g)) continue;

      // Window means scaled to the format of A and P
      nu = bitlen(count[g] - 1);
      for (int unsigned c = 0; c < ways; c++) begin
        m1[c] = sum_z[base+c] * (wide_t'(1) << (16 - nu));
        m2[c] = sum_q[base+c] * (wide_t'(1) << (16 - nu));
        sum_m1 += m1[c];
        sum_m2 += m2[c];
        sum_o += wide_t'(work[base+c].offset);
        sum_g += wide_t'(work[base+c].gain);
      end
      power_mean = sum_m2 >>> kappa;
      lambda = int'(bitlen(power_mean)) - 1;
      largest = 0;
      for (int unsigned c = 0; c < ways; c++) begin
        wide_t deviation = m2[c] - power_mean;
        if (deviation < 0) deviation = -deviation;
        if (deviation > largest) largest = deviation;
      end
      h = lambda + int'(request.gain_shift[g]);
      if (int'(bitlen(largest)) + 6 > h) h = int'(bitlen(largest)) + 6;
      h -= 33;
      result.gain_kept[g] = power_mean == 0;

      for (int unsigned c = 0; c < ways; c++) begin
        int unsigned lane = base + c;
        wide_t e = m1[c] - (sum_m1 >>> kappa);
        wide_t ro = wide_t'(request.offset_scale[g]);
        wide_t offset_step = ((e * ro) >>> (request.offset_shift[g] + 9)) -
            sum_o * (wide_t'(1) << (12 - kappa));
        wide_t x = clamp(
            wide_t'(work[lane].offset) * 65536 + wide_t'(request.offset_frac[lane]) + offset_step,
            -2048 * 65536,
            2047 * 65536
        );
        wide_t offset_new = (x + 32768) >>> 16;
        wide_t gain_new = wide_t'(work[lane].gain);
        wide_t gain_frac_new = wide_t'(request.gain_frac[lane]);
        result.valid[lane] = 1'b1;
        result.offset[lane] = offset_t'(offset_new);
        result.offset_frac[lane] = og_frac_t'(x - offset_new * 65536);
        if (power_mean != 0) begin
          wide_t f = (m2[c] - power_mean) * wide_t'(request.gain_scale[g]);
          wide_t q = h >= -9 ? f >>> (h + 9) : f * (wide_t'(1) << -(h + 9));
          wide_t gain_step = clamp(
              -q - sum_g * (wide_t'(1) << (12 - kappa)), -(wide_t'(1) << 33), wide_t'(1) << 33
          );
          wide_t y = clamp(
              wide_t'(work[lane].gain) * 65536 + wide_t'(request.gain_frac[lane]) + gain_step,
              -32768 * 65536,
              32767 * 65536
          );
          gain_new = (y + 32768) >>> 16;
          gain_frac_new = y - gain_new * 65536;
        end
        result.gain[lane] = gain_t'(gain_new);
        result.gain_frac[lane] = og_frac_t'(gain_frac_new);
      end
    end
    return result;
  endfunction

endpackage
