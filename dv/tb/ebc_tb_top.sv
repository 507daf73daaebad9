// Top-level testbench harness

module ebc_tb_top #(
  parameter int unsigned NumNodes = 1,
  parameter int unsigned NumStreams = 4,
  parameter int unsigned MaxLog2N = 10,
  parameter int unsigned SkewRows = 1024
);
  import ebc_tb_pkg::*;

  localparam int unsigned CorePeriod = 16;
  localparam int unsigned IngestPeriod = 28;
  localparam int unsigned LinkLatency = 24;

  logic clk_core = 1'b0;
  logic clk_ingest = 1'b0;

  // Run the clocks at exactly 7:4
  always #(CorePeriod / 2) clk_core = ~clk_core;
  always #(IngestPeriod / 2) clk_ingest = ~clk_ingest;

  // Ring wires, node i east out to node i+1 west in
  logic         east_valid_o[NumNodes];
  logic         east_sop_o[NumNodes];
  logic [511:0] east_data_o[NumNodes];
  logic         west_valid_o[NumNodes];
  logic         west_sop_o[NumNodes];
  logic [511:0] west_data_o[NumNodes];
  logic         east_valid_i[NumNodes];
  logic         east_sop_i[NumNodes];
  logic [511:0] east_data_i[NumNodes];
  logic         west_valid_i[NumNodes];
  logic         west_sop_i[NumNodes];
  logic [511:0] west_data_i[NumNodes];

  virtual ebc_tb_node_if node_vifs[NumNodes];
  virtual ebc_tb_axis_in_if in_vifs[NumNodes];
  virtual ebc_tb_axis_out_if out_vifs[NumNodes];
  virtual ebc_tb_apb_if apb_vifs[NumNodes];

  for (genvar i = 0; i < NumNodes; i++) begin : g_node
    localparam int unsigned Next = (i + 1) % NumNodes;

    ebc_tb_node_if node_if (
      .clk_core  (clk_core),
      .clk_ingest(clk_ingest)
    );
    ebc_tb_axis_in_if in_if (.clk(clk_ingest));
    ebc_tb_axis_out_if out_if (.clk(clk_core));
    ebc_tb_apb_if apb_if (.clk(clk_core));

    ebc_top #(
      .NumStreams(NumStreams),
      .MaxLog2N  (MaxLog2N),
      .SkewRows  (SkewRows)
    ) u_dut (
      .clk_core_i       (clk_core),
      .rst_core_ni      (node_if.rst_core_n),
      .clk_ingest_i     (clk_ingest),
      .rst_ingest_ni    (node_if.rst_ingest_n),
      .s_axis_tvalid_i  (in_if.tvalid),
      .s_axis_tready_o  (in_if.tready),
      .s_axis_tdata_i   (in_if.tdata),
      .s_axis_tuser_i   (in_if.tuser),
      .s_axis_tlast_i   (in_if.tlast),
      .m_axis_tvalid_o  (out_if.tvalid),
      .m_axis_tready_i  (out_if.tready),
      .m_axis_tdata_o   (out_if.tdata),
      .m_axis_tlast_o   (out_if.tlast),
      .ring_east_valid_i(east_valid_i[i]),
      .ring_east_sop_i  (east_sop_i[i]),
      .ring_east_data_i (east_data_i[i]),
      .ring_west_valid_i(west_valid_i[i]),
      .ring_west_sop_i  (west_sop_i[i]),
      .ring_west_data_i (west_data_i[i]),
      .ring_east_valid_o(east_valid_o[i]),
      .ring_east_sop_o  (east_sop_o[i]),
      .ring_east_data_o (east_data_o[i]),
      .ring_west_valid_o(west_valid_o[i]),
      .ring_west_sop_o  (west_sop_o[i]),
      .ring_west_data_o (west_data_o[i]),
      .psel_i           (apb_if.psel),
      .penable_i        (apb_if.penable),
      .pwrite_i         (apb_if.pwrite),
      .paddr_i          (apb_if.paddr),
      .pwdata_i         (apb_if.pwdata),
      .pstrb_i          (apb_if.pstrb),
      .pprot_i          (apb_if.pprot),
      .pready_o         (apb_if.pready),
      .prdata_o         (apb_if.prdata),
      .pslverr_o        (apb_if.pslverr),
      .irq_o            (apb_if.irq)
    );

    assign out_if.rst_n = node_if.rst_core_n;
    assign node_if.east_valid = east_valid_o[i];
    assign node_if.east_sop = east_sop_o[i];
    assign node_if.east_data = east_data_o[i];
    assign node_if.west_valid = west_valid_o[i];
    assign node_if.west_sop = west_sop_o[i];
    assign node_if.west_data = west_data_o[i];

    // Links leaving this node
    ebc_tb_link_if link_east_if (.clk(clk_core));
    ebc_tb_link_if link_west_if (.clk(clk_core));

    ebc_tb_link #(
      .Latency(LinkLatency),
      .Seed   (2 * i + 1)
    ) u_link_east (
      .clk_i  (clk_core),
      .ctl    (link_east_if),
      .valid_i(east_valid_o[i]),
      .sop_i  (east_sop_o[i]),
      .data_i (east_data_o[i]),
      .valid_o(west_valid_i[Next]),
      .sop_o  (west_sop_i[Next]),
      .data_o (west_data_i[Next])
    );

    ebc_tb_link #(
      .Latency(LinkLatency + 3),
      .Seed   (2 * i + 2)
    ) u_link_west (
      .clk_i  (clk_core),
      .ctl    (link_west_if),
      .valid_i(west_valid_o[Next]),
      .sop_i  (west_sop_o[Next]),
      .data_i (west_data_o[Next]),
      .valid_o(east_valid_i[i]),
      .sop_o  (east_sop_i[i]),
      .data_o (east_data_i[i])
    );

    // The west link of node i runs from node i+1 to node i, so it leaves node i+1
    initial begin
      ebc_tb_ring_vifs::links[2*i] = link_east_if;
      ebc_tb_ring_vifs::links[2*Next+1] = link_west_if;
    end

    initial begin
      node_vifs[i] = node_if;
      in_vifs[i] = in_if;
      out_vifs[i] = out_if;
      apb_vifs[i] = apb_if;
    end
  end

  // Build the environments and run the test named on the command line
  initial begin
    string name;
    longint unsigned seed;
    longint unsigned count_base;
    ebc_tb_test test;
    if (!$value$plusargs("TEST=%s", name)) name = "top_basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    ebc_ref_pkg::ebc_ref_build::skew_rows = SkewRows;
    #1;
    test = new(name, seed, NumNodes, NumStreams, MaxLog2N);

    // Start the counts high so that the upper word of every count is used
    count_base = 64'h0000_0123_4567_0000 + (mix64(seed) & 64'hFFFF);
    void'($value$plusargs("COUNT_BASE=%d", count_base));
    for (int i = 0; i < NumNodes; i++) begin
      ebc_tb_env env;
      env = new(i, NumStreams, MaxLog2N, mix64(seed + 64'(i)), count_base - 64'(3 * i),
                node_vifs[i], in_vifs[i], out_vifs[i], apb_vifs[i]);
      test.add_env(env);
    end
    test.run();
    $finish;
  end
endmodule
