// Testbench interfaces

interface ebc_tb_axis_in_if (
  input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [63:0] tuser;
  logic        tlast;
endinterface

interface ebc_tb_axis_out_if (
  input logic clk
);
  logic         rst_n;
  logic         tvalid;
  logic         tready;
  logic [511:0] tdata;
  logic         tlast;
endinterface

interface ebc_tb_apb_if (
  input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;
endinterface

interface ebc_tb_node_if (
  input logic clk_core,
  input logic clk_ingest
);
  logic         rst_core_n;
  logic         rst_ingest_n;

  // Ring outputs of the node, as seen before the links
  logic         east_valid;
  logic         east_sop;
  logic [511:0] east_data;
  logic         west_valid;
  logic         west_sop;
  logic [511:0] west_data;

  // Link knobs of the links leaving this node
  int unsigned  link_flip_percent;
  int unsigned  link_drop_percent;
  int unsigned  link_junk_percent;
endinterface
