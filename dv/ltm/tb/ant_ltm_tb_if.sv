// Port bundles of ant_ltm_top as the testbench classes see them.

interface ant_ltm_sys_if (
    input logic clk
);
  logic rst_n;
  longint unsigned cycle;
endinterface

interface ant_ltm_in_if (
    input logic clk
);
  logic tvalid;
  logic tready;
  logic [79:0] tdata;
  logic [7:0] tuser;
  logic tlast;
endinterface

interface ant_ltm_out_if (
    input logic clk
);
  logic tvalid;
  logic tready;
  logic [47:0] tdata;
  logic [8:0] tuser;
  logic tlast;
endinterface

interface ant_ltm_apb_if (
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
