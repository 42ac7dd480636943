// APB MASTER
// Included inside a testbench module that declares clk, edge_count and errors, ahead of the DUT.

logic psel;
logic penable;
logic pwrite;
logic [15:0] paddr;
logic [31:0] pwdata;
logic [3:0] pstrb;
logic pready;
logic [31:0] prdata;
logic pslverr;

// One transfer. Requests change on the falling edge, the response is sampled on the falling edge
// before the completing rising edge, and done_edge is the number of that rising edge.
task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strobes, output logic [31:0] rdata, output bit error,
                            output longint unsigned done_edge);
  @(negedge clk);
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = write;
  paddr   = addr;
  pwdata  = wdata;
  pstrb   = strobes;
  @(negedge clk);
  penable = 1'b1;
  do @(negedge clk); while (!pready);
  rdata     = prdata;
  error     = pslverr;
  done_edge = edge_count + 1;
  @(negedge clk);
  psel    = 1'b0;
  penable = 1'b0;
  pwrite  = 1'b0;
endtask

task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                         input bit expect_error = 0);
  logic [31:0] rdata;
  bit error;
  longint unsigned done_edge;
  apb_transfer(1'b1, addr, data, 4'hf, rdata, error, done_edge);
  if (error !== expect_error) begin
    $display("ERROR: write 0x%04h = 0x%08h: pslverr %0d, expected %0d", addr, data, error,
             expect_error);
    errors++;
  end
endtask

task automatic apb_read(input logic [15:0] addr, output logic [31:0] data,
                        input bit expect_error = 0);
  bit error;
  longint unsigned done_edge;
  apb_transfer(1'b0, addr, 32'h0, 4'h0, data, error, done_edge);
  if (error !== expect_error) begin
    $display("ERROR: read 0x%04h: pslverr %0d, expected %0d", addr, error, expect_error);
    errors++;
  end
  if (error && data !== 32'h0) begin
    $display("ERROR: read 0x%04h with pslverr returned 0x%08h", addr, data);
    errors++;
  end
endtask

task automatic apb_expect(input logic [15:0] addr, input logic [31:0] expected);
  logic [31:0] data;
  apb_read(addr, data);
  if (data !== expected) begin
    $display("ERROR: read 0x%04h = 0x%08h, expected 0x%08h", addr, data, expected);
    errors++;
  end
endtask
