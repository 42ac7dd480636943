// PIN MONITOR

// Base for anything that wants every pin sample besides the scoreboard (the capture helper, for
// example). Register it with tic_pin_monitor.add_listener(). observe() is called in edge order
// from the monitor's own process and must not block.
virtual class tic_pin_listener;
  pure virtual function void observe(pin_sample_t sample);
endclass

// Samples every pin at every rising edge through the interface's monitor clocking block (input
// skew 1step) and puts one pin_sample_t per edge into mbx, which is unbounded and meant for the
// scoreboard. Start run() at time zero so that no edge is missed. last holds the latest sample.
//   tic_pin_monitor mon = new(vif);  fork mon.run(); join_none
//   mon.mbx.get(sample);
class tic_pin_monitor;
  virtual tic_tb_if vif;
  mailbox #(pin_sample_t) mbx;
  bit mbx_enable;  // clear when no consumer drains mbx
  pin_sample_t last;

  local tic_pin_listener listeners[$];

  function new(virtual tic_tb_if bus);
    vif = bus;
    mbx = new();
    mbx_enable = 1'b1;
  endfunction

  function void add_listener(tic_pin_listener listener);
    listeners.push_back(listener);
  endfunction

  function pin_sample_t sample_pins();
    pin_sample_t sample;
    sample.edge_count = vif.mon_cb.edge_count;
    sample.rst_ni = vif.mon_cb.rst_ni;
    sample.rst_fell = vif.mon_cb.rst_fell;
    sample.in_valid = vif.mon_cb.in_valid;
    sample.in_sample = vif.mon_cb.in_sample;
    sample.in_ovr = vif.mon_cb.in_ovr;
    sample.frame_sync = vif.mon_cb.frame_sync;
    sample.psel = vif.mon_cb.psel;
    sample.penable = vif.mon_cb.penable;
    sample.pwrite = vif.mon_cb.pwrite;
    sample.paddr = vif.mon_cb.paddr;
    sample.pwdata = vif.mon_cb.pwdata;
    sample.pstrb = vif.mon_cb.pstrb;
    sample.pready = vif.mon_cb.pready;
    sample.prdata = vif.mon_cb.prdata;
    sample.pslverr = vif.mon_cb.pslverr;
    sample.tvalid = vif.mon_cb.tvalid;
    sample.tdata = vif.mon_cb.tdata;
    sample.tuser = vif.mon_cb.tuser;
    sample.trim_code = vif.mon_cb.trim_code;
    sample.trim_update = vif.mon_cb.trim_update;
    sample.irq = vif.mon_cb.irq;
    return sample;
  endfunction

  task run();
    forever begin
      @(vif.mon_cb);
      last = sample_pins();
      if (mbx_enable) mbx.put(last);
      foreach (listeners[i]) listeners[i].observe(last);
    end
  endtask
endclass

// APB DRIVER

// APB4 master on the interface's drive clocking block. write(), write_strb() and read() run one
// transfer each: setup phase, access phase, then wait for pready. Calls made back to back, with no
// time passing between them, give back-to-back transfers unless idle cycles are drawn. PPROT is
// always 0 and PSTRB is 0 on reads. last_edge is the edge at which the last transfer completed
// (pready sampled high), the edge the specification calls k.
// idle_chance and idle_max add 1 to idle_max idle cycles before a transfer with that chance.
// idle_junk drives random address and data while PSEL is low.
// A reset sampled during a transfer, or a reset pulse between two of its edges, abandons it (PSEL
// drops, err is returned set and last_aborted is set), as the master shares the block's reset.
//   tic_apb_driver apb = new(vif, rng);
//   apb.write(16'h0004, 32'h1, err);  apb.read(16'h0008, data, err);
class tic_apb_driver;
  virtual tic_tb_if vif;
  tic_rng           rng;
  real              idle_chance;
  int unsigned      idle_max;
  bit               idle_junk;
  int unsigned      timeout_cycles;  // cycles waiting for pready before the run is stopped
  longint           last_edge;
  bit               last_aborted;
  int unsigned      transfers;
  local realtime    done_time;

  function new(virtual tic_tb_if bus, tic_rng stream);
    vif = bus;
    rng = stream;
    idle_chance = 0.0;
    idle_max = 0;
    idle_junk = 1'b1;
    timeout_cycles = 100000;
    last_edge = -1;
    last_aborted = 1'b0;
    transfers = 0;
    done_time = -1.0;
  endfunction

  // Drive the bus idle, to be called once before the first edge of interest
  function void drive_idle();
    vif.drv_cb.psel <= 1'b0;
    vif.drv_cb.penable <= 1'b0;
    vif.drv_cb.pprot <= 3'b000;
    vif.drv_cb.pstrb <= '0;
    if (idle_junk) begin
      vif.drv_cb.pwrite <= rng.chance(0.5);
      vif.drv_cb.paddr  <= APB_AW'(rng.next32());
      vif.drv_cb.pwdata <= rng.next32();
    end else begin
      vif.drv_cb.pwrite <= 1'b0;
      vif.drv_cb.paddr  <= '0;
      vif.drv_cb.pwdata <= '0;
    end
  endfunction

  task write(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data, output bit err);
    logic [APB_DW-1:0] unused_data;
    transfer(1'b1, addr, data, '1, unused_data, err);
  endtask

  task write_strb(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data,
                  input logic [APB_DW/8-1:0] strb, output bit err);
    logic [APB_DW-1:0] unused_data;
    transfer(1'b1, addr, data, strb, unused_data, err);
  endtask

  task read(input logic [APB_AW-1:0] addr, output logic [APB_DW-1:0] data, output bit err);
    transfer(1'b0, addr, rng.next32(), '0, data, err);
  endtask

  // Wait a number of rising edges with the bus idle
  task idle(int unsigned cycles);
    repeat (cycles) begin
      @(vif.drv_cb);
      drive_idle();
    end
  endtask

  local task transfer(input bit write_op, input logic [APB_AW-1:0] addr,
                      input logic [APB_DW-1:0] data, input logic [APB_DW/8-1:0] strb,
                      output logic [APB_DW-1:0] rdata, output bit err);
    int unsigned waited;
    int unsigned idle_cycles;

    // Align to an edge unless the last transfer completed at this very edge
    if (done_time != $realtime) @(vif.drv_cb);
    idle_cycles = 0;
    if (idle_max > 0 && rng.chance(idle_chance)) idle_cycles = rng.range(1, idle_max);
    repeat (idle_cycles) begin
      drive_idle();
      @(vif.drv_cb);
    end

    // Setup phase
    vif.drv_cb.psel <= 1'b1;
    vif.drv_cb.penable <= 1'b0;
    vif.drv_cb.pwrite <= write_op;
    vif.drv_cb.paddr <= addr;
    vif.drv_cb.pwdata <= data;
    vif.drv_cb.pstrb <= strb;
    vif.drv_cb.pprot <= 3'b000;
    @(vif.drv_cb);
    last_aborted = 1'b0;
    rdata = '0;
    err = 1'b0;
    if (vif.drv_cb.rst_ni !== 1'b1 || vif.drv_cb.rst_fell === 1'b1) begin
      abort(err);
      return;
    end

    // Access phase until pready
    vif.drv_cb.penable <= 1'b1;
    waited = 0;
    forever begin
      @(vif.drv_cb);
      if (vif.drv_cb.rst_ni !== 1'b1 || vif.drv_cb.rst_fell === 1'b1) begin
        abort(err);
        return;
      end
      if (vif.drv_cb.pready === 1'b1) break;
      waited++;
      if (waited >= timeout_cycles) begin
        $fatal(1, "APB transfer at 0x%04h: no pready in %0d cycles", addr, timeout_cycles);
      end
    end
    rdata = vif.drv_cb.prdata;
    err = vif.drv_cb.pslverr;
    last_edge = vif.drv_cb.edge_count;
    transfers++;
    drive_idle();
    done_time = $realtime;
  endtask

  local function void abort(output bit err);
    err = 1'b1;
    last_aborted = 1'b1;
    drive_idle();
    done_time = -1.0;
  endfunction
endclass
