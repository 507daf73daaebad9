// Ingest and time base

module ebc_ingest #(
    parameter int unsigned NumStreams = 4
) (
    input  logic                           clk_ingest_i,
    input  logic                           rst_ingest_ni,
    input  logic                           clk_core_i,
    input  logic                           rst_core_ni,
    input  logic                           ram_ready_i,
    input  logic                           s_axis_tvalid_i,
    output logic                           s_axis_tready_o,
    input  logic                    [63:0] s_axis_tdata_i,
    input  logic                    [63:0] s_axis_tuser_i,
    input  logic                           s_axis_tlast_i,
    input  ebc_pkg::ingest_cfg_t           cfg_i,
    output ebc_pkg::timebase_t             time_o,
    output ebc_pkg::ingest_slot_t          slot_o,
    output ebc_pkg::ingest_status_t        status_o
);

  `include "ebc_assert.svh"

  localparam int unsigned DataWidth = 64;
  localparam int unsigned DataDepth = ebc_pkg::IngestFifoDepth;
  localparam int unsigned PtrWidth = $clog2(DataDepth) + 1;
  localparam int unsigned EntryDepth = 32;
  localparam int unsigned EntryLevelWidth = $clog2(EntryDepth) + 1;

  // Count of a beat that does not follow the previous one, or starts a packet
  typedef struct packed {
    logic                start;
    logic [PtrWidth-1:0] tag;
    ebc_pkg::count_t     count;
  } entry_t;

  logic                         both_rst_n;
  logic                         write_rst_n;
  logic                         read_rst_n;

  logic                         data_wr_valid;
  logic                         data_wr_ready;
  logic   [      DataWidth-1:0] data_wr;
  logic   [       PtrWidth-1:0] data_wr_level;
  logic                         data_rd_valid;
  logic                         data_rd_ready;
  logic   [      DataWidth-1:0] data_rd;
  logic   [       PtrWidth-1:0] data_rd_level;

  logic                         entry_wr_valid;
  logic                         entry_wr_ready;
  entry_t                       entry_wr;
  logic   [EntryLevelWidth-1:0] entry_wr_level;
  logic                         entry_rd_valid;
  logic                         entry_rd_ready;
  entry_t                       entry_rd;
  logic   [EntryLevelWidth-1:0] entry_rd_level;

  logic                         overflow_toggle;
  logic                         drop_toggle;

  // Hold both sides of the crossing in reset while either domain is
  assign both_rst_n = rst_ingest_ni && rst_core_ni;

  ebc_sync_reset u_sync_rst_write (
      .clk_i (clk_ingest_i),
      .rst_ni(both_rst_n),
      .rst_no(write_rst_n)
  );

  ebc_sync_reset u_sync_rst_read (
      .clk_i (clk_core_i),
      .rst_ni(both_rst_n),
      .rst_no(read_rst_n)
  );

  ebc_ingest_write #(
      .DataWidth      (DataWidth),
      .PtrWidth       (PtrWidth),
      .EntryLevelWidth(EntryLevelWidth),
      .StartEntryLimit(EntryDepth / 2)
  ) u_write (
      .clk_i            (clk_ingest_i),
      .rst_ni           (write_rst_n),
      .ram_ready_i      (ram_ready_i),
      .s_axis_tvalid_i  (s_axis_tvalid_i),
      .s_axis_tready_o  (s_axis_tready_o),
      .s_axis_tdata_i   (s_axis_tdata_i),
      .s_axis_tuser_i   (s_axis_tuser_i),
      .s_axis_tlast_i   (s_axis_tlast_i),
      .data_valid_o     (data_wr_valid),
      .data_ready_i     (data_wr_ready),
      .data_o           (data_wr),
      .data_level_i     (data_wr_level),
      .entry_valid_o    (entry_wr_valid),
      .entry_ready_i    (entry_wr_ready),
      .entry_tag_o      (entry_wr.tag),
      .entry_count_o    (entry_wr.count),
      .entry_start_o    (entry_wr.start),
      .entry_level_i    (entry_wr_level),
      .overflow_toggle_o(overflow_toggle),
      .drop_toggle_o    (drop_toggle)
  );

  ebc_fifo_async #(
      .Width(DataWidth),
      .Depth(DataDepth)
  ) u_data_fifo (
      .wr_clk_i  (clk_ingest_i),
      .wr_rst_ni (write_rst_n),
      .wr_valid_i(data_wr_valid),
      .wr_ready_o(data_wr_ready),
      .wr_data_i (data_wr),
      .wr_level_o(data_wr_level),
      .rd_clk_i  (clk_core_i),
      .rd_rst_ni (read_rst_n),
      .rd_valid_o(data_rd_valid),
      .rd_ready_i(data_rd_ready),
      .rd_data_o (data_rd),
      .rd_level_o(data_rd_level)
  );

  ebc_fifo_async #(
      .Width($bits(entry_t)),
      .Depth(EntryDepth)
  ) u_entry_fifo (
      .wr_clk_i  (clk_ingest_i),
      .wr_rst_ni (write_rst_n),
      .wr_valid_i(entry_wr_valid),
      .wr_ready_o(entry_wr_ready),
      .wr_data_i (entry_wr),
      .wr_level_o(entry_wr_level),
      .rd_clk_i  (clk_core_i),
      .rd_rst_ni (read_rst_n),
      .rd_valid_o(entry_rd_valid),
      .rd_ready_i(entry_rd_ready),
      .rd_data_o (entry_rd),
      .rd_level_o(entry_rd_level)
  );

  ebc_ingest_read #(
      .NumStreams(NumStreams),
      .DataWidth (DataWidth),
      .PtrWidth  (PtrWidth)
  ) u_read (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_core_ni),
      .rd_rst_ni        (read_rst_n),
      .ram_ready_i      (ram_ready_i),
      .cfg_i            (cfg_i),
      .data_valid_i     (data_rd_valid),
      .data_ready_o     (data_rd_ready),
      .data_i           (data_rd),
      .data_level_i     (data_rd_level),
      .entry_valid_i    (entry_rd_valid),
      .entry_ready_o    (entry_rd_ready),
      .entry_tag_i      (entry_rd.tag),
      .entry_count_i    (entry_rd.count),
      .entry_start_i    (entry_rd.start),
      .overflow_toggle_i(overflow_toggle),
      .drop_toggle_i    (drop_toggle),
      .time_o           (time_o),
      .slot_o           (slot_o),
      .status_o         (status_o)
  );

  `EBC_ASSERT_INIT(depth_fits_ptr_a, (1 << (PtrWidth - 1)) == DataDepth)
  `EBC_ASSERT_INIT(streams_fit_a, (NumStreams >= 1) && (NumStreams <= ebc_pkg::MaxStreams))
  `EBC_ASSERT(entry_pairs_data_a, 8'(entry_rd_level) <= 8'(data_rd_level) + 8'd1, clk_core_i,
              read_rst_n)
  `EBC_ASSERT_KNOWN(tready_known_a, s_axis_tready_o, clk_ingest_i, write_rst_n)

endmodule
