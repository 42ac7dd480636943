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
  localparam longint MOVE_PREP = 4;
  localparam int COUNT_MAX = 65535;
  localparam longint PATTERN_DELAY = 2;  // mismatch of slot n counted at edge n + 2
  localparam longint CLIP_DELAY = 4;  // clip of slot n counted at edge n + 4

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
  } commit_rec_t;

  // Outcome of a request written at edge k, decided on the state before slot k
  typedef struct {
    bit apply_ok;
    bit switch_ok;
    bit move_ok;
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
    bit [3:0] err;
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
    bit [3:0] err_set_next;  // ERR bits set by slot n, at edge n + 1
    bit [7:0] irq_set_next;  // IRQ_STATUS bits set by slot n, at edge n + 1

    checker_hit_t checker_hits[$];
    bit [M-1:0] pattern_err_before;  // PATTERN_ERR before the present edge
    bit pattern_irq_next;  // a PATTERN_ERR bit rose, so IRQ_STATUS.PATTERN sets at the next edge
    bit irq_q;  // irq_o, a flop of the enabled status after each edge

    function new();
      string path;
      trace_file = 0;
      if ($value$plusargs("MODEL_TRACE=%s", path)) trace_file = $fopen(path, "w");
      verbose = $test$plusargs("MODEL_VERBOSE");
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

    function void commit(longint n, string source, bit switched, bit [2:0] applied, bit landed);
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
      if (event_busy) begin
        if (event_strobed && !event_cal) write_held_pairs(mode);
        else if (!event_strobed) err_set_next[ERR_MOVE_REFUSED] = 1;
        event_busy = 0;
      end
      mode = switch_target;
      switch_pending = 0;
      strobe(n);
      if (n + 1 + settle > unsettled_until) unsettled_until = n + 1 + settle;
      switch_done_slots.push_back(n + 1 + settle);
    endfunction

    function void take_cal_reset(longint n);
      event_busy = 1;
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
      strobe(n);
      if (event_land_slot > unsettled_until) unsettled_until = event_land_slot;
    endfunction

    function void accept_move(longint k);
      event_busy = 1;
      event_cal = 0;
      event_strobed = 0;
      event_accept_slot = k;
      view_event_busy = 1;
      for (int l = 0; l < M; l++) begin
        event_mask[l] = trim_stage[l] != code[mode][l];
        event_code[l] = trim_stage[l];
        if (event_mask[l]) begin
          event_skew[l] = clamp_skew(longint'(work[mode].skew[l]) -
              (longint'(trim_stage[l]) - longint'(code[mode][l])) * longint'(step[mode][l]));
          event_esq[l] = skew_square_of(event_skew[l]);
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
      if (cal_pending && event_busy) begin
        if (verbose) $display("[MODEL] slot %0d: calibration reset cancels the busy event", n);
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
      end
      deferrable = 0;
      if (!sync_commit && !landing && !event_busy && !cal_take && free_n == 3 &&
          ((apply_pending && !apply_at_sync) || (switch_pending && !switch_at_sync))) begin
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
        commit(n, source, switched, applied, landing);
      end

      // calibration reset and trim event strobes
      if (cal_take) take_cal_reset(n);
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
      slot.unsettled = n <= unsettled_until;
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
    endfunction

    // REGISTER READ
    function void read_register(bit [15:0] address, output bit [31:0] data, output bit error,
                                output bit known);
      int a = int'(address) & 'hFFFC;
      int l = (a & 'h7F) >> 2;
      data  = 0;
      error = 0;
      known = 1;
      case (a)
        ADDR_ID: data = {16'h5443, 8'(M), 8'h01};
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
        ADDR_ERR: data = {28'b0, err};
        ADDR_IRQ_STATUS: data = {24'b0, irq_status};
        ADDR_IRQ_ENABLE: data = {24'b0, irq_enable};
        ADDR_PATTERN: data = 32'(pattern_mode);
        ADDR_PATTERN_ERR: data = 32'(pattern_err);
        ADDR_OVR_STATUS: data = 32'(ovr_status);
        default: begin
          if (l >= M || a < 'h0100 || a >= 'h0980 || (a >= 'h0300 && a < 'h0400)) begin
            if (calibration_register(a)) known = 0;
            else error = 1;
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

    // Registers of the calibration plane whose fields the specification leaves open
    function bit calibration_register(int a);
      if (a == ADDR_CAPTURE_CTRL) return 1;
      if (a >= 'h1000 && a <= 'h1024) return 1;
      if (a >= 'h1030 && a <= 'h104C) return 1;
      if (a == 'h1100) return 1;
      if (a >= 'h2000) return 1;
      return 0;
    endfunction

    // REGISTER WRITE
    // Response of a write: 0 accepted, 1 PSLVERR, 2 not specified (calibration plane fields)
    function int write_response(bit [15:0] address, bit [31:0] data, bit [3:0] strobes);
      int a = int'(address) & 'hFFFC;
      int l = (a & 'h7F) >> 2;
      if (strobes != 4'hF) return 1;
      case (a)
        ADDR_ID, ADDR_STATUS: return 1;
        ADDR_CTRL, ADDR_MODE: return 32'(data[31:2] != 0);
        ADDR_APPLY: return 32'((data & ~32'h107) != 0);
        ADDR_TRIM_CTRL: return 32'(data[31:3] != 0 || data[2:0] < 1 || data[2:0] > 5);
        ADDR_TRIM_MOVE: return 32'(data[31:1] != 0);
        ADDR_ERR: return 32'(data[31:4] != 0);
        ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE: return 32'(data[31:8] != 0);
        ADDR_PATTERN: return 32'(data[31:2] != 0 || data[1:0] == 3);
        ADDR_PATTERN_ERR, ADDR_OVR_STATUS: return 32'(M < 32 && (data >> M) != 0);
        default: begin
          if (l >= M || a < 'h0100 || a >= 'h0980 || (a >= 'h0300 && a < 'h0400))
            return calibration_register(a) ? 2 : 1;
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
      decision.apply_ok  = !(apply_pending || (data[2] && (!freeze || event_busy)));
      decision.switch_ok = !(switch_pending || !map_is_permutation(int'(data[0])));
      decision.move_ok   = freeze && !event_busy && !apply_pending;
      return decision;
    endfunction

    // Write-one-to-clear registers lose only what was set before edge k, so an event of slot k
    // itself survives a clear that completes at edge k.
    function void clear_register(bit [15:0] address, bit [31:0] data);
      int a = int'(address) & 'hFFFC;
      case (a)
        ADDR_ERR: err &= ~data[3:0];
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
            if (!decision.move_ok) err[ERR_MOVE_REFUSED] = 1;
            else accept_move(last_slot);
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
            BASE_TRIM_STEP: begin
              step[mode][l] = int'(data);
              if (view_mode == mode) view_step[l] = int'(data);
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
      if (!seen_reset || !s.rst_ni || in_reset || e <= slot0_edge) return x;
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
      if (!s.rst_ni) begin
        if (!in_reset) reset_count++;
        seen_reset = 1;
        in_reset   = 1;
        hw_reset();
        return;
      end
      if (!seen_reset) return;
      if (in_reset) begin
        in_reset   = 0;
        slot0_edge = e + 2;
      end
      if (e < slot0_edge) return;

      decision = decide_write(s.pwdata);
      pattern_err_before = pattern_err;
      if (x.complete && s.pwrite && !x.pslverr) begin
        clear_register(s.paddr, s.pwdata);
        write_staging(s.paddr, s.pwdata);
      end
      if (pattern_irq_next) irq_status[IRQ_BIT_PATTERN] = 1;
      err |= err_set_next;
      irq_status |= irq_set_next;
      err_set_next = 0;
      irq_set_next = 0;
      process_slot(e - slot0_edge, s);
      if (x.complete && s.pwrite && !x.pslverr) write_register(s.paddr, s.pwdata, decision);
      pattern_irq_next = (pattern_err & ~pattern_err_before) != 0;

      pready_next = s.psel && s.penable && !x.pready;
      irq_q = |(irq_status & irq_enable);
    endfunction

    // QUERIES FOR THE TESTS
    function int commit_of_slot(longint n);
      return slot_commit.exists(n) ? slot_commit[n] : -1;
    endfunction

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
      if (!s.rst_ni) begin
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
