module tic_capture_top_tb;
  import tic_pkg::*;

  localparam realtime HALF_PERIOD = 1.176ns;
  localparam realtime WATCHDOG = 5ms;
  localparam int unsigned M = LANES;
  localparam int unsigned FRAMES = 256;
  localparam int unsigned TUSER_WORDS = (M + 2 + 31) / 32;
  localparam int STREAM_LATENCY = 15;

  localparam logic [15:0] ADDR_ERR = 16'h001C;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] ADDR_CAPTURE_CTRL = 16'h0040;
  localparam logic [31:0] IRQ_CAPTURE_DONE = 32'h20;
  localparam logic [31:0] ERR_CAPTURE_REFUSED = 32'h10;

  typedef struct {
    bit                      valid;
    bit                      sync;
    logic [M*12-1:0] sample;
    logic [M-1:0]            ovr;
  } slot_t;

  typedef struct {
    bit                 tvalid;
    logic [TDATA_W-1:0] tdata;
    logic [TUSER_W-1:0] tuser;
  } beat_t;

  logic                          clk;
  logic                          rst_ni;
  logic                          in_valid;
  adc_t            [  LANES-1:0] in_sample;
  logic            [  LANES-1:0] in_ovr;
  logic                          frame_sync;
  logic                          tvalid;
  logic            [TDATA_W-1:0] tdata;
  logic            [TUSER_W-1:0] tuser;
  trim_code_t      [  LANES-1:0] trim_code;
  logic                          trim_update;
  logic                          irq;

  longint unsigned               edge_count;
  int unsigned                   errors;
  int unsigned                   checks;
  slot_t                         slots         [longint unsigned];
  beat_t                         beats         [longint unsigned];
  longint unsigned               irq_rise_edge;
  bit                            irq_seen;

  `include "tic_unit_apb.svh"
  `include "tic_unit_check.svh"

tic_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid),
      .in_sample_i    (in_sample),
      .in_ovr_i       (in_ovr),
      .frame_sync_i   (frame_sync),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (3'b000),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .trim_code_o    (trim_code),
      .trim_update_o  (trim_update),
      .irq_o          (irq)
  );

  // CONVERTER AND STREAM
  // The values driven after edge e - 1 are slot e, and the beat on the port after edge e - 1 is the
  // one sampled at edge e. Both are recorded under e.
  bit sync_next[longint unsigned];

  always @(negedge clk) begin
    slot_t slot;
    beat_t beat;
    slot.valid = $urandom_range(0, 15) != 0;
    slot.sync  = sync_next.exists(edge_count + 1);
    for (int l = 0; l < M; l++) begin
      slot.sample[12*l+:12] = 12'($urandom);
      if ($urandom_range(0, 40) == 0)
        slot.sample[12*l+:12] = $urandom_range(0, 1) ? 12'h7FF : 12'h800;
      slot.ovr[l] = $urandom_range(0, 200) == 0;
    end
    in_valid = slot.valid;
    in_sample = slot.sample;
    in_ovr = slot.ovr;
    frame_sync = slot.sync;
    slots[edge_count+1] = slot;

    beat.tvalid = tvalid;
    beat.tdata = tdata;
    beat.tuser = tuser;
    beats[edge_count+1] = beat;

    if (rst_ni && irq && !irq_seen) begin
      irq_seen = 1'b1;
      irq_rise_edge = edge_count;
    end
  end

  // Word w of the frame stored for slot n, from the capture buffer's specification. The lane map is
  // the identity, so logical lane l is physical lane l.
  function automatic logic [31:0] stored_word(longint unsigned n, bit source, int w);
    logic [TDATA_W-1:0] data;
    logic [63:0] user;
    data = '0;
    user = '0;
    if (!source) begin
      beat_t beat = beats[n+STREAM_LATENCY];
      data = beat.tdata;
      user = 64'(beat.tuser);
    end else if (slots[n].valid) begin
      slot_t slot = slots[n];
      for (int l = 0; l < M; l++) begin
        logic [11:0] code = slot.sample[12*l+:12];
        data[16*l+:16] = {code, 4'b0000};
        user[l] = slot.ovr[l] || code == 12'h7FF || code == 12'h800;
      end
    end
    if (w < M / 2) return data[32*w+:32];
    return user[32*(w-16)+:32];
  endfunction

  function automatic logic [15:0] capture_addr(int f, int w);
    return 16'(32'h4000 + 128 * f + 4 * w);
  endfunction

  // One capture through the registers
  task automatic run_capture(bit at_sync, bit source);
    logic [31:0] data;
    bit error;
    longint unsigned armed;
    longint unsigned first;
    longint unsigned last;
    int unsigned errors_before = errors;
    int polls = 0;

    apb_write(ADDR_IRQ_STATUS, IRQ_CAPTURE_DONE);
    apb_write(ADDR_IRQ_ENABLE, IRQ_CAPTURE_DONE);
    irq_seen = 1'b0;
    if (at_sync) sync_next[edge_count+$urandom_range(12, 60)] = 1'b1;
    apb_transfer(1'b1, ADDR_CAPTURE_CTRL, 32'h1 | (32'(at_sync) << 1) | (32'(source) << 2), 4'hf,
                 data, error, armed);
    check(!error, "arming write refused");
    first = armed + 1;
    if (at_sync) while (!sync_next.exists(first)) first++;
    last = first + FRAMES - 1;

    // A capture that runs refuses writes and reads, and reads ARM as 1.
    apb_expect(ADDR_CAPTURE_CTRL, 32'h1 | (32'(at_sync) << 1) | (32'(source) << 2));
    apb_write(ADDR_CAPTURE_CTRL, 32'h0);
    apb_expect(ADDR_ERR, ERR_CAPTURE_REFUSED);
    apb_write(ADDR_ERR, ERR_CAPTURE_REFUSED);
    apb_read(capture_addr(0, 0), data, 1'b1);

    do begin
      apb_read(ADDR_CAPTURE_CTRL, data);
      polls++;
    end while (!data[8] && polls < 1000);
    check(data == (32'h100 | (32'(at_sync) << 1) | (32'(source) << 2)), "CAPTURE_CTRL when done");
    check(irq_seen && irq_rise_edge == last + 16, $sformatf(
          "capture done interrupt at edge %0d, expected %0d", irq_rise_edge, last + 16));
    apb_expect(ADDR_IRQ_STATUS, IRQ_CAPTURE_DONE);

    for (int f = 0; f < FRAMES; f++) begin
      for (int w = 0; w < 16 + TUSER_WORDS; w++) begin
        if (w < M / 2 || w >= 16) begin
          logic [31:0] expected = stored_word(first + longint'(f), source, w);
          apb_read(capture_addr(f, w), data);
          check(data == expected, $sformatf(
                "source %0d frame %0d (slot %0d) word %0d = 0x%08h, expected 0x%08h",
                source,
                f,
                first + longint'(f),
                w,
                data,
                expected
                ));
        end
      end
    end
    $display("capture at_sync %0d source %0d armed at edge %0d, slots %0d to %0d: %s", at_sync,
             source, armed, first, last, (errors == errors_before) ? "ok" : "FAILED");
    apb_write(ADDR_IRQ_ENABLE, 32'h0);
  endtask

  // RUN
  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    edge_count = 0;
    errors = 0;
    checks = 0;
    irq_seen = 1'b0;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    repeat (40) @(negedge clk);

    run_capture(1'b0, 1'b0);
    run_capture(1'b0, 1'b1);
    run_capture(1'b1, 1'b0);
    run_capture(1'b1, 1'b1);

    finish_test();
  end

endmodule
