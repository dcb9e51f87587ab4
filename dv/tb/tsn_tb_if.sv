interface tsn_xgmii_if (
    input logic clk
);
  logic [63:0] d;
  logic [ 7:0] c;
endinterface

interface tsn_gmii_if (
    input logic clk
);
  logic [7:0] d;
  logic       en;
  logic       er;
endinterface

interface tsn_axil_if (
    input logic clk
);
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
endinterface

interface tsn_axis_if (
    input logic clk
);
  logic             tvalid;
  logic             tready;
  logic [   255:0]  tdata;
  logic [    31:0]  tkeep;
  logic             tlast;
  logic [   127:0]  tuser;
endinterface
