// Capture buffer of 256 consecutive slots in single-port RAM, read over APB once stopped.
module tic_capture
  import tic_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  out_frame_t                   beat_i,    // beat on the stream port
    input  ingest_frame_t                ingest_i,  // lane-mapped input
    input  capture_cmd_t                 cmd_i,
    output capture_status_t              status_o,
    input  capture_read_t                read_i,
    output logic            [APB_DW-1:0] rdata_o
);

  // Cycles from a slot's edge to the cycle in which each source presents it
  localparam int unsigned BEAT_DELAY = LATENCY - 1;
  localparam int unsigned INGEST_DELAY = INGEST_LAT - 1;
  // DONE is set at edge n_last + LATENCY + 1 for either source.
  localparam int unsigned DONE_EDGE = LATENCY + 1;
  localparam int unsigned TIMER_W = $clog2(DONE_EDGE);

  // RAM GEOMETRY
  localparam int unsigned MACRO_W = 256;
  localparam int unsigned DATA_RAM_W = (TDATA_W > MACRO_W) ? MACRO_W : TDATA_W;
  localparam int unsigned DATA_RAMS = TDATA_W / DATA_RAM_W;
  localparam int unsigned TUSER_RAM_W = 34;  // the macro size shared by both builds
  localparam int unsigned DATA_WORDS = LANES / 2;
  localparam int unsigned LAST_FRAME = CAPTURE_FRAMES - 1;

  if (DATA_RAMS * DATA_RAM_W != TDATA_W) begin : g_data_ram_check
    $error("TDATA must split into whole RAM macros");
  end
  if (TUSER_W > TUSER_RAM_W) begin : g_tuser_ram_check
    $error("TUSER does not fit its RAM macro");
  end

  typedef enum logic [2:0] {
    CAPTURE_IDLE,
    CAPTURE_WAIT,   // armed, the first slot has not reached the source yet
    CAPTURE_SEEK,   // waiting for a sync slot
    CAPTURE_STORE,
    CAPTURE_FINISH  // stored, counting to the DONE edge
  } capture_state_e;

  // CONTROL
  capture_state_e                       state_q;
  capture_state_e                       state_d;
  logic           [        TIMER_W-1:0] count_q;
  logic           [        TIMER_W-1:0] count_d;
  logic           [CAPTURE_FRAME_W-1:0] frame_q;
  logic                                 at_sync_q;
  logic                                 source_q;
  logic                                 done_q;
  logic                                 arm;
  logic                                 candidate;
  logic                                 sync;
  logic                                 start;
  logic                                 store;
  logic                                 last;
  logic                                 done_pulse;
  logic           [        TIMER_W-1:0] arm_delay;
  logic           [        TIMER_W-1:0] finish_delay;

  // Each source reaches this unit at its own delay after the slot, so the first candidate slot is
  // found by counting that delay from the arm pulse rather than by watching either stream.
  assign arm_delay = cmd_i.source ? TIMER_W'(INGEST_DELAY) : TIMER_W'(BEAT_DELAY);
  assign finish_delay = source_q ? TIMER_W'(LATENCY - INGEST_DELAY - 1)
                                 : TIMER_W'(LATENCY - BEAT_DELAY - 1);

  assign arm = cmd_i.arm && (state_q == CAPTURE_IDLE);
  assign sync = source_q ? ingest_i.meta.sync : beat_i.meta.sync;
  assign candidate = ((state_q == CAPTURE_WAIT) && (count_q == '0)) || (state_q == CAPTURE_SEEK);
  assign start = candidate && (!at_sync_q || sync);
  assign store = start || (state_q == CAPTURE_STORE);
  assign last = (state_q == CAPTURE_STORE) && (frame_q == CAPTURE_FRAME_W'(LAST_FRAME));
  assign done_pulse = (state_q == CAPTURE_FINISH) && (count_q == '0);

  always_comb begin
    state_d = state_q;
    count_d = count_q;
    case (state_q)
      CAPTURE_IDLE: begin
        if (arm) begin
          state_d = CAPTURE_WAIT;
          count_d = arm_delay;
        end
      end
      CAPTURE_WAIT: begin
        if (count_q != '0) begin
          count_d = count_q - TIMER_W'(1);
        end else if (start) begin
          state_d = CAPTURE_STORE;
        end else begin
          state_d = CAPTURE_SEEK;
        end
      end
      CAPTURE_SEEK: begin
        if (start) begin
          state_d = CAPTURE_STORE;
        end
      end
      CAPTURE_STORE: begin
        if (last) begin
          state_d = CAPTURE_FINISH;
          count_d = finish_delay;
        end
      end
      CAPTURE_FINISH: begin
        if (count_q == '0) begin
          state_d = CAPTURE_IDLE;
        end else begin
          count_d = count_q - TIMER_W'(1);
        end
      end
      default: state_d = CAPTURE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= CAPTURE_IDLE;
      count_q   <= '0;
      frame_q   <= '0;
      at_sync_q <= 1'b0;
      source_q  <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      if (arm) begin
        at_sync_q <= cmd_i.at_sync;
        source_q  <= cmd_i.source;
        frame_q   <= '0;
        done_q    <= 1'b0;
      end else begin
        if (store) begin
          frame_q <= frame_q + CAPTURE_FRAME_W'(1);
        end
        if (done_pulse) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  assign status_o.running = state_q != CAPTURE_IDLE;
  assign status_o.done = done_q;
  assign status_o.done_pulse = done_pulse;

  // FRAME TO STORE
  // An invalid slot stores zeros from either source.
  logic [    TDATA_W-1:0] store_data;
  logic [TUSER_RAM_W-1:0] store_user;
  logic [    TUSER_W-1:0] beat_user;
  logic [    TUSER_W-1:0] ingest_user;
  logic                   beat_taken;
  logic                   ingest_taken;

  assign beat_taken = !source_q && beat_i.meta.valid;
  assign ingest_taken = source_q && ingest_i.meta.valid;
  assign beat_user = {beat_i.disc, beat_i.clip} & {TUSER_W{beat_taken}};
  assign ingest_user = {GROUPS'(0), ingest_i.clip} & {TUSER_W{ingest_taken}};

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      store_data[lane*SAMPLE_W+:SAMPLE_W] =
          ({SAMPLE_W{beat_taken}} & beat_i.data[lane])
          | ({SAMPLE_W{ingest_taken}} & {ingest_i.sample[lane], IN_SHIFT'(0)});
    end
    store_user = '0;
    store_user[TUSER_W-1:0] = beat_user | ingest_user;
  end

  // RAM PORT
  // While storing, the port writes every cycle, so reads are served only when no frame is stored.
  logic                                       ram_en;
  logic                                       read_en;
  logic [CAPTURE_FRAME_W-1:0]                 ram_addr;
  logic [      DATA_RAMS-1:0][DATA_RAM_W-1:0] data_rdata;
  logic [    TUSER_RAM_W-1:0]                 user_rdata;

  assign read_en  = read_i.read && !store;
  assign ram_en   = store || read_en;
  assign ram_addr = store ? frame_q : read_i.frame;

  for (genvar ram = 0; ram < DATA_RAMS; ram++) begin : g_data_ram
    tic_ram_sp #(
        .DEPTH(CAPTURE_FRAMES),
        .WIDTH(DATA_RAM_W)
    ) u_data_ram (
        .clk_i  (clk_i),
        .en_i   (ram_en),
        .we_i   (store),
        .addr_i (ram_addr),
        .wdata_i(store_data[ram*DATA_RAM_W+:DATA_RAM_W]),
        .rdata_o(data_rdata[ram])
    );
  end

  tic_ram_sp #(
      .DEPTH(CAPTURE_FRAMES),
      .WIDTH(TUSER_RAM_W)
  ) u_user_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (store),
      .addr_i (ram_addr),
      .wdata_i(store_user),
      .rdata_o(user_rdata)
  );

  // READ WORD
  logic [CAPTURE_WORD_W-1:0] word_q;
  logic [       TDATA_W-1:0] read_frame;
  logic [      2*APB_DW-1:0] read_user;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else if (read_en) begin
      word_q <= read_i.word;
    end
  end

  assign read_frame = data_rdata;
  assign read_user  = (2 * APB_DW)'(user_rdata);

  always_comb begin
    if (word_q[0]) begin
      rdata_o = read_user[APB_DW+:APB_DW];
    end else begin
      rdata_o = read_user[0+:APB_DW];
    end
    for (int unsigned word = 0; word < DATA_WORDS; word++) begin
      if (32'(word_q) == word) begin
        rdata_o = read_frame[word*APB_DW+:APB_DW];
      end
    end
  end

  // The slot control is not stored.
  logic unused_control;
  assign unused_control = ^{beat_i.meta.ctrl, ingest_i.meta.ctrl};

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_CAPTURE_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  `TIC_CAPTURE_ASSERT(a_arm_when_idle, cmd_i.arm |-> (state_q == CAPTURE_IDLE))
  `TIC_CAPTURE_ASSERT(a_store_from_first_frame, start |-> (frame_q == '0))
  `TIC_CAPTURE_ASSERT(a_store_every_cycle, ((state_q == CAPTURE_STORE) && !last) |=> store)
  `TIC_CAPTURE_ASSERT(a_finish_after_full_buffer,
                      last |=> ((state_q == CAPTURE_FINISH) && (frame_q == '0)))
  `TIC_CAPTURE_ASSERT(a_done_one_cycle, done_pulse |=> !done_pulse)
  `TIC_CAPTURE_ASSERT(a_done_not_running, done_q |-> !status_o.running)
  `TIC_CAPTURE_ASSERT(a_read_known, read_i.read |-> !$isunknown(read_i.frame))
  `TIC_CAPTURE_ASSERT(a_control_known, !$isunknown({state_q, count_q, store, done_q}))

  `undef TIC_CAPTURE_ASSERT
`endif

endmodule
