// Table window access

module ebc_control_table #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned MaxLog2N   = 13
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic              [           8:0] select_i,
    input  logic              [          15:0] index_i,
    input  logic                               write_i,
    input  logic              [          31:0] wdata_i,
    input  logic                               push_i,
    input  logic                               read_i,
    input  logic                               ram_ready_i,
    input  logic              [NumStreams-1:0] running_i,
    input  logic              [NumStreams-1:0] locked_i,
    input  logic              [NumStreams-1:0] active_gain_bank_i,
    input  logic              [NumStreams-1:0] shadow_gain_bank_i,
    output logic                               window_error_o,
    output logic                               error_o,
    output logic                               full_o,
    output logic                               empty_o,
    output logic                               read_done_o,
    output logic                               read_timeout_o,
    output logic                               read_ded_o,
    output logic              [          31:0] read_data_o,
    output logic                               write_timeout_o,
    output ebc_pkg::tbl_req_t                  tbl_req_o,
    input  ebc_pkg::tbl_rsp_t                  tbl_rsp_i
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned MaxLength = 2 ** MaxLog2N;
  localparam logic [16:0] GainEntries = 17'(7 * MaxLength / 8);
  localparam logic [16:0] ResamplerEntries = 17'(ResamplerPhases * ResamplerTaps);
  localparam logic [16:0] PrototypeEntries = 17'(8 * MaxLength);
  localparam logic [NumStreams-1:0] AllStreams = '1;
  localparam int unsigned TableBuffer = 4;
  localparam int unsigned TableTimeout = 64;

  table_e                  tbl_id;
  logic   [MaxStreams-1:0] tbl_mask;
  logic                    tbl_bank;
  logic                    tbl_known;
  logic                    tbl_index_ok;
  logic                    tbl_mask_bad;
  logic                    tbl_write_busy;
  logic   [NumStreams-1:0] tbl_streams;

  // Check the table window
  assign tbl_id = table_e'(select_i[3:0]);
  assign tbl_mask = select_i[7:4];
  assign tbl_bank = select_i[8];
  assign tbl_known = tbl_id == TblGain || tbl_id == TblResamplerCoef || tbl_id == TblPrototype;
  assign tbl_streams = tbl_mask[NumStreams-1:0];
  assign tbl_mask_bad = tbl_mask == '0 || (MaxStreams'(tbl_mask) & ~MaxStreams'(AllStreams)) != '0;

  always_comb begin
    unique case (tbl_id)
      TblGain: tbl_index_ok = 17'(index_i) < GainEntries;
      TblResamplerCoef: tbl_index_ok = 17'(index_i) < ResamplerEntries;
      default: tbl_index_ok = 17'(index_i) < PrototypeEntries;
    endcase
  end

  // Static tables need a stopped stream with no arm, gain banks follow the locks
  assign tbl_write_busy = table_write_busy(
      tbl_id,
      tbl_bank,
      MaxStreams'(tbl_streams),
      MaxStreams'(running_i),
      MaxStreams'(locked_i),
      MaxStreams'(active_gain_bank_i),
      MaxStreams'(shadow_gain_bank_i)
  );

  assign window_error_o = !tbl_known || !tbl_index_ok || tbl_mask_bad;
  assign error_o = window_error_o || (write_i && tbl_write_busy);

  // Post table writes and serve table reads. The port applies the RAM, buffer
  // and stream checks itself, so that no late input passes ebc_control on its
  // way to the port.
  ebc_table_port #(
      .NumStreams   (NumStreams),
      .BufferDepth  (TableBuffer),
      .TimeoutCycles(TableTimeout)
  ) u_table_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_i           (push_i),
      .read_i            (read_i),
      .table_i           (tbl_id),
      .bank_i            (tbl_bank),
      .index_i           (index_i),
      .wdata_i           (wdata_i),
      .streams_i         (tbl_streams),
      .ram_ready_i       (ram_ready_i),
      .running_i         (running_i),
      .locked_i          (locked_i),
      .active_gain_bank_i(active_gain_bank_i),
      .shadow_gain_bank_i(shadow_gain_bank_i),
      .full_o            (full_o),
      .empty_o           (empty_o),
      .read_done_o       (read_done_o),
      .read_timeout_o    (read_timeout_o),
      .read_ded_o        (read_ded_o),
      .read_data_o       (read_data_o),
      .write_timeout_o   (write_timeout_o),
      .tbl_req_o         (tbl_req_o),
      .tbl_rsp_i         (tbl_rsp_i)
  );

  `EBC_ASSERT_KNOWN(TableKnown, tbl_req_o, clk_i, rst_ni)

endmodule
