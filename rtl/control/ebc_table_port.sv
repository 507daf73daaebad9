// Table request sequencer

module ebc_table_port #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned BufferDepth = 4,
    parameter int unsigned TimeoutCycles = 64
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               write_i,
    input  logic                               read_i,
    input  ebc_pkg::table_e                    table_i,
    input  logic                               bank_i,
    input  logic              [          15:0] index_i,
    input  logic              [          31:0] wdata_i,
    input  logic              [NumStreams-1:0] streams_i,
    input  logic                               ram_ready_i,
    input  logic              [NumStreams-1:0] running_i,
    input  logic              [NumStreams-1:0] locked_i,
    input  logic              [NumStreams-1:0] active_gain_bank_i,
    input  logic              [NumStreams-1:0] shadow_gain_bank_i,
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

  localparam int unsigned TimerWidth = $clog2(TimeoutCycles + 1);

  typedef struct packed {
    table_e                table_id;
    logic                  bank;
    logic [15:0]           index;
    logic [31:0]           wdata;
    logic [NumStreams-1:0] streams;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

  typedef enum logic [1:0] {
    StIdle,
    StRequest,
    StGap
  } port_state_e;

  entry_t                                  push_entry;
  logic                                    write_busy;
  logic                                    push;
  logic                                    read_start;
  entry_t                                  head;
  logic                                    head_valid;
  logic                                    pop;
  logic                                    buffer_ready;
  logic                                    free;
  logic        [           NumStreams-1:0] first_write;
  logic                                    unused_ready;
  logic        [$clog2(BufferDepth+1)-1:0] level;

  port_state_e                             state_q;
  tbl_req_t                                req_q;
  logic        [           NumStreams-1:0] remain_q;
  logic                                    reading_q;
  logic        [           TimerWidth-1:0] timer_q;
  logic                                    timeout;
  logic                                    read_done_q;
  logic                                    read_timeout_q;
  logic                                    read_ded_q;
  logic        [                     31:0] read_data_q;
  logic                                    write_timeout_q;
  logic        [           NumStreams-1:0] next_stream;
  logic        [           NumStreams-1:0] first_read;

  // Take a request once the RAMs are ready and the buffer and the streams allow it
  assign write_busy = table_write_busy(
      table_i,
      bank_i,
      MaxStreams'(streams_i),
      MaxStreams'(running_i),
      MaxStreams'(locked_i),
      MaxStreams'(active_gain_bank_i),
      MaxStreams'(shadow_gain_bank_i)
  );
  assign push = write_i && ram_ready_i && !full_o && !write_busy;
  assign read_start = read_i && ram_ready_i && empty_o;

  // Buffer the posted writes
  assign push_entry = '{
          table_id: table_i,
          bank: bank_i,
          index: index_i,
          wdata: wdata_i,
          streams: streams_i
      };

  ebc_fifo_sync #(
      .Width(EntryWidth),
      .Depth(BufferDepth)
  ) u_buffer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (1'b0),
      .wr_valid_i(push),
      .wr_ready_o(buffer_ready),
      .wr_data_i (push_entry),
      .rd_valid_o(head_valid),
      .rd_ready_i(pop),
      .rd_data_o (head),
      .level_o   (level)
  );

  assign full_o = 32'(level) == BufferDepth;
  assign unused_ready = buffer_ready;
  assign free = state_q == StIdle || (state_q == StGap && remain_q == '0);
  assign empty_o = !head_valid && free;
  assign first_read = streams_i & (~streams_i + 1'b1);
  assign first_write = head.streams & (~head.streams + 1'b1);
  assign next_stream = remain_q & (~remain_q + 1'b1);
  assign timeout = req_q.req && !tbl_rsp_i.ack && 32'(timer_q) == TimeoutCycles - 1;
  assign pop = free && head_valid && !read_start;

  // Send one request per stream, dropping the request for a cycle after each answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      req_q <= '0;
      remain_q <= '0;
      reading_q <= 1'b0;
      timer_q <= '0;
      read_done_q <= 1'b0;
      read_timeout_q <= 1'b0;
      read_ded_q <= 1'b0;
      read_data_q <= '0;
      write_timeout_q <= 1'b0;
    end else begin
      read_done_q <= 1'b0;
      write_timeout_q <= 1'b0;
      timer_q <= '0;
      if (state_q == StRequest) begin
        timer_q <= timer_q + 1'b1;
        if (tbl_rsp_i.ack || timeout) begin
          state_q <= StGap;
          req_q.req <= 1'b0;
          req_q.streams <= '0;
          if (reading_q) begin
            read_done_q <= 1'b1;
            read_timeout_q <= !tbl_rsp_i.ack;
            read_ded_q <= tbl_rsp_i.ack && tbl_rsp_i.ded;
            read_data_q <= tbl_rsp_i.ack ? tbl_rsp_i.rdata : '0;
          end else begin
            write_timeout_q <= !tbl_rsp_i.ack;
          end
        end
      end else if (state_q == StGap && remain_q != '0) begin
        state_q <= StRequest;
        req_q.req <= 1'b1;
        req_q.streams <= MaxStreams'(next_stream);
        remain_q <= remain_q & ~next_stream;
      end else if (read_start) begin
        state_q <= StRequest;
        reading_q <= 1'b1;
        remain_q <= '0;
        req_q <= '{
            req: 1'b1,
            write: 1'b0,
            table_id: table_i,
            streams: MaxStreams'(first_read),
            bank: bank_i,
            index: index_i,
            wdata: '0
        };
      end else if (pop) begin
        state_q <= StRequest;
        reading_q <= 1'b0;
        remain_q <= head.streams & ~first_write;
        req_q <= '{
            req: 1'b1,
            write: 1'b1,
            table_id: head.table_id,
            streams: MaxStreams'(first_write),
            bank: head.bank,
            index: head.index,
            wdata: head.wdata
        };
      end else if (free) begin
        state_q   <= StIdle;
        reading_q <= 1'b0;
      end
    end
  end

  assign tbl_req_o = req_q;
  assign read_done_o = read_done_q;
  assign read_timeout_o = read_timeout_q;
  assign read_ded_o = read_ded_q;
  assign read_data_o = read_data_q;
  assign write_timeout_o = write_timeout_q;

  `EBC_ASSERT(OneRequest, !(write_i && read_i), clk_i, rst_ni)
  `EBC_ASSERT(HeldUntilAnswer,
              tbl_req_o.req && !tbl_rsp_i.ack && !timeout |=> tbl_req_o.req && $stable(tbl_req_o),
              clk_i, rst_ni)
  `EBC_ASSERT(AckNeedsRequest, tbl_rsp_i.ack |-> tbl_req_o.req, clk_i, rst_ni)
  `EBC_ASSERT(OneStream, tbl_req_o.req |-> $onehot(tbl_req_o.streams), clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(RequestKnown, tbl_req_o.req, clk_i, rst_ni)

endmodule
