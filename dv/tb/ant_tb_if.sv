// Port bundles of ant_top as seen by the testbench classes.

interface ant_sys_if (
    input logic clk
);
  logic rst_n;
  longint unsigned cycle;
  longint unsigned refine_cycles;  // cycles with a refine request of the motion search
  int unsigned vector_beats[64][64];  // beats into the denoiser by {mvy, mvx}
endinterface

interface ant_sensor_if (
    input logic clk
);
  logic tvalid;
  logic [47:0] tdata;
  logic [3:0] tuser;
  logic tlast;
endinterface

interface ant_out_if (
    input logic clk
);
  logic tvalid;
  logic tready;
  logic [79:0] tdata;
  logic [7:0] tuser;
  logic tlast;
endinterface

interface ant_axi_if (
    input logic clk
);
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
endinterface

interface ant_apb_if (
    input logic clk
);
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
endinterface

// Ports of ant_me that the testbench counts. The interface is bound to the module's ports, so
// a gate-level run of the unit's netlist binds it the same way.
interface ant_me_port_if (
    input logic clk,
    input logic me_rf_req_valid,
    input logic me_out_valid,
    input logic [12:0] me_out_mev,
    input logic tnr_pix_ready
);
endinterface
