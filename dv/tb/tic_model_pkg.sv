package tic_model_pkg;
  import tic_pkg::*;
  import tic_env_pkg::*;

  // SPECIFICATION CONSTANTS
  localparam int M = LANES;
  localparam longint PIPE_LATENCY = 15;
  localparam int BANK_COUNT = 4;
  localparam longint HOLD_SLOTS = 12;
  localparam longint SYNC_SPACING = 12;
  localparam int SKEW_LIMIT = 31457;
  localparam int CODE_RESET = 64;
  localparam int STEP_RESET_VALUE = 2097;
  localparam int STEP_LOWEST = 1888;
  localparam int SETTLE_RESET_VALUE = 4;
  localparam longint MOVE_PREP = longint'(M) + 4;  // TRIM_PREP
  localparam int COUNT_MAX = 65535;
  localparam longint PATTERN_DELAY = 2;  // mismatch of slot n counted at edge n + 2
  localparam longint CLIP_DELAY = 4;  // clip of slot n counted at edge n + 4
  localparam int GENERATIONS = 512;  // 9-bit generation counter

  localparam int D1_TAP[5] = '{0, 13888, -4133, 1054, -148};
  localparam int D2_TAP[5] = '{-48192, 27477, -3953, 633, -61};

  // REGISTER MAP
  localparam int ADDR_ID = 'h0000;
  localparam int ADDR_CTRL = 'h0004;
  localparam int ADDR_STATUS = 'h0008;
  localparam int ADDR_MODE = 'h000C;
  localparam int ADDR_APPLY = 'h0010;
  localparam int ADDR_TRIM_CTRL = 'h0014;
  localparam int ADDR_TRIM_MOVE = 'h0018;
  localparam int ADDR_ERR = 'h001C;
  localparam int ADDR_IRQ_STATUS = 'h0020;
  localparam int ADDR_IRQ_ENABLE = 'h0024;
  localparam int ADDR_PATTERN = 'h0028;
  localparam int ADDR_PATTERN_ERR = 'h002C;
  localparam int ADDR_OVR_STATUS = 'h0030;
  localparam int ADDR_CAPTURE_CTRL = 'h0040;
  localparam int BASE_PATTERN_COUNT = 'h0100;
  localparam int BASE_OVR_COUNT = 'h0180;
  localparam int BASE_MAP_SINGLE = 'h0200;
  localparam int BASE_MAP_DUAL = 'h0280;
  localparam int BASE_OFFSET_STAGE = 'h0400;
  localparam int BASE_GAIN_STAGE = 'h0480;
  localparam int BASE_SKEW_STAGE = 'h0500;
  localparam int BASE_ESQ_STAGE = 'h0580;
  localparam int BASE_OFFSET = 'h0600;
  localparam int BASE_GAIN = 'h0680;
  localparam int BASE_SKEW = 'h0700;
  localparam int BASE_ESQ = 'h0780;
  localparam int BASE_TRIM_STAGE = 'h0800;
  localparam int BASE_TRIM_CODE = 'h0880;
  localparam int BASE_TRIM_STEP = 'h0900;

  // ERR and IRQ_STATUS bits
  localparam int ERR_APPLY_REFUSED = 0;
  localparam int ERR_SWITCH_REFUSED = 1;
  localparam int ERR_MOVE_REFUSED = 2;
  localparam int ERR_SYNC_HELD = 3;
  localparam int IRQ_BIT_PATTERN = 4;
  localparam int IRQ_BIT_SWITCH_DONE = 6;

  `include "tic_model_cal.svh"

  // ARITHMETIC OF THE SAMPLE PATH
  function automatic int skew_square_of(int skew);
    longint square;
    square = longint'(skew) * longint'(skew);
    return int'((square + 64'sd16384) >>> 15);
  endfunction

  function automatic int clamp_skew(longint skew);
    if (skew > longint'(SKEW_LIMIT)) return SKEW_LIMIT;
    if (skew < -longint'(SKEW_LIMIT)) return -SKEW_LIMIT;
    return int'(skew);
  endfunction

  // y = u + ((u * g + 2^17) >>> 18) with u = 16 x - o
  function automatic longint offset_gain(int sample, int offset, int gain);
    longint scaled;
    longint u;
    scaled = 16 * longint'(sample);
    u = scaled - longint'(offset);
    return u + ((u * longint'(gain) + 64'sd131072) >>> 18);
  endfunction

  // z from the nine corrected samples y[t-4] .. y[t+4] (index 4 is y[t])
  function automatic int skew_correct(longint y[9], int skew, int esq);
    longint d1_sum;
    longint d2_sum;
    longint d1;
    longint d2;
    longint s;
    longint z;
    int d;
    d = clamp_skew(longint'(skew));
    d1_sum = 0;
    d2_sum = longint'(D2_TAP[0]) * y[4];
    for (int k = 1; k <= 4; k++) begin
      d1_sum += longint'(D1_TAP[k]) * (y[4+k] - y[4-k]);
      d2_sum += longint'(D2_TAP[k]) * (y[4+k] + y[4-k]);
    end
    d1 = (d1_sum + 64'sd512) >>> 10;
    d2 = (d2_sum + 64'sd8192) >>> 14;
    s  = longint'(esq) * d2 - 4 * (longint'(d) * d1);
    z  = y[4] + ((s + 64'sd33554432) >>> 26);
    if (z > 32767) z = 32767;
    if (z < -32768) z = -32768;
    return int'(z);
  endfunction

  function automatic int sign_extend(bit [31:0] value, int width);
    bit [31:0] mask;
    mask = (32'h1 << width) - 1;
    value &= mask;
    if (value[width-1]) value |= ~mask;
    return int'(value);
  endfunction

  // COEFFICIENT SET
  class tic_coef_set;
    int offset[M];
    int gain[M];
    int skew[M];
    int esq[M];

    // Commit bookkeeping, valid for bank snapshots only
    int id;
    longint slot;
    int bank;
    string source;

    function new();
      clear();
      id = -1;
      slot = -1;
      bank = 0;
      source = "";
    endfunction

    function void clear();
      foreach (offset[l]) begin
        offset[l] = 0;
        gain[l] = 0;
        skew[l] = 0;
        esq[l] = 0;
      end
    endfunction

    function tic_coef_set copy();
      tic_coef_set other = new();
      other.offset = offset;
      other.gain = gain;
      other.skew = skew;
      other.esq = esq;
      other.id = id;
      other.slot = slot;
      other.bank = bank;
      other.source = source;
      return other;
    endfunction

  endclass

  // COMMIT RECORD
  typedef struct {
    int       id;
    longint   slot;
    int       bank;
    string    source;    // reset, sync, landing, deferrable
    bit       switched;
    int       mode;
    bit [2:0] applied;
    bit       landed;
    bit       loop;
  } commit_rec_t;

  // Outcome of a request written at edge k, decided on the state before slot k
  typedef struct {
    bit apply_ok;
    bit switch_ok;
    bit move_ok;
    bit capture_ok;
  } write_decision_t;

  // Checker result of one slot, applied to the registers at edge slot
  typedef struct {
    longint slot;
    bit [M-1:0] pattern;
    bit [M-1:0] clip;
  } checker_hit_t;

  // SLOT RECORD
  class tic_slot;
    longint n;
    bit valid;
    bit sync;
    int raw[M];
    bit ovr[M];
    int mode;
    int sample[M];  // logical lane order, zero when invalid
    bit clip[M];
    tic_coef_set coef;
    bit unsettled;
    int gen;
    bit restart;
  endclass

  // EXPECTED PINS AT ONE EDGE
  typedef struct {
    bit                known;
    longint            slot;           // slot sampled at this edge
    longint            out_slot;       // slot whose beat is on the stream
    bit                tvalid;
    bit [TDATA_W-1:0]  tdata;
    bit [TUSER_W-1:0]  tuser;
    bit [M*TRIM_W-1:0] trim_code;
    bit                trim_update;
    bit                irq;
    bit                pready;
    bit                complete;       // an APB transfer completes at this edge
    bit                pslverr;
    bit                pslverr_known;
    bit [31:0]         prdata;
    bit                prdata_known;
  } expect_t;

  // REFERENCE MODEL
  class tic_model;
    // Reset tracking
    bit seen_reset;
    bit in_reset;
    longint slot0_edge;  // edge of slot 0
    int reset_count;

    // Registers
    bit freeze;
    longint settle;
    bit [1:0] mode_reg;
    bit [5:0] err;
    bit [7:0] irq_status;
    bit [7:0] irq_enable;
    int pattern_mode;
    bit [M-1:0] pattern_err;
    bit [M-1:0] ovr_status;
    int pattern_count[M];
    int ovr_count[M];
    int lane_map[2][M];
    tic_coef_set stage;
    int trim_stage[M];

    // Contexts
    int mode;
    tic_coef_set work[2];
    int code[2][M];
    int step[2][M];

    // Commit ring
    int cur;
    tic_coef_set bank[BANK_COUNT];
    longint held_until[BANK_COUNT];
    bit have_sync_commit;
    longint last_sync_commit;
    int next_commit_id;

    // Requests
    bit apply_pending;
    bit apply_at_sync;
    bit [2:0] apply_fields;
    bit switch_pending;
    bit switch_at_sync;
    int switch_target;
    bit cal_pending;

    // Trim event (software move or calibration reset)
    bit event_busy;
    bit event_cal;
    bit event_strobed;
    longint event_accept_slot;
    longint event_strobe_slot;
    longint event_land_slot;
    bit event_mask[M];
    int event_code[M];
    int event_skew[M];
    int event_esq[M];

    // Trim outputs
    int trim_out[M];
    bit update_next;
    longint unsettled_until;
    longint cancelled_landing;  // landing slot of a strobed event that a calibration reset cancelled
    longint switch_done_slots[$];  // landing slots of switches, SWITCH_DONE follows one edge later

    // Slots and beats
    tic_slot slots[longint];
    expect_t beat[longint];  // keyed by slot, filled in once slot n+1 is known
    int prev_raw[M];
    bit prev_valid;

    // APB and interrupt timing
    bit pready_next;

    // Records for the tests
    commit_rec_t commits[$];
    int slot_commit[longint];
    longint last_slot;
    longint strobe_slots[$];
    longint land_slots[$];
    string model_errors[$];

    int trace_file;
    bit verbose;
    bit learn_log;

    // Register view. Slot n is processed at edge n, but what it changes in the contexts and the
    // ring reaches the registers at edge n + 1, so a read at edge k sees slots up to k - 2. The
    // view is taken before each slot, and writes update it as well as the live state.
    int view_mode;
    tic_coef_set view_work;
    bit [1:0] view_cur;
    bit view_apply_pending;
    bit view_switch_pending;
    bit view_event_busy;
    int view_code[M];
    int view_step[M];
    bit [2:0] view_free;
    bit [5:0] err_set_next;  // ERR bits set by slot n, at edge n + 1
    bit [7:0] irq_set_next;  // IRQ_STATUS bits set by slot n, at edge n + 1

    checker_hit_t checker_hits[$];
    bit [M-1:0] pattern_err_before;  // PATTERN_ERR before the present edge
    bit pattern_irq_next;  // a PATTERN_ERR bit rose, so IRQ_STATUS.PATTERN sets at the next edge
    bit irq_q;  // irq_o, a flop of the enabled status after each edge

    // CALIBRATION PLANE
    cal_regs_t regs;
    int gen;  // generation of the last slot taken
    bit ref_change_next;  // EST_REF changed, the generation advances on the next slot
    longint epoch;
    bit loop_commit_pending;

    // Automatic trim event, beside the fields of every event
    event_kind_e event_kind;
    int event_group;
    int event_passes;  // ACQ_PASSES of the window that requested it
    int event_ref;  // EST_REF of that window

    // Estimator state, per lane and per group
    longint live_c[M][3];
    longint live_p[M];
    longint live_a[M];
    longint com_c[M][3];
    longint com_p[M];
    longint com_a[M];
    longint live_count[2];
    longint com_count[2];
    bit com_valid[2];
    longint acc_peak;  // largest C or P seen, in full precision

    // Windows and the schedule behind them
    tic_tap taps[longint];
    tic_est_slot est_slots[$];  // tapped, not yet taken by the estimators
    tic_window window;
    bit window_open;
    tic_window windows[$];  // ended, decision or events outstanding
    write_back_t write_backs[$];
    tic_window event_window;  // request of the present edge, accepted after the slot

    // Qualification
    bit [6:0] qual_reasons[2];
    bit qual_pass[2];
    int qual_count[2];
    bit prev_pass[2];
    longint last_variance[M];

    // Sequencer and learners, per mode's context
    seq_group_t seq[2][2];
    learner_t learner[2][M];
    int frac[2][M];
    int loop_count[2][2];  // offset and gain loop runs per mode and group
    // Late loop runs: the window before the last decided one, which windows wait, and whether the
    // loops ran on the window before each with no restart between
    tic_window og_held_window;
    tic_window og_prev_window;
    bit og_held_waits[2];
    bit og_prev_waits[2];
    bit og_held_ran[2];
    bit og_held_guarded[2];
    bit og_restart_seen;
    // Late tracker runs: y of the last run of each group, whether it waits, whether the tracker
    // ran at the decision before it, and the generation changes counted up to each run
    wide_t track_kept[2][];
    bit track_waits[2];
    bit track_ran[2];
    longint track_ran_gens[2];
    bit track_before_ran[2];
    longint track_before_gens[2];
    longint gen_changes;
    int offset_frac[2][M];
    int gain_frac[2][M];
    longint acq_estimate[M];
    int clamp_count;

    // Snapshot
    longint snap_c[M][3];
    longint snap_p[M];
    longint snap_a[M];
    longint snap_v[M];
    bit [1:0] snap_valid;

    // Capture buffer
    bit capture_running;
    bit capture_done;
    bit capture_at_sync;
    bit capture_source;
    longint capture_arm_slot;  // first slot the capture may start on
    longint capture_first;  // first stored slot, -1 while waiting for a sync
    bit [TDATA_W-1:0] capture_data[CAPTURE_FRAMES_MODEL];
    bit [TUSER_W-1:0] capture_user[CAPTURE_FRAMES_MODEL];
    longint capture_done_edge;

    // Slot decisions that reach the sequencer one edge later
    longint land_next;  // landing slot of an automatic event, -1 if none
    event_kind_e land_next_kind;
    int land_next_group;
    int land_next_mode;
    int switch_next;  // outgoing mode of a switch, -1 if none
    int cal_next;  // mode of a calibration reset taken, -1 if none
    longint cal_clear_edge[2];  // edge of the last calibration reset clear of each mode

    // Records for the tests
    int stored_writes;
    int dropped_writes;
    int decisions;
    int loop_runs;
    int auto_accepted;
    int auto_dropped;
    tic_window last_decision;

    function new();
      string path;
      trace_file = 0;
      if ($value$plusargs("MODEL_TRACE=%s", path)) trace_file = $fopen(path, "w");
      verbose = $test$plusargs("MODEL_VERBOSE");
      learn_log = $test$plusargs("LEARN_LOG");
      seen_reset = 0;
      in_reset = 0;
      reset_count = 0;
      last_slot = -1;
      stage = new();
      view_work = new();
      foreach (work[m]) work[m] = new();
      foreach (bank[b]) bank[b] = new();
      hw_reset();
    endfunction

    // HARDWARE RESET
    function void hw_reset();
      freeze = 0;
      settle = longint'(SETTLE_RESET_VALUE);
      mode_reg = 0;
      err = 0;
      irq_status = 0;
      irq_enable = 0;
      pattern_mode = 0;
      pattern_err = '0;
      ovr_status = '0;
      for (int l = 0; l < M; l++) begin
        pattern_count[l] = 0;
        ovr_count[l] = 0;
        lane_map[0][l] = l;
        lane_map[1][l] = l;
        trim_stage[l] = CODE_RESET;
        trim_out[l] = CODE_RESET;
        for (int m = 0; m < 2; m++) begin
          code[m][l] = CODE_RESET;
          step[m][l] = STEP_RESET_VALUE;
        end
        event_mask[l] = 0;
        prev_raw[l]   = 0;
      end
      stage.clear();
      mode = 0;
      foreach (work[m]) work[m].clear();
      cur = 0;
      for (int b = 0; b < BANK_COUNT; b++) begin
        bank[b] = new();
        held_until[b] = 0;
      end
      bank[0].id = 0;
      bank[0].slot = 0;
      bank[0].source = "reset";
      have_sync_commit = 0;
      last_sync_commit = 0;
      next_commit_id = 1;
      apply_pending = 0;
      apply_at_sync = 0;
      apply_fields = 0;
      switch_pending = 0;
      switch_at_sync = 0;
      switch_target = 0;
      cal_pending = 0;
      event_busy = 0;
      event_cal = 0;
      event_strobed = 0;
      update_next = 0;
      unsettled_until = -1;
      cancelled_landing = -1;
      switch_done_slots.delete();
      slots.delete();
      beat.delete();
      checker_hits.delete();
      prev_valid = 0;
      pready_next = 0;
      irq_q = 0;
      pattern_irq_next = 0;
      err_set_next = 0;
      irq_set_next = 0;
      take_view(0);
      plane_reset();
      commits.delete();
      slot_commit.delete();
      strobe_slots.delete();
      land_slots.delete();
      last_slot = -1;
      begin
        commit_rec_t rec;
        rec.id = 0;
        rec.slot = 0;
        rec.bank = 0;
        rec.source = "reset";
        rec.switched = 0;
        rec.mode = 0;
        rec.applied = 0;
        rec.landed = 0;
        rec.loop = 0;
        commits.push_back(rec);
      end
    endfunction

    function void model_error(string text);
      model_errors.push_back(text);
      $display("[MODEL] slot %0d: %s", last_slot, text);
    endfunction

    // RING
    function bit bank_free(int b, longint n);
      return b != cur && held_until[b] <= n;
    endfunction

    function int free_count(longint n);
      int count = 0;
      for (int b = 0; b < BANK_COUNT; b++) if (bank_free(b, n)) count++;
      return count;
    endfunction

    function void take_view(longint n);
      view_mode = mode;
      view_work.offset = work[mode].offset;
      view_work.gain = work[mode].gain;
      view_work.skew = work[mode].skew;
      view_work.esq = work[mode].esq;
      view_cur = 2'(cur);
      view_apply_pending = apply_pending;
      view_switch_pending = switch_pending;
      view_event_busy = event_busy;
      view_code = code[mode];
      view_step = step[mode];
      view_free = 3'(free_count(n));
    endfunction

    function void commit(longint n, string source, bit switched, bit [2:0] applied, bit landed,
                         bit loop = 0);
      int b = -1;
      commit_rec_t rec;
      for (int i = BANK_COUNT - 1; i >= 0; i--) if (bank_free(i, n)) b = i;
      if (b < 0) begin
        model_error($sformatf("%s commit finds no free bank", source));
        return;
      end
      held_until[cur] = n + HOLD_SLOTS;
      cur = b;
      bank[b] = work[mode].copy();
      bank[b].id = next_commit_id;
      bank[b].slot = n;
      bank[b].bank = b;
      bank[b].source = source;
      rec.id = next_commit_id;
      rec.slot = n;
      rec.bank = b;
      rec.source = source;
      rec.switched = switched;
      rec.mode = mode;
      rec.applied = applied;
      rec.landed = landed;
      rec.loop = loop;
      commits.push_back(rec);
      if (verbose)
        $display(
            "[MODEL] slot %0d: %s commit %0d into bank %0d, mode %0d, switch %0d, apply %b, landing %0d",
            n,
            source,
            rec.id,
            b,
            mode,
            switched,
            applied,
            landed
        );
      next_commit_id++;
    endfunction

    // CONTEXT OPERATIONS
    function void apply_staging(bit [2:0] fields);
      for (int l = 0; l < M; l++) begin
        if (fields[0]) work[mode].offset[l] = stage.offset[l];
        if (fields[1]) work[mode].gain[l] = stage.gain[l];
        if (fields[2]) begin
          work[mode].skew[l] = stage.skew[l];
          work[mode].esq[l]  = stage.esq[l];
        end
      end
    endfunction

    function void strobe(longint n);
      for (int l = 0; l < M; l++) trim_out[lane_map[mode][l]] = code[mode][l];
      update_next = 1;
      strobe_slots.push_back(n);
      if (verbose) $display("[MODEL] slot %0d: strobe", n);
    endfunction

    function void write_held_pairs(int target_mode);
      for (int l = 0; l < M; l++)
      if (event_mask[l]) begin
        work[target_mode].skew[l] = event_skew[l];
        work[target_mode].esq[l]  = event_esq[l];
      end
    endfunction

    function void take_switch(longint n);
      switch_next = mode;
      if (event_busy) begin
        if (event_strobed && !event_cal) write_held_pairs(mode);
        else if (!event_strobed) err_set_next[ERR_MOVE_REFUSED] = 1;
        event_busy = 0;
      end else if (cal_pending && event_strobed && !event_cal && event_land_slot >= n) begin
        // A waiting calibration reset has cancelled a strobed event, and the converter still takes
        // its codes, so its pairs fold as for a busy event. After a strobe only a sync commit holds
        // such a reset back, so a switch that meets it falls on or before the landing slot.
        write_held_pairs(mode);
      end
      mode = switch_target;
      switch_pending = 0;
      strobe(n);
      if (n + 1 + settle > unsettled_until) unsettled_until = n + 1 + settle;
      switch_done_slots.push_back(n + 1 + settle);
    endfunction

    function void take_cal_reset(longint n);
      event_busy = 1;
      event_kind = EVENT_SOFTWARE;
      event_cal = 1;
      event_strobed = 1;
      event_strobe_slot = n;
      event_land_slot = n + 1 + settle;
      for (int l = 0; l < M; l++) begin
        event_mask[l] = 0;
        code[mode][l] = CODE_RESET;
        step[mode][l] = STEP_RESET_VALUE;
      end
      work[mode].clear();
      cal_pending = 0;
      cal_next = mode;
      cancelled_landing = -1;
      strobe(n);
      if (event_land_slot > unsettled_until) unsettled_until = event_land_slot;
    endfunction

    function void accept_move(longint k);
      event_busy = 1;
      event_cal = 0;
      event_strobed = 0;
      event_accept_slot = k;
      event_kind = EVENT_SOFTWARE;
      view_event_busy = 1;
      epoch++;
      for (int l = 0; l < M; l++) begin
        event_mask[l] = trim_stage[l] != code[mode][l];
        event_code[l] = trim_stage[l];
        if (event_mask[l]) begin
          event_skew[l] = clamp_skew(longint'(work[mode].skew[l]) -
              (longint'(trim_stage[l]) - longint'(code[mode][l])) * longint'(step[mode][l]));
          event_esq[l] = skew_square_of(event_skew[l]);
          learner[mode][l].state = LEARN_IDLE;
        end
      end
    endfunction

    function bit map_is_permutation(int target);
      bit seen[M];
      foreach (seen[p]) seen[p] = 0;
      for (int l = 0; l < M; l++) begin
        if (lane_map[target][l] < 0 || lane_map[target][l] >= M) return 0;
        if (seen[lane_map[target][l]]) return 0;
        seen[lane_map[target][l]] = 1;
      end
      return 1;
    endfunction

    // SLOT PROCESSING
    function void process_slot(longint n, pin_sample_t s);
      tic_slot slot = new();
      int free_n;
      bit sync_commit;
      bit landing;
      bit deferrable;
      bit switched;
      bit [2:0] applied;
      bit cal_take;
      string source;

      last_slot   = n;
      update_next = 0;
      take_view(n);
      free_n = free_count(n);

      // A pending calibration reset cancels a busy event from the slot after its request, before
      // any commit, so the event makes no landing commit even on its own landing slot.
      // The analog step of a strobed event still arrives on its landing slot, so that slot and
      // the slots after it stay unsettled until the calibration reset is taken.
      if (cal_pending && event_busy) begin
        if (verbose) $display("[MODEL] slot %0d: calibration reset cancels the busy event", n);
        if (event_strobed && !event_cal) cancelled_landing = event_land_slot;
        event_busy = 0;
      end

      // commit sources
      sync_commit = 0;
      if (s.frame_sync && ((apply_pending && apply_at_sync) || (switch_pending && switch_at_sync))) begin
        if (!have_sync_commit || n - last_sync_commit >= SYNC_SPACING) sync_commit = 1;
        else err_set_next[ERR_SYNC_HELD] = 1;
      end

      // A calibration reset waits out a slot with a sync commit
      cal_take = cal_pending && free_n >= 2 && !sync_commit;
      switched = 0;
      applied  = 0;
      if (sync_commit) begin
        if (switch_pending && switch_at_sync) begin
          take_switch(n);
          switched = 1;
        end
        if (apply_pending && apply_at_sync) begin
          apply_staging(apply_fields);
          applied = apply_fields;
          apply_pending = 0;
        end
        have_sync_commit = 1;
        last_sync_commit = n;
      end
      landing = event_busy && event_strobed && event_land_slot == n;
      if (landing) begin
        if (!event_cal) write_held_pairs(mode);
        event_busy = 0;
        land_slots.push_back(n);
        if (!event_cal && event_kind != EVENT_SOFTWARE) begin
          land_next = n;
          land_next_kind = event_kind;
          land_next_group = event_group;
          land_next_mode = mode;
        end
      end
      deferrable = 0;
      if (!sync_commit && !landing && !event_busy && !cal_take && free_n == 3 &&
          ((apply_pending && !apply_at_sync) || (switch_pending && !switch_at_sync) ||
           loop_commit_pending)) begin
        deferrable = 1;
        if (switch_pending && !switch_at_sync) begin
          take_switch(n);
          switched = 1;
        end
        if (apply_pending && !apply_at_sync) begin
          apply_staging(apply_fields);
          applied = apply_fields;
          apply_pending = 0;
        end
      end
      if (sync_commit || landing || deferrable) begin
        source = sync_commit ? "sync" : landing ? "landing" : "deferrable";
        commit(n, source, switched, applied, landing, deferrable && loop_commit_pending);
        if (deferrable) loop_commit_pending = 0;
      end

      // calibration reset and trim event strobes
      if (cal_take && apply_pending) begin
        if (verbose) $display("[MODEL] slot %0d: calibration reset drops the pending apply", n);
        apply_pending = 0;
        err_set_next[ERR_APPLY_REFUSED] = 1;
      end
      if (cal_take) take_cal_reset(n);

      // epoch of the working set, generation and restart of the slot
      if (switched || applied != 0 || landing || cal_take) epoch++;
      if (switched || cal_take || applied[2] || ref_change_next) begin
        gen = (gen + 1) % GENERATIONS;
        gen_changes++;
        ref_change_next = 0;
      end
      if (event_busy && !event_strobed && n >= event_accept_slot + MOVE_PREP && free_n >= 2) begin
        for (int l = 0; l < M; l++) if (event_mask[l]) code[mode][l] = event_code[l];
        event_strobed = 1;
        event_strobe_slot = n;
        event_land_slot = n + 1 + settle;
        strobe(n);
      end
      if (n == 0) begin
        strobe(0);
        unsettled_until = 1 + settle;
      end
      while (switch_done_slots.size() > 0 && switch_done_slots[0] <= n) begin
        if (switch_done_slots[0] == n) irq_set_next[IRQ_BIT_SWITCH_DONE] = 1;
        void'(switch_done_slots.pop_front());
      end

      // slot record
      slot.n = n;
      slot.valid = s.in_valid;
      slot.sync = s.frame_sync;
      slot.mode = mode;
      slot.coef = bank[cur];
      slot.unsettled = n <= unsettled_until || (cancelled_landing >= 0 && n >= cancelled_landing);
      slot.gen = gen;
      slot.restart = switched || cal_take;
      for (int p = 0; p < M; p++) begin
        slot.raw[p] = sign_extend(32'(s.in_sample[p]), 12);
        slot.ovr[p] = s.in_ovr[p];
      end
      for (int l = 0; l < M; l++) begin
        int p = lane_map[mode][l];
        if (s.in_valid) begin
          slot.sample[l] = slot.raw[p];
          slot.clip[l]   = slot.ovr[p] || slot.raw[p] == -2048 || slot.raw[p] == 2047;
        end else begin
          slot.sample[l] = 0;
          slot.clip[l]   = 0;
        end
      end
      slots[n] = slot;
      slot_commit[n] = bank[cur].id;
      capture_input(slot, s.frame_sync);

      // test-pattern checker on physical lanes, and clipped channels of a valid slot
      begin
        checker_hit_t hit;
        hit.slot = n + PATTERN_DELAY;
        hit.pattern = '0;
        hit.clip = '0;
        if (pattern_mode != 0 && prev_valid && s.in_valid) begin
          for (int p = 0; p < M; p++) begin
            bit [11:0] last = 12'(prev_raw[p]);
            bit [11:0] want;
            if (pattern_mode == 1) want = last + 12'd1;
            else want = {last[10:0], last[11] ^ last[5] ^ last[3] ^ last[0]};
            hit.pattern[p] = want != 12'(slot.raw[p]);
          end
        end
        if (hit.pattern != 0) checker_hits.push_back(hit);
        hit.slot = n + CLIP_DELAY;
        hit.pattern = '0;
        if (s.in_valid) for (int l = 0; l < M; l++) hit.clip[l] = slot.clip[l];
        if (hit.clip != 0) checker_hits.push_back(hit);
      end
      prev_valid = s.in_valid;
      for (int p = 0; p < M; p++) prev_raw[p] = slot.raw[p];
      for (int i = 0; i < checker_hits.size(); i++) begin
        checker_hit_t hit = checker_hits[i];
        if (hit.slot > n) continue;
        checker_hits.delete(i);
        i--;
        for (int p = 0; p < M; p++) begin
          if (hit.pattern[p]) begin
            pattern_err[p] = 1;
            if (pattern_count[p] < COUNT_MAX) pattern_count[p]++;
          end
          if (hit.clip[p]) begin
            ovr_status[p] = 1;
            if (ovr_count[p] < COUNT_MAX) ovr_count[p]++;
          end
        end
      end

      // beat of the previous slot, now that its successor is known
      if (n >= 1) make_beat(n - 1);
      if (slots.exists(n - 40)) slots.delete(n - 40);
    endfunction

    function void make_beat(longint n);
      tic_slot c = slots[n];
      tic_slot nb[3];
      expect_t out;
      int k_size;
      bit prev_ok;
      bit disc;
      longint y[3][M];

      nb[1] = c;
      nb[2] = slots[n+1];
      nb[0] = slots.exists(n - 1) ? slots[n-1] : null;
      out = '{default: 0};
      out.out_slot = n;
      if (!c.valid) begin
        beat[n] = out;
        take_tap(c, out);
        return;
      end
      k_size = (c.mode != 0) ? M / 2 : M;

      // every sample of the window is corrected with slot n's set
      for (int f = 0; f < 3; f++)
      for (int l = 0; l < M; l++) begin
        int x = (nb[f] == null) ? 0 : nb[f].sample[l];
        y[f][l] = offset_gain(x, c.coef.offset[l], c.coef.gain[l]);
      end
      for (int l = 0; l < M; l++) begin
        int group = l / k_size;
        int channel = l % k_size;
        longint taps[9];
        int z;
        for (int j = -4; j <= 4; j++) begin
          int position = channel + j;
          int frame = 1;
          if (position < 0) begin
            position += k_size;
            frame = 0;
          end else if (position >= k_size) begin
            position -= k_size;
            frame = 2;
          end
          taps[j+4] = y[frame][group*k_size+position];
        end
        z = skew_correct(taps, c.coef.skew[l], c.coef.esq[l]);
        out.tdata[l*16+:16] = 16'(z);
        out.tuser[l] = c.clip[l];
      end
      if (trace_file != 0) begin
        $fwrite(trace_file, "beat %0d %0d %0d", n, c.mode, c.coef.id);
        for (int f = 0; f < 3; f++)
        for (int l = 0; l < M; l++)
        $fwrite(trace_file, " %0d", (nb[f] == null) ? 0 : nb[f].sample[l]);
        for (int l = 0; l < M; l++)
        $fwrite(
            trace_file,
            " %0d %0d %0d %0d",
            c.coef.offset[l],
            c.coef.gain[l],
            c.coef.skew[l],
            c.coef.esq[l]
        );
        for (int l = 0; l < M; l++) begin
          bit signed [15:0] z = out.tdata[l*16+:16];
          $fwrite(trace_file, " %0d", z);
        end
        $fwrite(trace_file, "\n");
      end
      prev_ok = nb[0] != null && nb[0].valid && nb[0].mode == c.mode;
      disc = !prev_ok || !nb[2].valid || nb[2].mode != c.mode || c.unsettled;
      out.tuser[M] = disc;
      out.tuser[M+1] = disc;
      out.tvalid = 1;
      beat[n] = out;
      take_tap(c, out);
    endfunction

    // REGISTER READ
    function void read_register(bit [15:0] address, output bit [31:0] data, output bit error,
                                output bit known);
      int a = int'(address) & 'hFFFC;
      int l = (a & 'h7F) >> 2;
      data  = 0;
      error = 0;
      known = 1;
      if (is_cal_address(a)) begin
        cal_read(a, data, error);
        if (error) data = 0;
        return;
      end
      case (a)
        ADDR_ID: data = {16'h5443, 8'(M), 8'h10};
        ADDR_CTRL: data = {31'b0, freeze};
        ADDR_STATUS: begin
          data[0] = 1'(view_mode);
          data[1] = view_switch_pending;
          data[2] = view_apply_pending;
          data[3] = freeze && !view_event_busy;
          data[4] = view_event_busy;
          data[6:5] = view_cur;
          data[10:8] = view_free;
        end
        ADDR_MODE: data = {30'b0, mode_reg};
        ADDR_APPLY, ADDR_TRIM_MOVE: data = 0;
        ADDR_TRIM_CTRL: data = 32'(settle);
        ADDR_ERR: data = {26'b0, err};
        ADDR_IRQ_STATUS: data = {24'b0, irq_status};
        ADDR_IRQ_ENABLE: data = {24'b0, irq_enable};
        ADDR_PATTERN: data = 32'(pattern_mode);
        ADDR_PATTERN_ERR: data = 32'(pattern_err);
        ADDR_OVR_STATUS: data = 32'(ovr_status);
        default: begin
          if (l >= M || a < 'h0100 || a >= 'h0980 || (a >= 'h0300 && a < 'h0400)) begin
            error = 1;
          end else begin
            case (a & 'hFF80)
              BASE_PATTERN_COUNT: data = 32'(pattern_count[l]);
              BASE_OVR_COUNT: data = 32'(ovr_count[l]);
              BASE_MAP_SINGLE: data = 32'(lane_map[0][l]);
              BASE_MAP_DUAL: data = 32'(lane_map[1][l]);
              BASE_OFFSET_STAGE: data = 32'(stage.offset[l]);
              BASE_GAIN_STAGE: data = 32'(stage.gain[l]);
              BASE_SKEW_STAGE: data = 32'(stage.skew[l]);
              BASE_ESQ_STAGE: data = 32'(stage.esq[l]);
              BASE_OFFSET: data = 32'(view_work.offset[l]);
              BASE_GAIN: data = 32'(view_work.gain[l]);
              BASE_SKEW: data = 32'(view_work.skew[l]);
              BASE_ESQ: data = 32'(view_work.esq[l]);
              BASE_TRIM_STAGE: data = 32'(trim_stage[l]);
              BASE_TRIM_CODE: data = 32'(view_code[l]);
              BASE_TRIM_STEP: data = 32'(view_step[l]);
              default: error = 1;
            endcase
          end
        end
      endcase
      if (error) data = 0;
    endfunction

    // REGISTER WRITE
    // Response of a write: 0 accepted, 1 PSLVERR, 2 not specified (calibration plane fields)
    function int write_response(bit [15:0] address, bit [31:0] data, bit [3:0] strobes);
      int a = int'(address) & 'hFFFC;
      int l = (a & 'h7F) >> 2;
      if (strobes != 4'hF) return 1;
      if (is_cal_address(a)) return cal_write_response(a, data);
      case (a)
        ADDR_ID, ADDR_STATUS: return 1;
        ADDR_CTRL, ADDR_MODE: return 32'(data[31:2] != 0);
        ADDR_APPLY: return 32'((data & ~32'h107) != 0);
        ADDR_TRIM_CTRL: return 32'(data[31:3] != 0 || data[2:0] < 1 || data[2:0] > 5);
        ADDR_TRIM_MOVE: return 32'(data[31:1] != 0);
        ADDR_ERR: return 32'(data[31:6] != 0);
        ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE: return 32'(data[31:8] != 0);
        ADDR_PATTERN: return 32'(data[31:2] != 0 || data[1:0] == 3);
        ADDR_PATTERN_ERR, ADDR_OVR_STATUS: return 32'(M < 32 && (data >> M) != 0);
        default: begin
          if (l >= M || a < 'h0100 || a >= 'h0980 || (a >= 'h0300 && a < 'h0400)) return 1;
          case (a & 'hFF80)
            BASE_MAP_SINGLE: return 32'((data >> $clog2(M)) != 0 || mode == 0 || switch_pending);
            BASE_MAP_DUAL: return 32'((data >> $clog2(M)) != 0 || mode == 1 || switch_pending);
            BASE_OFFSET_STAGE: return 32'(int'(data) != sign_extend(data, 12));
            BASE_GAIN_STAGE: return 32'(int'(data) != sign_extend(data, 16));
            BASE_SKEW_STAGE:
            return 32'(int'(data) != sign_extend(
                data, 16
            ) || int'(data) > SKEW_LIMIT || int'(data) < -SKEW_LIMIT);
            BASE_TRIM_STAGE: return 32'(data[31:7] != 0);
            BASE_TRIM_STEP: return 32'(data[31:16] != 0 || data < STEP_LOWEST);
            default: return 1;
          endcase
        end
      endcase
    endfunction

    // A transfer completing at edge k is decided on the state after slot k - 1, so a commit on
    // slot k - 1 counts although a read at edge k does not show it yet. Its effects follow slot k.
    function write_decision_t decide_write(bit [31:0] data);
      write_decision_t decision;
      decision.apply_ok = !(apply_pending || (data[2] && (!freeze || event_busy)));
      decision.switch_ok = !(switch_pending || !map_is_permutation(int'(data[0])));
      decision.move_ok = freeze && !event_busy && !apply_pending;
      decision.capture_ok = !capture_running;
      return decision;
    endfunction

    // Write-one-to-clear registers lose only what was set before edge k, so an event of slot k
    // itself survives a clear that completes at edge k.
    function void clear_register(bit [15:0] address, bit [31:0] data);
      int a = int'(address) & 'hFFFC;
      case (a)
        ADDR_ERR: err &= ~data[5:0];
        ADDR_IRQ_STATUS: irq_status &= ~data[7:0];
        ADDR_PATTERN_ERR, ADDR_OVR_STATUS: begin
          for (int p = 0; p < M; p++)
          if (data[p]) begin
            if (a == ADDR_PATTERN_ERR) begin
              pattern_err[p]   = 0;
              pattern_count[p] = 0;
            end else begin
              ovr_status[p] = 0;
              ovr_count[p]  = 0;
            end
          end
        end
        default: ;
      endcase
    endfunction

    // A commit on slot k copies staging into the working set at edge k + 1, so it takes a staging
    // write that completes at edge k. Called before slot k is processed.
    function void write_staging(bit [15:0] address, bit [31:0] data);
      int a = int'(address) & 'hFFFC;
      int l = (a & 'h7F) >> 2;
      if (a < 'h0400 || a >= 'h0580 || l >= M) return;
      case (a & 'hFF80)
        BASE_OFFSET_STAGE: stage.offset[l] = int'(data);
        BASE_GAIN_STAGE:   stage.gain[l] = int'(data);
        default: begin
          stage.skew[l] = int'(data);
          stage.esq[l]  = skew_square_of(int'(data));
        end
      endcase
    endfunction

    // Effects of an accepted write completing at edge k (slot k is already processed)
    function void write_register(bit [15:0] address, bit [31:0] data, write_decision_t decision);
      int a = int'(address) & 'hFFFC;
      int l = (a & 'h7F) >> 2;
      if (verbose) $display("[MODEL] slot %0d: write %04h = %08h", last_slot, a, data);
      if (is_cal_address(a)) begin
        cal_write(a, data, decision);
        return;
      end
      case (a)
        ADDR_CTRL: begin
          freeze = data[0];
          if (data[1]) cal_pending = 1;
        end
        ADDR_MODE: begin
          mode_reg = data[1:0];
          if (!decision.switch_ok) err[ERR_SWITCH_REFUSED] = 1;
          else begin
            switch_pending = 1;
            view_switch_pending = 1;
            switch_target = int'(data[0]);
            switch_at_sync = data[1];
          end
        end
        ADDR_APPLY: begin
          if (data[2:0] != 0) begin
            if (!decision.apply_ok) begin
              err[ERR_APPLY_REFUSED] = 1;
              if (verbose) $display("[MODEL] slot %0d: apply refused", last_slot);
            end else begin
              apply_pending = 1;
              view_apply_pending = 1;
              apply_fields = data[2:0];
              apply_at_sync = data[8];
            end
          end
        end
        ADDR_TRIM_CTRL: settle = longint'(data[2:0]);
        ADDR_TRIM_MOVE: begin
          if (data[0]) begin
            // A switch or a calibration reset taken on slot k cancels a move accepted at edge k
            // before its strobe, as it does an automatic event, so the move reaches no context.
            if (!decision.move_ok) err[ERR_MOVE_REFUSED] = 1;
            else if (switch_next >= 0) switch_cancel(last_slot, "software move");
            else if (!(event_busy && event_cal && event_strobe_slot == last_slot))
              accept_move(last_slot);
          end
        end
        ADDR_ERR, ADDR_IRQ_STATUS, ADDR_PATTERN_ERR, ADDR_OVR_STATUS: ;
        ADDR_IRQ_ENABLE: irq_enable = data[7:0];
        ADDR_PATTERN: pattern_mode = int'(data[1:0]);
        default: begin
          case (a & 'hFF80)
            BASE_MAP_SINGLE: lane_map[0][l] = int'(data);
            BASE_MAP_DUAL: lane_map[1][l] = int'(data);
            BASE_OFFSET_STAGE, BASE_GAIN_STAGE, BASE_SKEW_STAGE: ;
            BASE_TRIM_STAGE: trim_stage[l] = int'(data);
            // A switch on slot k is seen from edge k + 1, so a step write at edge k goes to the
            // outgoing mode's context.
            BASE_TRIM_STEP: begin
              int m = (switch_next >= 0) ? switch_next : mode;
              step[m][l] = int'(data);
              if (view_mode == m) view_step[l] = int'(data);
            end
            default: ;
          endcase
        end
      endcase
    endfunction

    // EDGE INTERFACE
    // Prediction for the edge of sample s, from the state after the previous edge. Called once
    // per edge, before advance().
    function expect_t predict(pin_sample_t s);
      expect_t x = '{default: 0};
      longint  e = s.edge_count;
      x.known = seen_reset;
      for (int p = 0; p < M; p++) x.trim_code[p*TRIM_W+:TRIM_W] = 7'(CODE_RESET);
      if (!seen_reset || !s.rst_ni || s.rst_fell || in_reset || e <= slot0_edge) return x;
      x.slot = e - slot0_edge;
      x.out_slot = x.slot - PIPE_LATENCY;
      if (beat.exists(x.out_slot)) begin
        x.tvalid = beat[x.out_slot].tvalid;
        x.tdata  = beat[x.out_slot].tdata;
        x.tuser  = beat[x.out_slot].tuser;
        beat.delete(x.out_slot);
      end
      for (int p = 0; p < M; p++) x.trim_code[p*TRIM_W+:TRIM_W] = 7'(trim_out[p]);
      x.trim_update = update_next;
      x.irq = irq_q;
      x.pready = pready_next;
      x.complete = pready_next && s.psel && s.penable;
      if (x.complete && s.pwrite) begin
        int response = write_response(s.paddr, s.pwdata, s.pstrb);
        x.prdata_known = 1;
        x.prdata = 0;
        x.pslverr = response == 1;
        x.pslverr_known = response != 2;
      end else if (x.complete) begin
        // a read returns the state before its completion edge
        bit [31:0] d;
        bit error;
        bit known;
        read_register(s.paddr, d, error, known);
        x.prdata = d;
        x.pslverr = error;
        x.prdata_known = known && !error;
        x.pslverr_known = known || error;
      end
      return x;
    endfunction

    // Advance the state over the edge of sample s
    function void advance(pin_sample_t s, expect_t x);
      longint e = s.edge_count;
      write_decision_t decision;
      bit written;
      // A pulse between the previous edge and this one makes this edge r
      if (!s.rst_ni || s.rst_fell) begin
        if (!in_reset) reset_count++;
        seen_reset = 1;
        in_reset   = 1;
        hw_reset();
        if (!s.rst_ni) return;
      end
      if (!seen_reset) return;
      if (in_reset) begin
        in_reset   = 0;
        slot0_edge = e + 2;
      end
      if (e < slot0_edge) return;

      // A write whose response the specification leaves open takes the response seen
      decision = decide_write(s.pwdata);
      written  = x.complete && s.pwrite && (x.pslverr_known ? !x.pslverr : s.pslverr !== 1'b1);
      if (written && (int'(s.paddr) & 'hFFFC) == ADDR_SNAPSHOT && s.pwdata[0]) take_snapshot();
      pattern_err_before = pattern_err;
      if (written) begin
        clear_register(s.paddr, s.pwdata);
        write_staging(s.paddr, s.pwdata);
        // the checker compares slot k with the mode written at edge k
        if ((int'(s.paddr) & 'hFFFC) == ADDR_PATTERN) pattern_mode = int'(s.pwdata[1:0]);
      end
      if (pattern_irq_next) irq_status[IRQ_BIT_PATTERN] = 1;
      err |= err_set_next;
      irq_status |= irq_set_next;
      err_set_next = 0;
      irq_set_next = 0;
      plane_before_slot(e - slot0_edge);
      process_slot(e - slot0_edge, s);
      if (written) write_register(s.paddr, s.pwdata, decision);
      plane_after_slot(e - slot0_edge);
      pattern_irq_next = (pattern_err & ~pattern_err_before) != 0;

      pready_next = s.psel && s.penable && !x.pready;
      irq_q = |(irq_status & irq_enable);
    endfunction

    // CALIBRATION PLANE
    function void plane_reset();
      regs = cal_regs_reset();
      gen = 0;
      ref_change_next = 0;
      epoch = 0;
      loop_commit_pending = 0;
      event_kind = EVENT_SOFTWARE;
      event_group = 0;
      event_passes = 0;
      event_ref = 0;
      restart_clear();
      og_held_window = null;
      og_prev_window = null;
      og_held_waits = '{0, 0};
      og_prev_waits = '{0, 0};
      og_held_ran = '{0, 0};
      og_held_guarded = '{0, 0};
      og_restart_seen = 0;
      track_waits = '{0, 0};
      track_ran = '{0, 0};
      track_before_ran = '{0, 0};
      gen_changes = 0;
      for (int l = 0; l < M; l++) begin
        for (int lag = 0; lag < 3; lag++) snap_c[l][lag] = 0;
        snap_p[l] = 0;
        snap_a[l] = 0;
        snap_v[l] = 0;
        last_variance[l] = 0;
        acq_estimate[l] = 0;
      end
      for (int g = 0; g < 2; g++) begin
        qual_reasons[g] = 0;
        qual_pass[g] = 0;
      end
      for (int m = 0; m < 2; m++) begin
        for (int g = 0; g < 2; g++) seq_clear(m, g);
        loops_clear(m);
        for (int l = 0; l < M; l++) begin
          learner_clear(m, l);
          frac[m][l] = 0;
        end
      end
      acc_peak = 0;
      taps.delete();
      est_slots.delete();
      window = null;
      window_open = 0;
      windows.delete();
      write_backs.delete();
      event_window = null;
      clamp_count = 0;
      snap_valid = 0;
      capture_running = 0;
      capture_done = 0;
      capture_at_sync = 0;
      capture_source = 0;
      capture_arm_slot = 0;
      capture_first = -1;
      capture_done_edge = -1;
      land_next = -1;
      switch_next = -1;
      cal_next = -1;
      cal_clear_edge = '{-1000, -1000};
      stored_writes = 0;
      dropped_writes = 0;
      decisions = 0;
      loop_runs = 0;
      auto_accepted = 0;
      auto_dropped = 0;
      last_decision = null;
    endfunction

    function void seq_clear(int m, int g);
      seq[m][g].state = SEQ_SETTLE;
      seq[m][g].phase = PHASE_CLEAR;
      seq[m][g].clear_from = -1;
      seq[m][g].settled = 0;
      seq[m][g].passes = 0;
      seq[m][g].track_count = 0;
      seq[m][g].learn_count = 0;
      seq[m][g].wait_clear = 0;
      seq[m][g].track_settled = 0;
    endfunction

    function void loops_clear(int m);
      for (int g = 0; g < 2; g++) loop_count[m][g] = 0;
      for (int l = 0; l < M; l++) begin
        offset_frac[m][l] = 0;
        gain_frac[m][l]   = 0;
      end
    endfunction

    function void learner_clear(int m, int l);
      learner[m][l].state = LEARN_IDLE;
      learner[m][l].direction = 0;
      learner[m][l].x0 = 0;
      learner[m][l].count = 0;
      learner[m][l].last = 0;
      learner[m][l].trend = 0;
      learner[m][l].armed_trend = 0;
    endfunction

    function int k_of(int m);
      return (m != 0) ? M / 2 : M;
    endfunction

    function int groups_of(int m);
      return (m != 0) ? 2 : 1;
    endfunction

    function bit is_cal_address(int a);
      return a == ADDR_CAPTURE_CTRL || a >= 'h1000;
    endfunction

    // The beat of slot n as the plane and the capture buffer take it
    function void take_tap(tic_slot c, expect_t out);
      tic_tap t = new();
      t.n = c.n;
      t.valid = out.tvalid;
      t.disc = out.tuser[M];
      t.mode = c.mode;
      t.gen = c.gen;
      t.restart = c.restart;
      for (int l = 0; l < M; l++) begin
        t.z[l] = sign_extend(32'(out.tdata[l*16+:16]), 16);
        t.clip[l] = out.tuser[l];
      end
      taps[c.n] = t;
      if (capture_running && !capture_source && capture_first >= 0 && c.n >= capture_first &&
          c.n < capture_first + CAPTURE_FRAMES_MODEL) begin
        capture_data[int'(c.n-capture_first)] = out.tdata;
        capture_user[int'(c.n-capture_first)] = out.tuser;
      end
    endfunction

    function void capture_input(tic_slot slot, bit sync);
      int f;
      if (!capture_running) return;
      if (capture_first < 0 && slot.n >= capture_arm_slot && (!capture_at_sync || sync))
        capture_first = slot.n;
      if (capture_first < 0 || slot.n >= capture_first + CAPTURE_FRAMES_MODEL) return;
      f = int'(slot.n - capture_first);
      if (capture_source) begin
        capture_data[f] = '0;
        capture_user[f] = '0;
        for (int l = 0; l < M; l++) begin
          capture_data[f][l*16+:16] = 16'(16 * slot.sample[l]);
          capture_user[f][l] = slot.clip[l];
        end
      end
      if (f == int'(CAPTURE_FRAMES_MODEL) - 1) capture_done_edge = slot.n + CAPTURE_DONE_DELAY;
    endfunction

    function void take_snapshot();
      for (int l = 0; l < M; l++) begin
        for (int lag = 0; lag < 3; lag++) snap_c[l][lag] = com_c[l][lag];
        snap_p[l] = com_p[l];
        snap_a[l] = com_a[l];
        snap_v[l] = last_variance[l];
      end
      snap_valid = {com_valid[1], com_valid[0]};
    endfunction

    function void check_accumulator(longint value, string what, int l);
      if (value > acc_peak) acc_peak = value;
      if (value >= ACC_LIMIT || value < 0)
        model_error($sformatf("%s of lane %0d is %0d, outside 48 bits", what, l, value));
    endfunction

    // Restart: live and committed state of both groups cleared before the estimators take the slot
    function void restart_clear();
      for (int l = 0; l < M; l++) begin
        for (int lag = 0; lag < 3; lag++) begin
          live_c[l][lag] = 0;
          com_c[l][lag]  = 0;
        end
        live_p[l] = 0;
        live_a[l] = 0;
        com_p[l]  = 0;
        com_a[l]  = 0;
      end
      for (int g = 0; g < 2; g++) begin
        live_count[g] = 0;
        com_count[g]  = 0;
        com_valid[g]  = 0;
        qual_count[g] = 0;
        prev_pass[g]  = 0;
      end
    endfunction

    // Clears of C and the count that the sequencer asks for at a window start. They are due on the
    // state at the tap and act before the estimators take the window's first slot.
    function void sequencer_clears_due(tic_est_slot e);
      for (int g = 0; g < groups_of(e.mode); g++) begin
        if (seq[e.mode][g].state == SEQ_SETTLE || seq[e.mode][g].phase != PHASE_CLEAR) continue;
        if (e.n < seq[e.mode][g].clear_from) continue;
        e.clear[g] = 1;
      end
    endfunction

    // C and the count of a group, live and committed
    function void bank_clear(int m, int g);
      for (int c = 0; c < k_of(m); c++) begin
        int l = g * k_of(m) + c;
        for (int lag = 0; lag < 3; lag++) begin
          live_c[l][lag] = 0;
          com_c[l][lag]  = 0;
        end
      end
      live_count[g] = 0;
      com_count[g]  = 0;
    endfunction

    function void sequencer_clear(tic_est_slot e, int g);
      int m = e.mode;
      bank_clear(m, g);
      // A landing after the tap of this window start binds its clear to a later window, so that
      // request stays pending.
      if (seq[m][g].clear_from <= e.n) begin
        if (seq[m][g].state != SEQ_SETTLE && seq[m][g].phase == PHASE_CLEAR)
          seq[m][g].phase = PHASE_COLLECT;
        seq[m][g].wait_clear = 0;
      end
      if (verbose)
        $display("[MODEL] slot %0d: C of group %0d cleared for a pass or tracking", e.n, g);
    endfunction

    // Slot n taken into the plane at edge n + 16: windows, ungated sums and eligibility
    function void tap_slot(longint n);
      tic_tap t = taps[n];
      tic_tap prev = taps.exists(n - 1) ? taps[n-1] : null;
      tic_tap next = taps[n+1];
      tic_est_slot e = new();
      int k_size = k_of(t.mode);
      bit start = 0;

      // windows
      if (t.restart || !window_open || n == window.last + 1) start = 1;
      e.n = n;
      e.mode = t.mode;
      e.restart = t.restart;
      e.clear = '{0, 0};
      e.eligible = '{0, 0};
      if (start) begin
        window = new(n, regs);
        window.mode = t.mode;
        window_open = 1;
        sequencer_clears_due(e);

        // The bank mode holds for the whole window, even when the sequencer moves on before the
        // estimators take its later slots.
        for (int g = 0; g < groups_of(t.mode); g++) begin
          if (seq[t.mode][g].state == SEQ_TRACK) window.bank[g] = BANK_WINDOW;
          else if (seq[t.mode][g].state == SEQ_ACQUIRE && !window.cfg.recursive)
            window.bank[g] = BANK_BLOCK;
          else window.bank[g] = BANK_RECURSIVE;
        end
      end
      e.beta_k = window.cfg.beta_k;
      e.bank = window.bank;
      e.window_start = start;
      e.block_log2 = window.cfg.block_log2;
      e.z = t.z;

      // sample terms and window sums
      for (int g = 0; g < groups_of(t.mode); g++) begin
        bit clipped = 0;
        bit clip_near = 0;
        for (int c = 0; c < k_size; c++) begin
          int l = g * k_size + c;
          longint z = longint'(t.z[l]);
          longint q = z * z;
          for (int lag = 1; lag <= 3; lag++) begin
            longint other;
            if (c >= lag) other = longint'(t.z[l-lag]);
            else other = (prev == null) ? 0 : longint'(prev.z[g*k_size+c-lag+k_size]);
            e.u[l][lag-1] = (z - other) * (z - other);
          end
          window.sum_c1[g] += e.u[l][0];
          window.sum_c2[g] += e.u[l][1];
          window.sum_p[g] += q;
          window.sum_z[l] += z;
          window.sum_zz[l] += q;
          if (t.clip[l]) clipped = 1;
          if (t.clip[l] || next.clip[l] || (prev != null && prev.clip[l])) clip_near = 1;
        end
        if (clipped) window.clips[g]++;
        e.eligible[g] = t.valid && !t.disc && !clip_near;
        if (e.eligible[g]) begin
          window.eligible[g]++;
          for (int c = 0; c < k_size; c++) begin
            int l = g * k_size + c;
            window.gated_z[l] += longint'(t.z[l]);
            window.gated_zz[l] += longint'(t.z[l]) * longint'(t.z[l]);
          end
        end
      end
      est_slots.push_back(e);

      if (n == window.last) begin
        window.gen   = t.gen;
        window.ended = 1;
        windows.push_back(window);
      end
      if (taps.exists(n - 2)) taps.delete(n - 2);
    endfunction

    // Slot n taken by the estimators at edge n + 48, after the decision of the window that ends on
    // slot n - 1: restart clear, sequencer clear, then the update
    function void estimator_take(tic_est_slot e);
      int k_size = k_of(e.mode);
      int k = e.beta_k;
      if (e.restart) begin
        restart_clear();
        og_restart_seen = 1;
      end
      for (int g = 0; g < groups_of(e.mode); g++) begin
        if (e.clear[g]) sequencer_clear(e, g);
        else if (e.window_start && e.bank[g] == BANK_WINDOW) bank_clear(e.mode, g);
      end
      for (int g = 0; g < groups_of(e.mode); g++) begin
        bank_mode_e bank = e.bank[g];
        if (!e.eligible[g]) continue;
        for (int c = 0; c < k_size; c++) begin
          int l = g * k_size + c;
          longint z = longint'(e.z[l]);
          live_p[l] = recursion_unsigned(live_p[l], z * z, k);
          live_a[l] = recursion_signed(live_a[l], z, k);
          check_accumulator(live_p[l], "P", l);
          for (int lag = 0; lag < 3; lag++) begin
            if (bank == BANK_RECURSIVE)
              live_c[l][lag] = recursion_unsigned(live_c[l][lag], e.u[l][lag], k);
            else if (bank == BANK_WINDOW || live_count[g] < (64'sd1 <<< e.block_log2))
              live_c[l][lag] += e.u[l][lag];
            check_accumulator(live_c[l][lag], $sformatf("C_%0d", lag + 1), l);
          end
        end
        if (live_count[g] < ELIGIBLE_MAX) live_count[g]++;
      end
    endfunction

    // Decision at edge E + 48: qualification, commit or restore, loops, solver and tracker
    function void decide_window(tic_window w);
      int k_size = k_of(w.mode);
      bit present = w.gen == gen;
      bit run = w.cfg.enable && !freeze && present;
      bit track_waited[2];
      decisions++;
      last_decision = w;
      for (int g = 0; g < groups_of(w.mode); g++) begin
        w.reasons[g] = qualify(w, g, k_size);
        w.passed[g] = w.reasons[g] == 0;
        w.decided[g] = 1;
        qual_reasons[g] = w.reasons[g];
        qual_pass[g] = w.passed[g];
        if (w.passed[g] && qual_count[g] < COUNT_MAX) qual_count[g]++;
        if (!w.passed[g] && prev_pass[g]) irq_status[IRQ_BIT_QUAL_LOSS0+g] = 1;
        prev_pass[g] = w.passed[g];
        for (int c = 0; c < k_size; c++) begin
          int l = g * k_size + c;
          last_variance[l] = w.variance[l];
          for (int lag = 0; lag < 3; lag++) begin
            if (w.passed[g]) com_c[l][lag] = live_c[l][lag];
            else live_c[l][lag] = com_c[l][lag];
          end
          if (w.passed[g]) begin
            com_p[l] = live_p[l];
            com_a[l] = live_a[l];
          end else begin
            live_p[l] = com_p[l];
            live_a[l] = com_a[l];
          end
        end
        if (w.passed[g]) begin
          com_count[g] = live_count[g];
          com_valid[g] = 1;
        end else live_count[g] = com_count[g];
        if (verbose)
          $display(
              "[MODEL] window %0d..%0d group %0d: reasons %b, count %0d, SC1 %0d SC2 %0d SP %0d clips %0d",
              w.first,
              w.last,
              g,
              w.reasons[g],
              com_count[g],
              w.sum_c1[g],
              w.sum_c2[g],
              w.sum_p[g],
              w.clips[g]
          );
      end

      w.read_epoch = epoch;
      for (int g = 0; g < 2; g++) begin
        og_prev_waits[g] = og_held_waits[g] && og_held_guarded[g] && !og_restart_seen;
        og_held_guarded[g] = og_held_ran[g] && !og_restart_seen;
        og_held_waits[g] = 0;
        og_held_ran[g] = 0;
      end
      og_restart_seen = 0;
      og_prev_window = og_held_window;
      og_held_window = w;
      for (int g = 0; g < groups_of(w.mode); g++) begin
        w.loops_ran[g] = w.passed[g] && run && w.eligible[g] > 0;
        if (w.loops_ran[g]) begin
          loop_runs++;
          if (!og_late(w, g)) offset_gain_loops(w, w, g);
          else if (og_prev_waits[g]) offset_gain_loops(w, og_prev_window, g);
          og_held_waits[g] = og_late(w, g);
          og_held_ran[g] = 1;
          if (loop_count[w.mode][g] < LOOP_COUNT_MAX) loop_count[w.mode][g]++;
        end
      end
      // A window waits for the tracker's next read point, which takes it only when the tracker
      // ran on the group at the decision before it too, and the generation has not changed since
      // that run.
      for (int g = 0; g < 2; g++) begin
        track_waited[g] = track_waits[g] && track_before_ran[g] &&
            track_before_gens[g] == gen_changes;
        track_before_ran[g] = track_ran[g];
        track_before_gens[g] = track_ran_gens[g];
        track_waits[g] = 0;
        track_ran[g] = 0;
      end
      if (!w.cfg.enable || freeze) return;

      // sequence of the window's mode
      for (int g = 0; g < groups_of(w.mode); g++) begin
        case (seq[w.mode][g].state)
          SEQ_SETTLE: begin
            if (w.loops_ran[g]) begin
              seq[w.mode][g].settled++;
              if (seq[w.mode][g].settled >= w.cfg.acq_settled) begin
                seq[w.mode][g].state = SEQ_ACQUIRE;
                seq[w.mode][g].phase = PHASE_CLEAR;
                seq[w.mode][g].clear_from = -1;
                seq[w.mode][g].passes = 0;
              end
            end
          end
          SEQ_ACQUIRE: begin
            if (seq[w.mode][g].phase == PHASE_COLLECT && w.passed[g] &&
                com_count[g] >= (64'sd1 <<< w.cfg.block_log2)) begin
              if (!present || !solve_pass(w, g)) begin
                seq[w.mode][g].phase = PHASE_CLEAR;
                seq[w.mode][g].clear_from = -1;
              end
            end
          end
          default: begin
            if (w.loops_ran[g] && !seq[w.mode][g].wait_clear &&
                com_count[g] >= (64'sd1 <<< (w.cfg.window_log2 - 1)))
              track_update(w, g, track_waited[g]);
          end
        endcase
      end
    endfunction

    // Loop shift max(S, min(l, OG_RAMP)) of a loop with shift S at this window's loop count
    function int og_loop_shift(tic_window w, int g, int loop_shift);
      longint count = longint'(loop_count[w.mode][g]) + 1;
      int level = bitlen(count) - 1;
      int ramp = (level < w.cfg.og_ramp) ? level : w.cfg.og_ramp;
      return (loop_shift > ramp) ? loop_shift : ramp;
    endfunction

    // From loop gains of 2^-4 on, the loops of a group take the window decided before this one,
    // and only when the loops ran on that window and on the one before it, so a window next to
    // one that fails is never taken.
    function bit og_late(tic_window w, int g);
      return og_loop_shift(w, g, w.cfg.offset_shift) >= 4 && og_loop_shift(w, g, w.cfg.gain_shift) >= 4;
    endfunction

    // Offset and gain loops of one group on the window sums of taken, written back from E + 160 of
    // the decided window w
    function void offset_gain_loops(tic_window w, tic_window taken, int g);
      int k_size = k_of(w.mode);
      int kappa = $clog2(k_size);
      int scale = 16 - bitlen(taken.eligible[g] - 1);
      longint count = longint'(loop_count[w.mode][g]) + 1;
      int level = bitlen(count) - 1;
      int ramp = (level < w.cfg.og_ramp) ? level : w.cfg.og_ramp;
      longint below = ((count - (64'sd1 <<< level)) <<< 8) >>> level;  // F, 8 bits below the lead
      int offset_shift = (w.cfg.offset_shift > ramp) ? w.cfg.offset_shift : ramp;
      int gain_shift = (w.cfg.gain_shift > ramp) ? w.cfg.gain_shift : ramp;
      bit falling = level < w.cfg.og_ramp;
      longint offset_scale = (falling && w.cfg.offset_shift <= level) ? 512 - below : 512;
      longint gain_scale = (falling && w.cfg.gain_shift <= level) ? 512 - below : 512;
      longint mean[M];
      longint power[M];
      longint sum_mean = 0;
      longint sum_power = 0;
      longint sum_o = 0;
      longint sum_g = 0;
      longint mean_power;
      longint largest = 0;
      int h;
      for (int c = 0; c < k_size; c++) begin
        int l = g * k_size + c;
        mean[l]  = taken.gated_z[l] <<< scale;
        power[l] = taken.gated_zz[l] <<< scale;
        sum_mean += mean[l];
        sum_power += power[l];
        sum_o += longint'(work[mode].offset[l]);
        sum_g += longint'(work[mode].gain[l]);
      end
      mean_power = sum_power >> kappa;

      // The gain loop of the group is lowered until no step exceeds 2^27
      for (int c = 0; c < k_size; c++) begin
        longint f = power[g*k_size+c] - mean_power;
        if (f < 0) f = -f;
        if (f > largest) largest = f;
      end
      h = bitlen(mean_power) - 1 + gain_shift;
      if (bitlen(largest) + 6 > h) h = bitlen(largest) + 6;
      h -= 33;
      for (int c = 0; c < k_size; c++) begin
        int l = g * k_size + c;
        longint deviation = mean[l] - (sum_mean >>> kappa);
        longint step_o = ((deviation * offset_scale) >>> (offset_shift + 9)) -
            (sum_o <<< (12 - kappa));
        longint x = clamp_long(
            (longint'(work[mode].offset[l]) <<< 16) + longint'(offset_frac[mode][l]) + step_o,
            -(64'sd2048 <<< 16),
            64'sd2047 <<< 16
        );
        longint offset_next = (x + 64'sd32768) >>> 16;
        longint gain_next = longint'(work[mode].gain[l]);
        longint gain_fraction = longint'(gain_frac[mode][l]);
        schedule_write(w, w.last + WRITE_EDGE + longint'(l), l, 0, int'(offset_next), 1,
                       int'(x - (offset_next <<< 16)));
        if (mean_power != 0) begin
          longint f = (power[l] - mean_power) * gain_scale;
          longint q = (h >= -9) ? (f >>> (h + 9)) : (f <<< (-(h + 9)));
          longint step_g = clamp_long(
              -q - (sum_g <<< (12 - kappa)), -(64'sd1 <<< 33), 64'sd1 <<< 33
          );
          longint y = clamp_long(
              (gain_next <<< 16) + gain_fraction + step_g, -(64'sd32768 <<< 16), 64'sd32767 <<< 16
          );
          gain_next = (y + 64'sd32768) >>> 16;
          schedule_write(w, w.last + WRITE_EDGE + longint'(M) + longint'(l), l, 1, int'(gain_next),
                         1, int'(y - (gain_next <<< 16)));
        end else begin
          schedule_write(w, w.last + WRITE_EDGE + longint'(M) + longint'(l), l, 1, int'(gain_next),
                         0, 0);
        end
      end
      if (verbose)
        $display(
            "[MODEL] window %0d..%0d group %0d: loops on N %0d, count %0d, shifts %0d/%0d, scales %0d/%0d",
            w.first,
            w.last,
            g,
            w.eligible[g],
            loop_count[w.mode][g],
            offset_shift,
            gain_shift,
            offset_scale,
            gain_scale
        );
    endfunction

    function void schedule_write(tic_window w, longint at, int l, int field, int value,
                                 bit has_frac, int fraction);
      write_back_t wb;
      wb.edge_count = at;
      wb.lane = l;
      wb.field = field;
      wb.value = value;
      wb.has_frac = has_frac;
      wb.frac = fraction;
      wb.mode = w.mode;
      wb.epoch = w.read_epoch;
      write_backs.push_back(wb);
      w.presented = 1;
    endfunction

    // Acquisition pass of one group: solve and split at the read point
    function bit solve_pass(tic_window w, int g);
      int k_size = k_of(w.mode);
      int ref_channel = w.cfg.est_ref % k_size;
      longint c1[];
      longint estimate[];
      longint noise;
      int clamps;
      c1 = new[k_size];
      for (int c = 0; c < k_size; c++) c1[c] = com_c[g*k_size+c][0];
      noise = 2 * w.cfg.sigma2 * (w.cfg.recursive ? 64'sd65536 : (64'sd1 <<< w.cfg.block_log2));
      if (!solve_group(c1, k_size, ref_channel, noise, estimate, clamps)) begin
        if (verbose) $display("[MODEL] window %0d: group %0d pass has B = 0", w.last, g);
        w.solve_clamps[g] = clamps;
        return 0;
      end
      w.solved[g] = 1;
      w.solve_clamps[g] = clamps;
      for (int c = 0; c < k_size; c++) begin
        int l = g * k_size + c;
        longint t = longint'(work[mode].skew[l]) + estimate[c];
        longint step_size = longint'(step[mode][l]);
        longint moved = sign_of(t) * (((t < 0 ? -t : t) + step_size / 2) / step_size);
        longint code_next = longint'(code[mode][l]) + moved;
        longint held;
        w.solve_estimate[l] = estimate[c];
        w.solve_code[l] = code[mode][l];
        w.solve_total[l] = t;
        if (c == ref_channel) continue;
        if (code_next < 0 || code_next > 127) begin
          w.solve_rail[g] = 1;
          w.solve_range[g] = 1;
          code_next = clamp_long(code_next, 0, 127);
        end
        held = t - (code_next - longint'(code[mode][l])) * step_size;
        if (held > longint'(SKEW_LIMIT) || held < -longint'(SKEW_LIMIT)) w.solve_range[g] = 1;
        w.solve_code[l] = int'(code_next);
      end
      if (verbose) $display("[MODEL] window %0d: group %0d pass solved", w.last, g);
      return 1;
    endfunction

    // Tracker run of one group, and the step learners at its read point. From a gain shift of
    // TRACK_LATE_SHIFT on, the run keeps y of its own window and updates from the y that the
    // group's last run kept, when that window waited for this one.
    function void track_update(tic_window w, int g, bit waited);
      int k_size = k_of(w.mode);
      int ref_lane = g * k_size + w.cfg.est_ref % k_size;
      longint c[3][];
      longint p[];
      int skew[];
      int fraction[];
      int skew_next[];
      int frac_next[];
      wide_t y[];
      wide_t used[];
      bit measured;
      bit update;
      int shift;
      int block_windows = w.cfg.block_log2 - w.cfg.window_log2;
      longint count;
      int log_count = 0;

      // The count starts as though one acquisition block of 2^j windows had been averaged
      if (block_windows < 0) block_windows = 0;
      count = longint'(seq[w.mode][g].track_count) + (64'sd1 <<< block_windows);
      while (count >> (log_count + 1) != 0) log_count++;
      shift = w.cfg.track_init + log_count;
      if (shift > w.cfg.track_floor) shift = w.cfg.track_floor;
      for (int lag = 0; lag < 3; lag++) c[lag] = new[k_size];
      p = new[k_size];
      skew = new[k_size];
      fraction = new[k_size];
      for (int ch = 0; ch < k_size; ch++) begin
        int l = g * k_size + ch;
        for (int lag = 0; lag < 3; lag++) c[lag][ch] = com_c[l][lag];
        p[ch] = w.gated_zz[l];
        skew[ch] = work[mode].skew[l];
        fraction[ch] = frac[mode][l];
      end
      measured = track_measure(c, p, k_size, w.cfg.weight[w.mode], y);
      if (shift >= TRACK_LATE_SHIFT) begin
        update = waited;
        used = track_kept[g];
        track_kept[g] = y;
        track_waits[g] = measured;
      end else begin
        update = measured;
        used   = y;
      end
      w.tracker_ran[g] = 1;
      w.tracker_took[g] = update;
      track_ran[g] = 1;
      track_ran_gens[g] = gen_changes;
      seq[w.mode][g].track_settled = shift == w.cfg.track_floor;
      if (update) begin
        track_apply(used, k_size, w.cfg.filter[w.mode], shift, skew, fraction, skew_next,
                    frac_next);
        for (int ch = 0; ch < k_size; ch++) begin
          int l = g * k_size + ch;
          schedule_write(w, w.last + WRITE_EDGE + 2 * longint'(M) + longint'(l), l, 2,
                         skew_next[ch], 1, frac_next[ch]);
        end
      end
      if (seq[w.mode][g].track_count < COUNT_MAX) seq[w.mode][g].track_count++;
      if (learn_log) begin
        string line = "";
        for (int ch = 0; ch < k_size; ch++) line = {line, $sformatf(" %0d", skew[ch])};
        $display("LEARN_TRACK %0d g %0d shift %0d d%s", w.last, g, shift, line);
      end

      // step learning on d(m) - d(ref) at the read point
      for (int ch = 0; ch < k_size; ch++) begin
        int l = g * k_size + ch;
        longint v = longint'(work[mode].skew[l]) - longint'(work[mode].skew[ref_lane]);
        if (learner[mode][l].state != LEARN_COUNTING) continue;
        learner[mode][l].count++;
        if (learner[mode][l].count >= w.cfg.learn_period) begin
          longint observed = v - learner[mode][l].x0 - learner[mode][l].armed_trend;
          longint next = longint'(step[mode][l]) -
              longint'(learner[mode][l].direction) * (observed >>> w.cfg.learn_shift);
          step[mode][l] =
              int'(clamp_long(next, longint'(LEARN_STEP_MIN), longint'(LEARN_STEP_MAX)));
          learner[mode][l].state = LEARN_IDLE;
          if (verbose)
            $display(
                "[MODEL] window %0d: lane %0d learned step %0d (observed %0d)",
                w.last,
                l,
                step[mode][l],
                observed
            );
        end
      end
      seq[w.mode][g].learn_count++;
      if (seq[w.mode][g].learn_count >= w.cfg.learn_period) begin
        seq[w.mode][g].learn_count = 0;
        for (int ch = 0; ch < k_size; ch++) begin
          int l = g * k_size + ch;
          longint v = longint'(work[mode].skew[l]) - longint'(work[mode].skew[ref_lane]);
          learner[mode][l].trend = v - learner[mode][l].last;
          learner[mode][l].last  = v;
        end
      end
    endfunction

    // Write-back through the working-set port, stored at edge t. FREEZE as it stands after edge
    // t - 1 stops it, so a write-back already scheduled is lost when freeze comes on.
    function void write_back(write_back_t wb);
      // Fractions are kept when their value is presented, even if the port drops the write. A
      // fraction is stored one edge before its write, so a calibration reset clear at that edge or
      // at this one leaves it cleared.
      bit cleared = cal_clear_edge[wb.mode] >= wb.edge_count - 1;
      if (wb.has_frac && !cleared) begin
        case (wb.field)
          0: offset_frac[wb.mode][wb.lane] = wb.frac;
          1: gain_frac[wb.mode][wb.lane] = wb.frac;
          default: frac[wb.mode][wb.lane] = wb.frac;
        endcase
      end
      if (wb.epoch != epoch || wb.mode != mode || freeze) begin
        dropped_writes++;
        return;
      end
      stored_writes++;
      case (wb.field)
        0: work[mode].offset[wb.lane] = wb.value;
        1: work[mode].gain[wb.lane] = wb.value;
        default: begin
          work[mode].skew[wb.lane] = wb.value;
          work[mode].esq[wb.lane]  = skew_square_of(wb.value);
        end
      endcase
    endfunction

    // Event request at edge E + CAL_EVENT, on the state after the previous slot
    function void event_request(tic_window w);
      int k_size = k_of(w.mode);
      for (int g = 0; g < groups_of(w.mode); g++) begin
        clamp_count = (clamp_count + w.solve_clamps[g] > COUNT_MAX) ? COUNT_MAX :
            clamp_count + w.solve_clamps[g];
        if (!w.solved[g]) continue;
        for (int c = 0; c < k_size; c++) acq_estimate[g*k_size+c] = w.solve_estimate[g*k_size+c];
        if (w.solve_range[g]) irq_status[IRQ_BIT_EST_RANGE] = 1;
        if (w.solve_rail[g]) irq_status[IRQ_BIT_TRIM_RAIL] = 1;
      end
      if (w.solved[0]) begin
        w.request_acquire = 1;
        w.request_group   = 0;
        if (w.solved[1]) repeat_pass(w.mode, 1);
      end else if (w.solved[1]) begin
        w.request_acquire = 1;
        w.request_group   = 1;
      end else w.request_track = w.tracker_ran[0] || w.tracker_ran[1];
      w.accept_ok = !freeze && w.cfg.enable && !event_busy && !apply_pending && !cal_pending &&
          w.gen == gen;
      foreach (w.request_skew[l]) w.request_skew[l] = work[mode].skew[l];
      event_window = w;

      // The loop commit requested at edge k is first considered for slot k itself. A late run
      // with no window waiting presents nothing, so it requests no commit.
      if (w.presented) loop_commit_pending = 1;
    endfunction

    function void repeat_pass(int m, int g);
      if (seq[m][g].state != SEQ_ACQUIRE) return;
      seq[m][g].phase = PHASE_CLEAR;
      seq[m][g].clear_from = -1;
    endfunction

    // Acceptance of the request of edge k, decided on the state after slot k - 1 and taking
    // effect after slot k, as for a software move. Unlike a move it is no transfer but a decision
    // of slot k, so STATUS shows it first to a read that completes at edge k + 2.
    function void event_accept(longint k);
      tic_window w = event_window;
      int k_size = k_of(w.mode);
      bit mask[M];
      int codes[M];
      int skews[M];
      int m = (switch_next >= 0) ? switch_next : mode;  // running mode after slot k - 1
      event_window = null;
      foreach (mask[l]) begin
        mask[l]  = 0;
        codes[l] = code[m][l];
        skews[l] = 0;
      end
      if (w.request_acquire) begin
        int g = w.request_group;
        for (int c = 0; c < k_size; c++) begin
          int l = g * k_size + c;
          if (c == w.cfg.est_ref % k_size) continue;
          // The held pair takes the code and the step at the request, as every event does, so a
          // step written after the read point counts here but not in the split.
          mask[l]  = 1;
          codes[l] = w.solve_code[l];
          skews[l] = clamp_skew(w.solve_total[l] -
                                (longint'(codes[l]) - longint'(code[m][l])) * longint'(step[m][l]));
        end
        if (!w.accept_ok) begin
          repeat_pass(w.mode, g);
          drop_auto(k, "acquisition");
          return;
        end
        if (switch_next >= 0) begin
          repeat_pass(w.mode, g);
          switch_cancel(k, "acquisition");
          return;
        end
        seq[w.mode][g].phase = PHASE_LANDING;
        accept_auto(k, w, EVENT_ACQUIRE, mask, codes, skews);
      end else if (w.request_track) begin
        bit any = 0;
        for (int g = 0; g < groups_of(w.mode); g++) begin
          if (!w.tracker_ran[g]) continue;
          for (int c = 0; c < k_size; c++) begin
            int l = g * k_size + c;
            int d = w.request_skew[l];
            int direction = (d > 0) ? 1 : -1;
            if (c == w.cfg.est_ref % k_size) continue;
            if (d <= w.cfg.threshold && d >= -w.cfg.threshold) continue;
            if (code[m][l] + direction > 127 || code[m][l] + direction < 0) begin
              irq_status[IRQ_BIT_TRIM_RAIL] = 1;
              continue;
            end
            mask[l] = 1;
            any = 1;
            codes[l] = code[m][l] + direction;
            skews[l] = clamp_skew(longint'(d) - longint'(direction) * longint'(step[m][l]));
          end
        end
        if (!any) return;
        if (!w.accept_ok) begin
          drop_auto(k, "tracking");
          return;
        end
        if (switch_next >= 0) begin
          switch_cancel(k, "tracking");
          return;
        end
        accept_auto(k, w, EVENT_TRACK, mask, codes, skews);
      end
    endfunction

    // A switch taken on slot k meets the event accepted at edge k. It cancels the event as a busy
    // one whose strobe has not gone out, so nothing of the outgoing mode's event reaches the new mode.
    function void switch_cancel(longint k, string what);
      err_set_next[ERR_MOVE_REFUSED] = 1;
      if (verbose)
        $display("[MODEL] slot %0d: %s event cancelled by the switch on its slot", k, what);
    endfunction

    function void drop_auto(longint k, string what);
      err[ERR_AUTO_DROPPED] = 1;
      auto_dropped++;
      if (verbose) $display("[MODEL] slot %0d: %s event dropped", k, what);
    endfunction

    function void accept_auto(longint k, tic_window w, event_kind_e kind, bit mask[M], int codes[M],
                              int skews[M]);
      event_busy = 1;
      event_cal = 0;
      event_strobed = 0;
      event_accept_slot = k;
      event_kind = kind;
      event_group = w.request_group;
      epoch++;
      auto_accepted++;
      for (int l = 0; l < M; l++) begin
        event_mask[l] = mask[l];
        event_code[l] = codes[l];
        if (!mask[l]) continue;
        event_skew[l] = skews[l];
        event_esq[l]  = skew_square_of(skews[l]);
        if (learn_log)
          $display(
              "LEARN_EVENT %0d kind %0d lane %0d code %0d new %0d d %0d held %0d step %0d est %0d",
              k,
              kind == EVENT_ACQUIRE ? 0 : 1,
              l,
              code[mode][l],
              codes[l],
              w.request_skew[l],
              skews[l],
              step[mode][l],
              w.solve_estimate[l]
          );
        if (learner[mode][l].state != LEARN_IDLE) learner[mode][l].state = LEARN_IDLE;
        else if (kind == EVENT_TRACK) begin
          longint trend = learner[mode][l].trend;
          if (seq[mode][l/k_of(mode)].track_settled &&
              (trend < 0 ? -trend : trend) <= longint'(step[mode][l]) >>> 3) begin
            learner[mode][l].state = LEARN_ARMED;
            learner[mode][l].direction = codes[l] - code[mode][l];
            learner[mode][l].armed_trend = trend;
          end
        end
      end
      event_passes = w.cfg.acq_passes;
      event_ref = w.cfg.est_ref;
      if (verbose)
        $display(
            "[MODEL] slot %0d: %s event accepted",
            k,
            kind == EVENT_ACQUIRE ? "acquisition" : "tracking"
        );
    endfunction

    // Decisions of slot t - 1 that reach the sequencer at edge t
    function void slot_followups(longint t);
      if (land_next >= 0) begin
        int m = land_next_mode;
        if (land_next_kind == EVENT_ACQUIRE) begin
          int g = land_next_group;
          if (seq[m][g].state == SEQ_ACQUIRE && seq[m][g].phase == PHASE_LANDING) begin
            seq[m][g].passes++;
            seq[m][g].phase = PHASE_CLEAR;
            seq[m][g].clear_from = land_next;
            if (seq[m][g].passes >= event_passes) begin
              seq[m][g].state = SEQ_TRACK;
              seq[m][g].wait_clear = 1;
              seq[m][g].track_count = 0;
              seq[m][g].learn_count = 0;
              for (int c = 0; c < k_of(m); c++) learner_clear(m, g * k_of(m) + c);
              irq_status[IRQ_BIT_ACQ_DONE] = 1;
            end
          end
        end else begin
          // A tracking landing keeps C, because its compensation lands on the same frame
          for (int l = 0; l < M; l++) begin
            int ref_lane = (l / k_of(m)) * k_of(m) + event_ref % k_of(m);
            if (learner[m][l].state != LEARN_ARMED) continue;
            learner[m][l].state = LEARN_COUNTING;
            learner[m][l].count = 0;
            learner[m][l].x0 = longint'(work[m].skew[l]) - longint'(work[m].skew[ref_lane]);
          end
        end
        land_next = -1;
      end
      if (switch_next >= 0) begin
        for (int g = 0; g < 2; g++)
        if (seq[switch_next][g].state == SEQ_ACQUIRE && seq[switch_next][g].phase == PHASE_LANDING)
          repeat_pass(switch_next, g);
        for (int m = 0; m < 2; m++) for (int l = 0; l < M; l++) learner[m][l].state = LEARN_IDLE;
        for (int m = 0; m < 2; m++) for (int g = 0; g < 2; g++) seq[m][g].track_settled = 0;
        switch_next = -1;
      end
      if (cal_next >= 0) begin
        cal_clear_edge[cal_next] = t;
        for (int g = 0; g < 2; g++) seq_clear(cal_next, g);
        loops_clear(cal_next);
        for (int l = 0; l < M; l++) begin
          learner_clear(cal_next, l);
          frac[cal_next][l] = 0;
        end
        cal_next = -1;
      end
      if (capture_running && capture_done_edge == t) begin
        capture_running = 0;
        capture_done = 1;
        irq_status[IRQ_BIT_CAPTURE_DONE] = 1;
      end
    endfunction

    // Plane work at edge t before slot t is decided
    function void plane_before_slot(longint t);
      slot_followups(t);
      while (est_slots.size() > 0 && est_slots[0].n + ESTIMATOR_EDGE <= t) begin
        estimator_take(est_slots.pop_front());
      end
      foreach (windows[i]) begin
        if (windows[i].last + DECIDE_EDGE == t) decide_window(windows[i]);
      end
      for (int i = 0; i < write_backs.size(); i++) begin
        if (write_backs[i].edge_count > t) continue;
        write_back(write_backs[i]);
        write_backs.delete(i);
        i--;
      end
      while (windows.size() > 0 && windows[0].last + EVENT_EDGE <= t) begin
        if (windows[0].last + EVENT_EDGE == t) event_request(windows[0]);
        void'(windows.pop_front());
      end
    endfunction

    // Plane work at edge t after slot t and the register writes of edge t
    function void plane_after_slot(longint t);
      if (event_window != null) event_accept(t);
      if (taps.exists(t - TAP_DELAY) && taps.exists(t - TAP_DELAY + 1)) tap_slot(t - TAP_DELAY);
    endfunction

    // CALIBRATION REGISTERS
    function int cal_write_response(int a, bit [31:0] data);
      int l = (a & 'hFF) >> 2;
      case (a)
        ADDR_CAPTURE_CTRL: begin
          if ((data & ~32'h107) != 0) return 1;
          return data[8] ? 2 : 0;
        end
        ADDR_EST_CTRL:
        return 32'((data & ~32'h011F_1F3F) != 0 || data[5:1] < 4 || data[5:1] > 20 ||
                   data[12:8] < 4 || data[12:8] > 16 || int'(data[20:16]) >= M);
        ADDR_EST_WINDOW: return 32'(data[31:5] != 0 || data[4:0] < 8 || data[4:0] > 16);
        ADDR_EST_SIGMA2, ADDR_QUAL_POWER: return 0;
        ADDR_QUAL_BW_LO, ADDR_QUAL_BW_HI, ADDR_QUAL_LAG, ADDR_QUAL_CLIP, ADDR_QUAL_VAR,
            ADDR_QUAL_SPREAD:
        return 32'(data[31:16] != 0);
        ADDR_TRACK_GAIN: return 32'((data & ~32'h1F1F) != 0 || data[12:8] < data[4:0]);
        ADDR_OG_GAIN: return 32'((data & ~32'h000F_0F0F) != 0 || data[3:0] == 0 || data[11:8] == 0);
        ADDR_ACQ_PASSES: return 32'(data[31:4] != 0 || data[3:0] == 0);
        ADDR_ACQ_SETTLED, ADDR_LEARN_SHIFT:
        return 32'((data >> ((a == ADDR_ACQ_SETTLED) ? 8 : 4)) != 0);
        ADDR_TRIM_THRESHOLD: return 32'(data[31:16] != 0 || data < 1048 || data > SKEW_LIMIT);
        ADDR_LEARN_PERIOD: return 32'(data[31:8] != 0 || data[7:0] == 0);
        ADDR_SNAPSHOT: begin
          if ((data & ~32'h7) != 0) return 1;
          return (data[2:1] != 0) ? 2 : 0;
        end
        default: begin
          if ((a >= BASE_WEIGHT_SINGLE && a < BASE_WEIGHT_SINGLE + 24) ||
              (a >= BASE_WEIGHT_DUAL && a < BASE_WEIGHT_DUAL + 24) ||
              (a >= BASE_FILTER_SINGLE && a < BASE_FILTER_SINGLE + 12) ||
              (a >= BASE_FILTER_DUAL && a < BASE_FILTER_DUAL + 12))
            return 32'(int'(data) != sign_extend(data, 16));
          return 1;
        end
      endcase
    endfunction

    function void cal_write(int a, bit [31:0] data, write_decision_t decision);
      case (a)
        ADDR_CAPTURE_CTRL: begin
          if (!decision.capture_ok) begin
            err[ERR_CAPTURE_REFUSED] = 1;
            return;
          end
          capture_at_sync = data[1];
          capture_source  = data[2];
          if (data[0]) begin
            capture_running = 1;
            capture_done = 0;
            capture_first = -1;
            capture_arm_slot = last_slot + 1;
            capture_done_edge = -1;
          end
        end
        ADDR_EST_CTRL: begin
          if (int'(data[20:16]) != regs.est_ref) ref_change_next = 1;
          regs.recursive = data[0];
          regs.beta_k = int'(data[5:1]);
          regs.block_log2 = int'(data[12:8]);
          regs.est_ref = int'(data[20:16]);
          regs.enable = data[24];
        end
        ADDR_EST_WINDOW:     regs.window_log2 = int'(data[4:0]);
        ADDR_EST_SIGMA2:     regs.sigma2 = longint'(data);
        ADDR_QUAL_BW_LO:     regs.bw_lo = longint'(data);
        ADDR_QUAL_BW_HI:     regs.bw_hi = longint'(data);
        ADDR_QUAL_LAG:       regs.lag = longint'(data);
        ADDR_QUAL_POWER:     regs.power = longint'(data);
        ADDR_QUAL_CLIP:      regs.clip = longint'(data);
        ADDR_QUAL_VAR:       regs.var_min = longint'(data);
        ADDR_QUAL_SPREAD:    regs.spread = longint'(data);
        ADDR_TRACK_GAIN: begin
          regs.track_init  = int'(data[4:0]);
          regs.track_floor = int'(data[12:8]);
        end
        ADDR_OG_GAIN: begin
          regs.offset_shift = int'(data[3:0]);
          regs.gain_shift   = int'(data[11:8]);
          regs.og_ramp      = int'(data[19:16]);
        end
        ADDR_ACQ_PASSES:     regs.acq_passes = int'(data[3:0]);
        ADDR_ACQ_SETTLED:    regs.acq_settled = int'(data[7:0]);
        ADDR_TRIM_THRESHOLD: regs.threshold = int'(data[15:0]);
        ADDR_LEARN_PERIOD:   regs.learn_period = int'(data[7:0]);
        ADDR_LEARN_SHIFT:    regs.learn_shift = int'(data[3:0]);
        default: begin
          int i = (a & 'h1F) >> 2;
          int value = sign_extend(data, 16);
          if (a >= BASE_WEIGHT_SINGLE && a < BASE_WEIGHT_SINGLE + 24) regs.weight[0][i] = value;
          else if (a >= BASE_WEIGHT_DUAL && a < BASE_WEIGHT_DUAL + 24) regs.weight[1][i] = value;
          else if (a >= BASE_FILTER_SINGLE && a < BASE_FILTER_SINGLE + 12)
            regs.filter[0][(a-BASE_FILTER_SINGLE)>>2] = value;
          else if (a >= BASE_FILTER_DUAL && a < BASE_FILTER_DUAL + 12)
            regs.filter[1][(a-BASE_FILTER_DUAL)>>2] = value;
        end
      endcase
    endfunction

    function longint snap_value(int q, int l);
      case (q)
        0, 1, 2: return snap_c[l][q];
        3: return snap_p[l];
        4: return snap_a[l];
        default: return snap_v[l];
      endcase
    endfunction

    function void cal_read(int a, output bit [31:0] data, output bit error);
      data  = 0;
      error = 0;
      case (a)
        ADDR_CAPTURE_CTRL:
        data = {23'b0, capture_done, 5'b0, capture_source, capture_at_sync, capture_running};
        ADDR_EST_CTRL:
        data = {
          7'b0,
          regs.enable,
          3'b0,
          5'(regs.est_ref),
          3'b0,
          5'(regs.block_log2),
          2'b0,
          5'(regs.beta_k),
          regs.recursive
        };
        ADDR_EST_WINDOW: data = 32'(regs.window_log2);
        ADDR_EST_SIGMA2: data = 32'(regs.sigma2);
        ADDR_QUAL_BW_LO: data = 32'(regs.bw_lo);
        ADDR_QUAL_BW_HI: data = 32'(regs.bw_hi);
        ADDR_QUAL_LAG: data = 32'(regs.lag);
        ADDR_QUAL_POWER: data = 32'(regs.power);
        ADDR_QUAL_CLIP: data = 32'(regs.clip);
        ADDR_QUAL_VAR: data = 32'(regs.var_min);
        ADDR_QUAL_SPREAD: data = 32'(regs.spread);
        ADDR_QUAL_STATUS:
        data = {16'b0, qual_pass[1], qual_reasons[1], qual_pass[0], qual_reasons[0]};
        ADDR_QUAL_COUNT: data = {16'(qual_count[1]), 16'(qual_count[0])};
        ADDR_TRACK_GAIN: data = {19'b0, 5'(regs.track_floor), 3'b0, 5'(regs.track_init)};
        ADDR_OG_GAIN:
        data = {12'b0, 4'(regs.og_ramp), 4'b0, 4'(regs.gain_shift), 4'b0, 4'(regs.offset_shift)};
        ADDR_OG_COUNT: data = {16'(loop_count[view_mode][1]), 16'(loop_count[view_mode][0])};
        ADDR_ACQ_PASSES: data = 32'(regs.acq_passes);
        ADDR_ACQ_SETTLED: data = 32'(regs.acq_settled);
        ADDR_TRIM_THRESHOLD: data = 32'(regs.threshold);
        ADDR_LEARN_PERIOD: data = 32'(regs.learn_period);
        ADDR_LEARN_SHIFT: data = 32'(regs.learn_shift);
        ADDR_EST_STATUS: begin
          int m = view_mode;
          data[1:0] = 2'(seq[m][0].state);
          data[7:4] = 4'(seq[m][0].passes);
          if (m != 0) begin
            data[3:2]  = 2'(seq[m][1].state);
            data[11:8] = 4'(seq[m][1].passes);
          end
          data[13:12] = {com_valid[1], com_valid[0]};
          data[31:16] = 16'(clamp_count);
        end
        ADDR_SNAPSHOT: data = {29'b0, snap_valid, 1'b0};
        default: begin
          if (a >= BASE_ACQ_EST && a < BASE_ACQ_EST + 4 * M)
            data = 32'(acq_estimate[(a-BASE_ACQ_EST)>>2]);
          else if ((a >= BASE_WEIGHT_SINGLE && a < BASE_WEIGHT_SINGLE + 24) ||
                   (a >= BASE_WEIGHT_DUAL && a < BASE_WEIGHT_DUAL + 24))
            data = 32'(regs.weight[(a>=BASE_WEIGHT_DUAL)?1 : 0][(a&'h1F)>>2]);
          else if (a >= BASE_FILTER_SINGLE && a < BASE_FILTER_SINGLE + 12)
            data = 32'(regs.filter[0][(a-BASE_FILTER_SINGLE)>>2]);
          else if (a >= BASE_FILTER_DUAL && a < BASE_FILTER_DUAL + 12)
            data = 32'(regs.filter[1][(a-BASE_FILTER_DUAL)>>2]);
          else if (a >= BASE_SNAP && a < BASE_SNAP + 6 * 'h200) begin
            int q = (a - BASE_SNAP) >> 9;
            int l = ((a - BASE_SNAP) & 'h1FF) >> 4;
            int w = (a >> 2) & 3;
            longint value;
            if (l >= M || w == 3) begin
              error = 1;
              return;
            end
            value = snap_value(q, l);
            data  = 32'(value >> (16 * w)) & 32'hFFFF;
            if (q == 4 && w == 2) data = 32'(value >>> 32);
          end else if (a >= BASE_CAPTURE && a < BASE_CAPTURE + 128 * int'(CAPTURE_FRAMES_MODEL)) begin
            int f = (a - BASE_CAPTURE) >> 7;
            int w = (a >> 2) & 31;
            if (!capture_done) error = 1;
            else if (w < M / 2) data = capture_data[f][32*w+:32];
            else if (w == 16) data = 32'(capture_user[f]);
            else if (w == 17 && M == 32) data = 32'(capture_user[f] >> 32);
            else error = 1;
          end else error = 1;
        end
      endcase
    endfunction

    // QUERIES FOR THE TESTS
    function int commit_of_slot(longint n);
      return slot_commit.exists(n) ? slot_commit[n] : -1;
    endfunction

  endclass

  // Base for anything that wants every pin sample together with the model's prediction for it
  // (the gate-level dump, for example). observe() is called by the scoreboard in edge order.
  virtual class tic_expect_listener;
    pure virtual function void observe(pin_sample_t sample, expect_t expected);
  endclass

  // SCOREBOARD
  class tic_scoreboard;
    mailbox #(pin_sample_t) mbx;
    tic_model model;
    longint checks;
    longint mismatches;
    int printed;
    int print_limit;
    longint edges;
    longint first_in_edge;
    longint first_out_edge;
    longint latency;
    int apb_reads;
    int apb_writes;
    longint last_edge;
    tic_expect_listener listeners[$];

    function new(mailbox#(pin_sample_t) samples);
      mbx = samples;
      model = new();
      checks = 0;
      mismatches = 0;
      printed = 0;
      print_limit = 20;
      edges = 0;
      first_in_edge = -1;
      first_out_edge = -1;
      latency = -1;
      last_edge = -1;
    endfunction

    task run();
      pin_sample_t s;
      forever begin
        mbx.get(s);
        step(s);
      end
    endtask

    function void mismatch(longint e, longint slot, int lane, string what, logic [63:0] want,
                           logic [63:0] seen);
      mismatches++;
      if (printed < print_limit) begin
        $display("[SB] MISMATCH edge %0d slot %0d lane %0d %s: expected %0h seen %0h", e, slot,
                 lane, what, want, seen);
        printed++;
        if (printed == print_limit) $display("[SB] further mismatches are counted, not printed");
      end
    endfunction

    function void check_bit(longint e, longint slot, int lane, string what, bit want, logic seen);
      checks++;
      if (seen !== want) mismatch(e, slot, lane, what, 64'(want), 64'(seen));
    endfunction

    function void step(pin_sample_t s);
      expect_t x;
      longint  e = s.edge_count;
      edges++;
      last_edge = e;
      x = model.predict(s);
      foreach (listeners[i]) listeners[i].observe(s, x);
      if (x.known) begin
        // stream
        check_bit(e, x.out_slot, -1, "tvalid", x.tvalid, s.tvalid);
        checks++;
        if (s.tdata !== x.tdata) begin
          for (int l = 0; l < M; l++)
          if (s.tdata[l*16+:16] !== x.tdata[l*16+:16])
            mismatch(e, x.out_slot, l, "tdata", 64'(x.tdata[l*16+:16]), 64'(s.tdata[l*16+:16]));
        end
        checks++;
        if (s.tuser !== x.tuser) begin
          for (int b = 0; b < TUSER_W; b++)
          if (s.tuser[b] !== x.tuser[b])
            mismatch(e, x.out_slot, b, b >= M ? "tuser disc" : "tuser clip", 64'(x.tuser[b]),
                     64'(s.tuser[b]));
        end
        // trim
        checks++;
        if (s.trim_code !== x.trim_code) begin
          for (int p = 0; p < M; p++)
          if (s.trim_code[p] !== x.trim_code[p*TRIM_W+:TRIM_W])
            mismatch(e, x.slot, p, "trim_code", 64'(x.trim_code[p*TRIM_W+:TRIM_W]),
                     64'(s.trim_code[p]));
        end
        check_bit(e, x.slot, -1, "trim_update", x.trim_update, s.trim_update);
        check_bit(e, x.slot, -1, "irq", x.irq, s.irq);
        // APB
        if (s.psel && s.penable) check_bit(e, x.slot, -1, "pready", x.pready, s.pready);
        if (s.pready !== 1'b1) begin
          checks++;
          if (s.prdata !== 0) mismatch(e, x.slot, -1, "prdata while not ready", 0, 64'(s.prdata));
        end
        if (x.complete) begin
          if (s.pwrite) apb_writes++;
          else apb_reads++;
          if (x.pslverr_known)
            check_bit(e, x.slot, -1, $sformatf(
                      "pslverr %s %04h", s.pwrite ? "write" : "read", s.paddr), x.pslverr,
                      s.pslverr);
          if (x.prdata_known) begin
            checks++;
            if (s.prdata !== x.prdata)
              mismatch(e, x.slot, -1, $sformatf(
                       "prdata %s %04h", s.pwrite ? "write" : "read", s.paddr), 64'(x.prdata),
                       64'(s.prdata));
          end
        end
      end
      model.advance(s, x);

      // latency from the first valid slot to the first valid beat
      if (!s.rst_ni || s.rst_fell) begin
        first_in_edge  = -1;
        first_out_edge = -1;
      end else begin
        if (first_in_edge < 0 && model.seen_reset && !model.in_reset && e >= model.slot0_edge &&
            s.in_valid)
          first_in_edge = e;
        if (first_out_edge < 0 && first_in_edge >= 0 && s.tvalid === 1'b1) begin
          first_out_edge = e;
          latency = first_out_edge - first_in_edge;
        end
      end
    endfunction

    function bit passed();
      return mismatches == 0 && checks > 0 && model.model_errors.size() == 0;
    endfunction

    function void report();
      $display(
          "[SB] %0d edges, %0d checks, %0d mismatches, %0d APB reads, %0d APB writes, %0d commits, model errors %0d, latency %0d",
          edges, checks, mismatches, apb_reads, apb_writes, model.commits.size(),
          model.model_errors.size(), latency);
    endfunction
  endclass

endpackage
