module tic_capture_tb;
  import tic_pkg::*;

  localparam realtime HALF_PERIOD = 1.176ns;
  localparam realtime WATCHDOG = 5ms;
  localparam int unsigned M = LANES;
  localparam int unsigned FRAMES = 256;
  localparam int unsigned TUSER_WORDS = (M + 2 + 31) / 32;

  // Slot n reaches frame_i in the cycle after edge n + 13, so that its beat is on the port after
  // edge n + 14 and sampled at edge n + 15. Its lane-mapped input is on ingest_frame_i in the cycle
  // after edge n + 3.
  localparam int BEAT_LAG = 13;
  localparam int INGEST_LAG = 3;

  logic                          clk;
  logic                          rst_ni;
  out_frame_t                    frame;
  ingest_frame_t                 ingest_frame;
  logic                          tvalid;
  logic            [TDATA_W-1:0] tdata;
  logic            [TUSER_W-1:0] tuser;
  out_frame_t                    tap;
  capture_cmd_t                  cmd;
  capture_status_t               status;
  capture_read_t                 read;
  logic            [       31:0] rdata;

  longint                        edge_count;
  int unsigned                   errors;
  int unsigned                   checks;
  longint unsigned               run_seed;
  bit                            sync_at      [longint];

  `include "tic_unit_check.svh"

tic_out u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .frame_i         (frame),
      .ingest_frame_i  (ingest_frame),
      .m_axis_tvalid_o (tvalid),
      .m_axis_tdata_o  (tdata),
      .m_axis_tuser_o  (tuser),
      .tap_o           (tap),
      .capture_cmd_i   (cmd),
      .capture_status_o(status),
      .capture_read_i  (read),
      .capture_rdata_o (rdata)
  );

  // SLOT CONTENT
  function automatic logic [63:0] mix(longint slot, int lane, int field);
    logic [63:0] value;
    value = (64'(slot) * 64'h9E37_79B9_7F4A_7C15) ^ (64'(lane) << 48) ^ (64'(field) << 58) ^ run_seed;
    value = value ^ (value >> 31);
    value = value * 64'hBF58_476D_1CE4_E5B9;
    return value ^ (value >> 27);
  endfunction

  function automatic bit slot_valid(longint slot);
    return slot >= 0 && mix(slot, 0, 1) [3:0] != 0;
  endfunction

  function automatic bit slot_sync(longint slot);
    return sync_at.exists(slot);
  endfunction

  // Frame on frame_i. Invalid slots carry garbage here, which the stream must not show.
  function automatic out_frame_t beat_of(longint slot);
    out_frame_t beat;
    beat = '0;
    beat.meta.valid = slot_valid(slot);
    beat.meta.sync = slot_sync(slot);
    beat.meta.ctrl = frame_ctrl_t'(mix(slot, 0, 2));
    beat.disc = GROUPS'(mix(slot, 0, 3));
    for (int l = 0; l < M; l++) begin
      beat.data[l] = sample_t'(mix(slot, l, 4));
      beat.clip[l] = mix(slot, l, 5) [9:0] == 0;
    end
    return beat;
  endfunction

  function automatic ingest_frame_t ingest_of(longint slot);
    ingest_frame_t input_frame;
    input_frame = '0;
    input_frame.meta.valid = slot_valid(slot);
    input_frame.meta.sync = slot_sync(slot);
    input_frame.meta.ctrl = frame_ctrl_t'(mix(slot, 0, 6));
    for (int l = 0; l < M; l++) begin
      input_frame.sample[l] = adc_t'(mix(slot, l, 7));
      input_frame.clip[l]   = mix(slot, l, 8) [5:0] == 0;
    end
    return input_frame;
  endfunction

  // Word w of the frame stored for a slot, from the capture buffer's specification
  function automatic logic [31:0] stored_word(longint slot, bit source, int w);
    logic [TDATA_W-1:0] data;
    logic [63:0] user;
    data = '0;
    user = '0;
    if (slot_valid(slot)) begin
      if (!source) begin
        out_frame_t beat = beat_of(slot);
        for (int l = 0; l < M; l++) data[16*l+:16] = beat.data[l];
        user = 64'({beat.disc, beat.clip});
      end else begin
        ingest_frame_t input_frame = ingest_of(slot);
        for (int l = 0; l < M; l++) data[16*l+:16] = 16'(input_frame.sample[l]) * 16;
        user = 64'(input_frame.clip);
      end
    end
    if (w < M / 2) return data[32*w+:32];
    return user[32*(w-16)+:32];
  endfunction

  // DRIVERS
  always @(negedge clk) begin
    frame = beat_of(edge_count - BEAT_LAG);
    ingest_frame = ingest_of(edge_count - INGEST_LAG);
  end

  // The stream itself: the beat of slot n is sampled at edge n + 15.
  longint release_edge;

  always @(posedge clk) begin
    if (!rst_ni) release_edge <= edge_count + 2;
  end

  always @(negedge clk) begin
    if (rst_ni && edge_count > release_edge + 1 && edge_count > 20) begin
      automatic longint slot = edge_count + 1 - 15;
      automatic out_frame_t beat = beat_of(slot);
      if (slot_valid(slot)) begin
        check(tvalid && tdata == TDATA_W'(beat.data) && tuser == {beat.disc, beat.clip}, $sformatf(
              "stream beat of slot %0d", slot));
      end else begin
        check(!tvalid && tdata == '0 && tuser == '0, $sformatf("idle beat of slot %0d", slot));
      end
    end
  end

  // CAPTURE STATE MONITOR
  // Edge numbers of the present capture: armed at edge k, stored slots first to first + 255.
  longint arm_edge;
  longint first_slot;
  bit     capture_live;  // a capture was armed and no reset has come since
  bit     done_expected;

  function automatic longint expected_first(longint armed, bit at_sync);
    longint slot = armed + 1;
    if (at_sync) while (!slot_sync(slot)) slot++;
    return slot;
  endfunction

  always @(negedge clk) begin
    if (rst_ni && capture_live) begin
      automatic longint last_slot = first_slot + FRAMES - 1;
      // In the cycle after edge e: running from edge k + 1 to edge n_last + 15, done_pulse in the
      // cycle before edge n_last + 16, and DONE from that edge on.
      automatic bit running = edge_count >= arm_edge + 1 && edge_count <= last_slot + 15;
      automatic bit pulse = edge_count == last_slot + 15;
      automatic bit done = edge_count >= last_slot + 16;
      if (edge_count > arm_edge) begin
        check(status.running == running, $sformatf(
              "running %0d, expected %0d", status.running, running));
        check(status.done_pulse == pulse, $sformatf(
              "done_pulse %0d, expected %0d", status.done_pulse, pulse));
        check(status.done == done, $sformatf("done %0d, expected %0d", status.done, done));
      end
    end
  end

  // COMMANDS
  task automatic arm(bit at_sync, bit source);
    @(negedge clk);
    check(!status.running, "armed while running");
    cmd.arm = 1'b1;
    cmd.at_sync = at_sync;
    cmd.source = source;
    arm_edge = edge_count;
    first_slot = expected_first(arm_edge, at_sync);
    capture_live = 1'b1;
    @(negedge clk);
    cmd.arm = 1'b0;
  endtask

  task automatic wait_done();
    while (!(status.done && !status.running)) @(negedge clk);
    @(negedge clk);
  endtask

  // Random reads while a capture stores, which the buffer ignores
  task automatic reads_while_running();
    while (status.running) begin
      @(negedge clk);
      read.read  = $urandom_range(0, 1);
      read.frame = 8'($urandom);
      read.word  = 5'($urandom_range(0, 17));
    end
    read = '0;
  endtask

  // Every word of every frame, one read per cycle, data checked in the following cycle
  task automatic read_back(bit source);
    int words[$];
    bit pending;
    int pending_frame;
    int pending_word;
    for (int w = 0; w < M / 2; w++) words.push_back(w);
    for (int w = 0; w < TUSER_WORDS; w++) words.push_back(16 + w);
    pending = 0;
    for (int f = 0; f <= FRAMES; f++) begin
      foreach (words[i]) begin
        @(negedge clk);
        if (pending) begin
          logic [31:0] expected = stored_word(first_slot + pending_frame, source, pending_word);
          check(rdata == expected, $sformatf(
                "frame %0d (slot %0d) word %0d = 0x%08h, expected 0x%08h",
                pending_frame,
                first_slot + pending_frame,
                pending_word,
                rdata,
                expected
                ));
        end
        pending = f < FRAMES;
        read.read = pending;
        read.frame = 8'(f);
        read.word = 5'(words[i]);
        pending_frame = f;
        pending_word = words[i];
        if (f == FRAMES) break;
      end
    end
    @(negedge clk);
    read = '0;
  endtask

  task automatic run_capture(bit at_sync, bit source, bit reads_during);
    int unsigned errors_before = errors;
    arm(at_sync, source);
    if (reads_during) reads_while_running();
    wait_done();
    read_back(source);
    $display("capture at_sync %0d source %0d armed at edge %0d, first slot %0d: %s", at_sync,
             source, arm_edge, first_slot, (errors == errors_before) ? "ok" : "FAILED");
  endtask

  task automatic reset_dut(int cycles);
    rst_ni = 1'b0;
    capture_live = 1'b0;
    repeat (cycles) @(negedge clk);
    check(!status.running && !status.done && !status.done_pulse, "status during reset");
    rst_ni = 1'b1;
  endtask

  // Sync slots from a given slot on, every period slots
  task automatic add_syncs(longint from, int period, int count);
    for (int i = 0; i < count; i++) sync_at[from+longint'(i)*period] = 1'b1;
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 1;
    void'($urandom(32'(run_seed)));
    edge_count = 0;
    errors = 0;
    checks = 0;
    cmd = '0;
    read = '0;
    capture_live = 1'b0;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    repeat (30) @(negedge clk);

    // Armed at once, both sources, with and without reads during the capture
    run_capture(1'b0, 1'b0, 1'b0);
    run_capture(1'b0, 1'b1, 1'b1);
    repeat ($urandom_range(0, 20)) @(negedge clk);
    run_capture(1'b0, 1'b0, 1'b1);
    run_capture(1'b0, 1'b1, 1'b0);

    // At sync: the sync slot at the arming edge does not count, the one after it does.
    begin
      automatic longint k = edge_count + 10;
      sync_at[k]   = 1'b1;
      sync_at[k+1] = 1'b1;
      while (edge_count < k - 1) @(negedge clk);
      run_capture(1'b1, 1'b0, 1'b0);
      check(first_slot == k + 1, "capture did not start on the sync after the arming edge");
    end
    begin
      automatic longint k = edge_count + 10;
      sync_at[k] = 1'b1;
      add_syncs(k + 3, 7, 4);
      while (edge_count < k - 1) @(negedge clk);
      run_capture(1'b1, 1'b1, 1'b0);
      check(first_slot == k + 3, "ingest capture did not start on the first sync");
    end

    // At sync with the sync far away, while the first candidate slots pass
    for (int round = 0; round < 4; round++) begin
      automatic longint next_sync = edge_count + $urandom_range(2, 60);
      sync_at[next_sync]   = 1'b1;
      sync_at[next_sync+1] = 1'b1;
      run_capture(1'b1, 1'(round), 1'(round >> 1));
      check(first_slot == next_sync, "capture did not start on the expected sync");
    end

    // Hardware reset in the middle of a capture stops it and clears DONE.
    for (int round = 0; round < 4; round++) begin
      automatic bit source = 1'(round);
      arm(1'b0, source);
      repeat ($urandom_range(2, 300)) @(negedge clk);
      reset_dut($urandom_range(1, 4));
      repeat (20) @(negedge clk);
      check(!status.running && !status.done, "capture state after reset");
      run_capture(1'b0, source, 1'b0);
    end

    // Reset while waiting for a sync that then arrives
    begin
      automatic longint next_sync = edge_count + 40;
      sync_at[next_sync] = 1'b1;
      arm(1'b1, 1'b0);
      repeat (10) @(negedge clk);
      reset_dut(2);
      while (edge_count < next_sync + 30) @(negedge clk);
      check(!status.running && !status.done, "capture started after reset");
    end
    run_capture(1'b0, 1'b0, 1'b0);

    finish_test();
  end

endmodule
