// CONVERTER TRAFFIC

// Drives in_valid_i, in_sample_i, in_ovr_i and frame_sync_i once per cycle through the drive
// clocking block. The values driven after edge k are slot k + 1.
//
// Samples come from the front end (TRAFFIC_FRONTEND, the default) or from a per-lane test pattern
// that the block's checker predicts (TRAFFIC_RAMP: x + 1 modulo 4096, TRAFFIC_PRBS: shift left
// with x[11] ^ x[5] ^ x[3] ^ x[0] as the new bit 0). The front end is stepped on every slot,
// valid or not, because the analog input runs on through a missing frame, and it is given the
// trim pins of every edge. A pattern lane advances on valid slots only.
//
// Valid gaps: after each valid slot a gap starts with gap_chance and lasts gap_min to gap_max
// slots. force_gap() inserts one at the next slot. valid_enable = 0 makes every slot invalid.
// Invalid slots carry random samples and overrange bits (junk_invalid) or zeros.
// Frame sync: high on slots with slot % sync_period == sync_phase (sync_period 0 turns it off),
// and on any slot given to sync_at().
// Pattern errors: inject_error() flips the given lanes on a given slot (the slot's value only, the
// pattern runs on), and error_chance flips each lane of error_lanes on a valid slot with that
// chance. injected[p] counts the flipped valid slots per lane.
//   tic_traffic traffic = new(vif, fe, rng);  traffic.sync_period = 64;
//   fork traffic.run(); join_none
class tic_traffic;
  virtual tic_tb_if vif;
  tic_frontend fe;
  tic_rng rng;
  traffic_src_e source;

  // Valid gaps
  bit valid_enable;
  real gap_chance;
  int unsigned gap_min;
  int unsigned gap_max;
  bit junk_invalid;

  // Frame sync
  longint sync_period;
  longint sync_phase;

  // Pattern errors
  logic [LANES-1:0] error_lanes;
  real error_chance;
  longint injected[LANES];

  longint slots;  // slots driven
  longint valid_slots;
  longint last_slot;

  local int unsigned gap_left;
  local adc_t pattern[LANES];

  local longint sync_slots[$];
  local longint error_slots[$];
  local logic [LANES-1:0] error_masks[$];

  function new(virtual tic_tb_if bus, tic_frontend frontend, tic_rng stream);
    vif = bus;
    fe = frontend;
    rng = stream;
    source = TRAFFIC_FRONTEND;
    valid_enable = 1'b1;
    gap_chance = 0.0;
    gap_min = 1;
    gap_max = 1;
    junk_invalid = 1'b1;
    sync_period = 0;
    sync_phase = 0;
    error_lanes = '0;
    error_chance = 0.0;
    slots = 0;
    valid_slots = 0;
    last_slot = -1;
    gap_left = 0;
    for (int p = 0; p < LANES; p++) begin
      injected[p] = 0;
      pattern[p]  = adc_t'(rng.next32());
    end
  endfunction

  // Start a pattern with a given value on every lane (random values otherwise)
  function void seed_pattern(adc_t value);
    for (int p = 0; p < LANES; p++) pattern[p] = value;
  endfunction

  function void force_gap(int unsigned length);
    gap_left = length;
  endfunction

  function void sync_at(longint slot);
    sync_slots.push_back(slot);
  endfunction

  function void inject_error(longint slot, logic [LANES-1:0] lanes);
    error_slots.push_back(slot);
    error_masks.push_back(lanes);
  endfunction

  task run();
    forever begin
      @(vif.drv_cb);
      drive_slot(vif.drv_cb.edge_count + 1);
    end
  endtask

  local function void drive_slot(longint slot);
    adc_frame_t             frame;
    logic                   valid;
    logic                   sync;
    logic       [LANES-1:0] flips;

    fe.watch(vif.drv_cb.edge_count, vif.drv_cb.rst_ni, vif.drv_cb.trim_update,
             vif.drv_cb.trim_code);
    if (source == TRAFFIC_FRONTEND) fe.next_frame(frame, slot);

    // Valid and gaps
    valid = valid_enable && gap_left == 0;
    if (gap_left > 0) begin
      gap_left--;
    end else if (valid && gap_chance > 0.0 && rng.chance(gap_chance)) begin
      gap_left = rng.range(gap_min, gap_max);
    end

    // Frame sync
    sync = sync_period > 0 && (slot % sync_period) == sync_phase;
    for (int i = sync_slots.size() - 1; i >= 0; i--) begin
      if (sync_slots[i] == slot) begin
        sync = 1'b1;
        sync_slots.delete(i);
      end
    end

    // Pattern lanes
    if (source != TRAFFIC_FRONTEND) begin
      frame.ovr = '0;
      for (int p = 0; p < LANES; p++) begin
        if (valid) pattern[p] = next_pattern(pattern[p]);
        frame.sample[p] = pattern[p];
      end
    end

    // Pattern errors
    flips = '0;
    for (int i = error_slots.size() - 1; i >= 0; i--) begin
      if (error_slots[i] == slot) begin
        flips |= error_masks[i];
        error_slots.delete(i);
        error_masks.delete(i);
      end
    end
    for (int p = 0; p < LANES; p++) begin
      if (error_chance > 0.0 && error_lanes[p] && rng.chance(error_chance)) flips[p] = 1'b1;
      if (flips[p]) begin
        frame.sample[p] = frame.sample[p] ^ adc_t'(1 << rng.range(0, ADC_W - 1));
        if (valid) injected[p]++;
      end
    end

    if (!valid) begin
      for (int p = 0; p < LANES; p++) frame.sample[p] = junk_invalid ? adc_t'(rng.next32()) : '0;
      frame.ovr = junk_invalid ? LANES'(rng.next64()) : '0;
    end

    vif.drv_cb.in_valid <= valid;
    vif.drv_cb.in_sample <= frame.sample;
    vif.drv_cb.in_ovr <= frame.ovr;
    vif.drv_cb.frame_sync <= sync;
    slots++;
    if (valid) valid_slots++;
    last_slot = slot;
  endfunction

  function adc_t next_pattern(adc_t value);
    if (source == TRAFFIC_RAMP) return value + adc_t'(1);
    return {value[10:0], value[11] ^ value[5] ^ value[3] ^ value[0]};
  endfunction
endclass

// OUTPUT CAPTURE

// Collects beats consecutive valid output beats from the pin samples (register it with the
// monitor) and writes the time-ordered samples of each group to a text file. A beat that is not
// valid, or one flagged discontinuous when skip_flagged is set, restarts the collection, so the
// file always holds an unbroken stream. arm() starts a collection, wait_done() blocks until it is
// full. The file has comment lines "# groups G", "# channels K" and "# samples N", then N lines
// of G integers, sample t of group g being TDATA lane g K + (t % K) of beat t / K.
//   tic_capture capture = new();  env.mon.add_listener(capture);
//   capture.arm(8192 / k, dual);  capture.wait_done();
//   void'(capture.write_file({run_dir(), "/spur.txt"}));
class tic_capture extends tic_pin_listener;
  bit armed;
  bit done;
  bit dual;
  bit skip_flagged;
  int unsigned beats;
  longint first_edge;  // edge of the first beat kept

  logic [TDATA_W-1:0] data[$];
  local event done_event;

  function new();
    armed = 1'b0;
    done = 1'b0;
    dual = 1'b0;
    skip_flagged = 1'b1;
    beats = 0;
    first_edge = -1;
  endfunction

  function void arm(int unsigned count, bit dual_mode);
    beats = count;
    dual  = dual_mode;
    data.delete();
    done  = 1'b0;
    armed = 1'b1;
  endfunction

  virtual function void observe(pin_sample_t sample);
    bit flagged;
    if (!armed || done) return;
    flagged = skip_flagged && (sample.tuser[LANES+:GROUPS] != '0);
    if (sample.rst_ni !== 1'b1 || sample.tvalid !== 1'b1 || flagged) begin
      data.delete();
      return;
    end
    if (data.size() == 0) first_edge = sample.edge_count;
    data.push_back(sample.tdata);
    if (data.size() >= beats) begin
      done  = 1'b1;
      armed = 1'b0;
      ->done_event;
    end
  endfunction

  task wait_done();
    if (!done) @(done_event);
  endtask

  function int unsigned groups();
    return dual ? 2 : 1;
  endfunction

  function int unsigned channels();
    return dual ? LANES / 2 : LANES;
  endfunction

  // Time-ordered output samples of one group
  function void group_samples(int group, ref int samples[$]);
    int unsigned k;
    k = channels();
    samples.delete();
    foreach (data[b]) begin
      for (int c = 0; c < int'(k); c++) begin
        samples.push_back(int'($signed(data[b][SAMPLE_W*(group*int'(k)+c)+:SAMPLE_W])));
      end
    end
  endfunction

  function bit write_file(string path);
    int file;
    int samples[GROUPS][$];
    file = $fopen(path, "w");
    if (file == 0) begin
      $display("capture: cannot open %s", path);
      return 1'b0;
    end
    for (int g = 0; g < int'(groups()); g++) group_samples(g, samples[g]);
    $fdisplay(file, "# groups %0d", groups());
    $fdisplay(file, "# channels %0d", channels());
    $fdisplay(file, "# samples %0d", samples[0].size());
    foreach (samples[0][t]) begin
      if (groups() == 2) $fdisplay(file, "%0d %0d", samples[0][t], samples[1][t]);
      else $fdisplay(file, "%0d", samples[0][t]);
    end
    $fclose(file);
    return 1'b1;
  endfunction
endclass

// Run the spectrum script on a capture file. Returns its exit status, zero only when every
// spur met the limit.
function automatic int run_spectrum(string path, real limit_dbc, int group = 0,
                                    string options = "");
  string command;
  command = $sformatf(
      "python3 dv/python/tic_spectrum.py %s --group %0d --limit %0.2f %s",
      path,
      group,
      limit_dbc,
      options
  );
  $display("spectrum: %s", command);
  $fflush();
  return $system(command);
endfunction

// ENVIRONMENT

// Builds and starts the pieces on one interface, every one with its own random stream derived
// from the test seed. start() drives the inputs idle and starts the monitor and the traffic;
// call it at time zero, so that the pins are driven from edge 0 on (edge 0 itself samples them
// undriven). reset() asserts rst_ni at a falling clock edge, so asynchronously to the rising
// edges and in the middle of traffic, holds it for a number of rising edges and releases it at a
// falling edge. It returns the release edge r (the first rising edge that samples rst_ni high).
// The front end's settle returns to the reset value of TRIM_CTRL.SETTLE.
//   tic_env env = new(vif, seed);  env.start();  env.reset(4, r);
class tic_env;
  virtual tic_tb_if vif;
  longint unsigned  seed;
  tic_rng           rng;
  tic_apb_driver    apb;
  tic_pin_monitor   mon;
  tic_frontend      fe;
  tic_traffic       traffic;

  function new(virtual tic_tb_if bus, longint unsigned test_seed);
    tic_rng apb_rng;
    tic_rng traffic_rng;
    vif = bus;
    seed = test_seed;
    rng = new(seed, 0);
    apb_rng = new(seed, 1);
    traffic_rng = new(seed, 2);
    apb = new(vif, apb_rng);
    mon = new(vif);
    fe = new(seed);
    traffic = new(vif, fe, traffic_rng);
  endfunction

  task start();
    apb.drive_idle();
    vif.drv_cb.in_valid <= 1'b0;
    vif.drv_cb.in_sample <= '0;
    vif.drv_cb.in_ovr <= '0;
    vif.drv_cb.frame_sync <= 1'b0;
    fork
      mon.run();
      traffic.run();
    join_none
  endtask

  // Returns at the release, half a cycle before edge r, so that a transfer started at once has
  // its setup phase in the first cycle after release.
  task reset(int unsigned cycles, output longint release_edge);
    @(negedge vif.clk);
    vif.rst_ni = 1'b0;
    fe.settle  = int'(SETTLE_RESET);
    repeat (cycles) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_ni   = 1'b1;
    release_edge = vif.edge_count;
  endtask

  // Drops rst_ni for width, starting offset after a rising edge, and returns the first rising edge
  // after the pulse, which the block takes as edge r. edges_inside counts the rising edges in the
  // pulse.
  task pulse_reset(realtime offset, realtime width, output longint release_edge,
                   output int edges_inside);
    longint first;
    @(posedge vif.clk);
    #(offset);
    vif.rst_ni = 1'b0;
    fe.settle = int'(SETTLE_RESET);
    first = vif.edge_count;
    #(width);
    vif.rst_ni   = 1'b1;
    release_edge = vif.edge_count;
    edges_inside = int'(release_edge - first);
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(vif.drv_cb);
  endtask
endclass
