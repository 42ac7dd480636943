// QUALIFICATION OF A STEADY INPUT
// Band-limited Gaussian input under the mismatch of the targets, with calibration running from
// reset. The channel variances of such input scatter by about sqrt(2/W) from window to window, and
// the spread check must absorb that scatter: at K >= 16 every window qualifies, and at K = 4 and 8
// no more than three windows of a run fail the spread check. QUAL_STATUS is read after every
// decision, and both it and the model's decision are held to the tap model's decision from the
// output stream. +WINDOWS sets the windows of the running mode.
class tic_test_qual_steady extends tic_target_test;
  localparam real SteadyRms = 500.0;  // LSB
  localparam real NoiseRms = SteadyRms * 1.0e-3;  // 60 dB below the input
  localparam int SpreadMisses = 3;
  localparam int Windows = 512;  // 2^17 frames at the reset window

  int windows;
  tic_tap_model tap;
  tic_window decided[$];
  bit [31:0] status_read[$];

  function new(virtual tic_tb_if vif, longint unsigned seed, string test_name, bit dual_mode);
    super.new(test_name, vif, seed);
    dual = dual_mode;
    sigma2 = longint'($floor(256.0 * (NoiseRms * NoiseRms + 1.0 / 12.0) + 0.5));
    windows = Windows;
    void'($value$plusargs("WINDOWS=%d", windows));
    read_overrides();
    watchdog_cycles = (longint'(windows) + 8) * (longint'(1) << est_window) + 100000;
  endfunction

  // Pattern amplitude that the spread check compares with QUAL_SPREAD 2^-16, sqrt(2 SD) / (K G'),
  // from the model's sums of a decided window
  function real spread_amplitude(tic_window w, int g);
    int k = channels;
    int width = w.cfg.window_log2;
    int shift = bitlen(w.sum_p[g]) - width - 16;
    real mean = 0.0;
    real squares = 0.0;
    wide_t total = 0;
    wide_t group_variance;
    if (shift < 0) shift = 0;
    for (int c = 0; c < k; c++) total += wide_t'(w.sum_z[g*k+c]);
    group_variance = ((wide_t'(k) * (wide_t'(w.sum_p[g]) <<< width) - total * total)
                      >>> (2 * width + 2 * $clog2(k))) >>> shift;
    if (group_variance == 0) return 0.0;
    for (int c = 0; c < k; c++) mean += real'(w.variance[g*k+c] >> shift) / real'(k);
    for (int c = 0; c < k; c++) begin
      real deviation = real'(w.variance[g*k+c] >> shift) - mean;
      squares += deviation * deviation;
    end
    return $sqrt(2.0 * real'(k) * squares) / (real'(k) * real'(group_variance));
  endfunction

  // Tap model on the output stream from the restart slot on. It must see the slot before it.
  task start_tap(longint restart);
    tap = new();
    tap.slot0_edge = sb.model.slot0_edge;
    tap.window_log2 = est_window;
    tap.beta_k = beta_k;
    tap.block_log2 = block_log2;
    tap.recursive = recursive;
    tap.acq_settled = acq_settled;
    tap.acq_passes = acq_passes;
    tap.settle = int'(SETTLE_RESET);
    check(edge_now() < slot_edge(restart) + longint'(LATENCY) - 1, $sformatf(
          "tap model started before slot %0d reaches the tap", restart - 1));
    env.mon.add_listener(tap);
    tap.start(restart, dual);
  endtask

  // Every decision of a window that starts on or after slot first, with QUAL_STATUS read before
  // the next one
  task follow(longint first);
    int seen;
    bit [31:0] status;
    model_sync();
    seen = sb.model.decisions;
    while (decided.size() < windows) begin
      wait_slots(16);
      model_sync();
      if (sb.model.decisions == seen) continue;
      check(sb.model.decisions == seen + 1, $sformatf(
            "one decision in 16 slots (%0d)", sb.model.decisions - seen));
      seen = sb.model.decisions;
      if (sb.model.last_decision.first < first) continue;
      decided.push_back(sb.model.last_decision);
      rd(AddrQualStatus, status);
      status_read.push_back(status);
      if (decided.size() % 32 == 0) note($sformatf("%0d windows decided", decided.size()));
    end
  endtask

  virtual task body();
    longint start = 0;
    int failed[GROUPS];
    int spread_failed[GROUPS];
    int other_failed[GROUPS];
    int passed[GROUPS];
    real largest[GROUPS];
    real sum[GROUPS];
    bit [31:0] count;
    impairments(NoiseRms);
    for (int g = 0; g < GROUPS; g++) env.fe.set_gauss(g, SteadyRms, 0.2);
    hw_reset();
    if (!dual) start_tap(0);
    configure_cal(1);
    if (dual) begin
      lane_map_t lanes = random_map();
      write_map(1, lanes);
      switch_mode(1'b1, lanes, start);
      start_tap(start);
    end
    note($sformatf(
         "K = %0d, Gaussian %0.0f LSB rms to 0.2 fs, noise %0.2f LSB rms, EST_SIGMA2 %0d, %0d windows from slot %0d",
         channels,
         SteadyRms,
         env.fe.noise_rms,
         sigma2,
         windows,
         start
         ));
    follow(start);
    rd(AddrQualCount, count);
    check(decided.size() > 0 && decided[0].first == start, $sformatf(
          "the first window followed starts on slot %0d", start));

    // Decisions against the stream and the bounds of the specification
    for (int g = 0; g < GROUPS; g++) begin
      failed[g] = 0;
      spread_failed[g] = 0;
      other_failed[g] = 0;
      passed[g] = 0;
      largest[g] = 0.0;
      sum[g] = 0.0;
    end
    foreach (decided[j]) begin
      tic_window w = decided[j];
      tic_window_record record = tap.record_of(int'((w.first - start) >> est_window));
      check(record != null && record.first_slot == w.first, $sformatf(
            "tap model decided the window from slot %0d", w.first));
      for (int g = 0; g < groups; g++) begin
        real amplitude = spread_amplitude(w, g);
        if (amplitude > largest[g]) largest[g] = amplitude;
        sum[g] += amplitude;
        if (record != null)
          check(
              record.reasons[g] == w.reasons[g] && record.reasons[g] == status_read[j][8*g+:7] &&
                  status_read[j][8*g+7] == (record.reasons[g] == 0),
              $sformatf(
              "window %0d..%0d group %0d: model reasons %07b, QUAL_STATUS %02h, stream gives %07b",
              w.first,
              w.last,
              g,
              w.reasons[g],
              status_read[j][8*g+:8],
              record.reasons[g]
              ));
        if (w.passed[g]) begin
          passed[g]++;
          continue;
        end
        failed[g]++;
        if (w.reasons[g][6]) spread_failed[g]++;
        if ((w.reasons[g] & 7'b0111111) != 0) other_failed[g]++;
        note($sformatf(
             "window %0d..%0d group %0d fails, reasons %07b, spread amplitude %0.4f",
             w.first,
             w.last,
             g,
             w.reasons[g],
             amplitude
             ));
      end
    end
    for (int g = 0; g < groups; g++) begin
      check(int'(count[16*g+:16]) == passed[g], $sformatf(
            "group %0d: QUAL_COUNT %0d, qualified windows since the restart %0d",
            g,
            count[16*g+:16],
            passed[g]
            ));
      note($sformatf(
           "SUMMARY qual_steady %0d %s K %0d seed %0d group %0d windows %0d failed %0d spread %0d mean_spread %0.4f largest_spread %0.4f",
           LANES,
           mode_name(),
           channels,
           seed,
           g,
           decided.size(),
           failed[g],
           spread_failed[g],
           sum[g] / real'(decided.size()),
           largest[g]
           ));
    end

    if (channels >= 16) begin
      for (int g = 0; g < groups; g++)
      check(failed[g] == 0, $sformatf(
            "group %0d (K = %0d): every window qualifies, %0d of %0d fail",
            g,
            channels,
            failed[g],
            decided.size()
            ));
    end else begin
      check(spread_failed[0] + spread_failed[1] <= SpreadMisses, $sformatf(
            "K = %0d: at most %0d windows fail the spread check, %0d do",
            channels,
            SpreadMisses,
            spread_failed[0] + spread_failed[1]
            ));
      for (int g = 0; g < groups; g++)
      check(
          other_failed[g] == 0, $sformatf(
          "group %0d (K = %0d): no window fails another check, %0d do", g, channels, other_failed[g]
          ));
    end
  endtask
endclass

function automatic tic_test qual_test_for(string name, virtual tic_tb_if vif,
                                          longint unsigned seed);
  if (name == "qual_steady_single" || name == "qual_steady_dual") begin
    tic_test_qual_steady t = new(vif, seed, name, name == "qual_steady_dual");
    return t;
  end
  return null;
endfunction
