// GATE-LEVEL STIMULUS

// Writes, for every edge, the block's inputs as sampled there to stimulus.txt and the model's
// prediction for the outputs to expected.txt, one line per edge in hex, for the gate-level
// testbench to replay.
//   stimulus: rst_ni in_valid frame_sync in_ovr in_sample psel penable pwrite paddr pwdata pstrb
//   expected: known tvalid tuser tdata trim_update trim_code irq pready complete pslverr_known
//             pslverr prdata_known prdata
class tic_gls_dump extends tic_expect_listener;
  int stimulus;
  int expected;
  longint edges;

  function new(string dir);
    void'($system({"mkdir -p ", dir}));
    stimulus = $fopen({dir, "/stimulus.txt"}, "w");
    expected = $fopen({dir, "/expected.txt"}, "w");
    if (stimulus == 0 || expected == 0) $fatal(1, "cannot write the gate-level files in %s", dir);
    edges = 0;
  endfunction

  virtual function void observe(pin_sample_t sample, expect_t x);
    if (stimulus == 0) return;
    $fdisplay(stimulus, "%h %h %h %h %h %h %h %h %h %h %h", sample.rst_ni, sample.in_valid,
              sample.frame_sync, sample.in_ovr, sample.in_sample, sample.psel, sample.penable,
              sample.pwrite, sample.paddr, sample.pwdata, sample.pstrb);
    $fdisplay(expected, "%h %h %h %h %h %h %h %h %h %h %h %h %h", x.known, x.tvalid, x.tuser,
              x.tdata, x.trim_update, x.trim_code, x.irq, x.pready, x.complete, x.pslverr_known,
              x.pslverr, x.prdata_known, x.prdata);
    edges++;
  endfunction

  function void close();
    if (stimulus == 0) return;
    $fclose(stimulus);
    $fclose(expected);
    stimulus = 0;
    expected = 0;
  endfunction
endclass

// GATE-LEVEL SCENARIO

// A short run for the synthesized top: a transfer in the first cycle after reset, a coefficient
// load applied at a frame sync, a pattern-checker interrupt, one software trim move, and reads of
// what they changed. Under +GLS_DUMP=<dir> it writes its pins and the model's prediction for the
// gate-level testbench.
class tic_test_gls_top extends tic_test;
  tic_gls_dump dump;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("gls_top", vif, seed);
    watchdog_cycles = 5000;
  endfunction

  virtual task body();
    string dir;
    if ($value$plusargs("GLS_DUMP=%s", dir)) begin
      dump = new(dir);
      sb.listeners.push_back(dump);
    end
    scenario();
    wait_slots(40);
    if (dump != null) begin
      model_sync();
      dump.close();
      note($sformatf("%0d edges written to %s", dump.edges, dir));
    end
  endtask

  task scenario();
    bit [31:0] data;
    longint sync_slot;
    longint accept;
    int lanes[$];
    default_traffic();
    env.traffic.sync_period = 48;
    env.traffic.sync_phase  = longint'(rng.range(0, 47));

    // Reset, then a read whose setup phase is in the first cycle after release
    env.reset(4, release_edge);
    rd_expect(ADDR_ID, {16'h5443, 8'(LANES), 8'h10});
    check(env.apb.last_edge == release_edge + 3, $sformatf(
          "first read completes at edge r + 3 (%0d, r = %0d)", env.apb.last_edge, release_edge));
    model_sync();
    wr(ADDR_IRQ_ENABLE, 32'hFF);
    freeze(1);

    // Coefficient load at a frame sync
    for (int l = 0; l < LANES; l++) begin
      stage_channel(l, rng.range(-600, 600), rng.range(-8000, 8000), rng.range(-20000, 20000));
    end
    wr(ADDR_APPLY, 32'h107);
    rd(ADDR_STATUS, data);
    check(data[2], "APPLY_PENDING while the apply waits for its sync");
    wait_apply_taken(200);
    sync_slot = sb.model.commits[$].slot;
    check(sb.model.commits[$].source == "sync" && sb.model.commits[$].applied == 3'b111, $sformatf(
          "apply taken by the sync commit on slot %0d", sync_slot));
    check(env.traffic.sync_period > 0 && slot_edge(sync_slot
          ) % env.traffic.sync_period == env.traffic.sync_phase,
          "apply slot carries the frame sync");
    read_working_set(3);

    // A short gap in the valid frames, and a write to a read-only register
    env.traffic.force_gap(3);
    wr(ADDR_STATUS, 32'h0, 1);
    wait_slots(20);

    // Interrupt from the pattern checker, which sees the converter samples as errors
    wr(ADDR_PATTERN, 32'd1);
    wait_slots(4);
    wr(ADDR_PATTERN, 32'd0);
    model_sync();
    check(vif.irq === 1'b1, "irq_o high on a pattern error");
    peek(BASE_PATTERN_COUNT);
    wr(ADDR_PATTERN_ERR, all_lanes());
    wr(ADDR_IRQ_STATUS, 32'hFF);
    wait_slots(2);
    check(vif.irq === 1'b0, "irq_o low once the pattern errors are cleared");

    // One software trim move
    set_settle(rng.range(2, 5));
    stage_move(lanes);
    flags.clear();
    wr(ADDR_TRIM_MOVE, 32'h1);
    accept = last_apb_slot();
    wait_event_done(200);
    check(sb.model.event_strobe_slot >= accept + MOVE_PREP, $sformatf(
          "move strobed on slot %0d, at least k + TRIM_PREP (k = %0d)",
          sb.model.event_strobe_slot,
          accept
          ));
    check(flags.strobe_edges.size() == 1, $sformatf(
          "one trim_update for the move (%0d)", flags.strobe_edges.size()));
    foreach (lanes[i]) begin
      peek(BASE_TRIM_CODE + 4 * lanes[i]);
      peek(BASE_SKEW + 4 * lanes[i]);
    end
    read_status_block();
    wait_slots(200);
    read_status_block();
    check(flags.flagged_beats == 0, "neither the load nor the move flags a frame");
  endtask
endclass

function automatic tic_test gls_test_for(string name, virtual tic_tb_if vif, longint unsigned seed);
  if (name == "gls_top") begin
    tic_test_gls_top t = new(vif, seed);
    return t;
  end
  return null;
endfunction
