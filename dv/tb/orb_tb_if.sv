// Testbench interfaces

// Segmented stream, always eight segments wide
interface orb_stream_if (
    input logic clk,
    input longint cycle
);
  logic valid;
  logic ready;
  logic [1023:0] data;
  logic [7:0] sop;
  logic [7:0] eop;
  logic [31:0] empty;
  logic [7:0] err;
  logic [1:0] chan;

  clocking source_cb @(posedge clk);
    default input #1step output #0;
    input ready;
    input cycle;
    output valid, data, sop, eop, empty, err, chan;
  endclocking

  clocking sink_cb @(posedge clk);
    default input #1step output #0;
    input valid, data, sop, eop, empty, err, chan;
    input cycle;
    output ready;
  endclocking

  clocking monitor_cb @(posedge clk);
    default input #1step;
    input valid, ready, data, sop, eop, empty, err, chan;
    input cycle;
  endclocking
endinterface

// AXI4-Lite master side
interface orb_axil_if (
    input logic clk,
    input longint cycle
);
  logic awvalid;
  logic awready;
  logic [15:0] awaddr;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [15:0] araddr;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;

  clocking cb @(posedge clk);
    default input #1step output #0;
    input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp;
    input cycle;
    output awvalid, awaddr, awprot, wvalid, wdata, wstrb, bready, arvalid, araddr, arprot, rready;
  endclocking

  clocking monitor_cb @(posedge clk);
    default input #1step;
    input awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  endclocking
endinterface

// Clock, reset and interrupt
interface orb_sys_if (
    input logic clk,
    input longint cycle
);
  logic rst;
  logic irq;
  logic chan_mode = 1'b0;
  int bus_failures;
  int chan_failures;
  int etx_cuts;
  int irx_cuts;

  clocking cb @(posedge clk);
    default input #1step;
    input irq;
    input cycle;
  endclocking

  // Change reset at the falling edge, away from the sampling of bound assertions
  task automatic set_reset(bit value);
    @(negedge clk);
    rst = value;
  endtask
endinterface
