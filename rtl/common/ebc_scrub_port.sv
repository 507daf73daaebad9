// RAM scrub port

module ebc_scrub_port #(
    parameter  int unsigned DataWidth = 32,
    parameter  int unsigned Depth     = 1024,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 step_i,
    input  logic                 ready_i,
    input  logic                 user_req_i,
    input  logic                 user_we_i,
    input  logic [AddrWidth-1:0] user_addr_i,
    output logic                 read_o,
    output logic                 write_o,
    output logic [AddrWidth-1:0] addr_o,
    output logic [DataWidth-1:0] wdata_o,
    output logic                 check_o,
    input  logic [DataWidth-1:0] rdata_i,
    input  logic                 sec_i,
    input  logic                 ded_i
);

  `include "ebc_assert.svh"

  localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(Depth - 1);

  typedef enum logic [1:0] {
    ScrubIdle  = 2'd0,
    ScrubWait  = 2'd1,
    ScrubCheck = 2'd2,
    ScrubFix   = 2'd3
  } scrub_state_e;

  scrub_state_e                 state_q;
  scrub_state_e                 state_d;
  logic                         step_pending_q;
  logic         [AddrWidth-1:0] addr_q;
  logic         [DataWidth-1:0] fix_data_q;
  logic                         user_hit;
  logic                         done;

  // Watch user writes to the word in flight
  assign user_hit = user_req_i && user_we_i && user_addr_i == addr_q;

  // Read in a free cycle, then write back a corrected word in the next one
  always_comb begin
    state_d = state_q;
    read_o  = 1'b0;
    write_o = 1'b0;
    done    = 1'b0;
    unique case (state_q)
      ScrubIdle: begin
        if (step_i) begin
          state_d = ScrubWait;
        end
      end
      ScrubWait: begin
        if (ready_i && !user_req_i) begin
          read_o  = 1'b1;
          state_d = ScrubCheck;
        end
      end
      ScrubCheck: begin
        if (sec_i && !ded_i && !user_hit) begin
          state_d = ScrubFix;
        end else begin
          done = 1'b1;
        end
      end
      ScrubFix: begin
        // A user write after the read owns the word, so the stale fix is dropped
        if (user_hit) begin
          done = 1'b1;
        end else if (!user_req_i) begin
          write_o = 1'b1;
          done = 1'b1;
        end
      end
      default: begin
        state_d = ScrubIdle;
      end
    endcase
    if (done) begin
      state_d = (step_pending_q || step_i) ? ScrubWait : ScrubIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ScrubIdle;
      step_pending_q <= 1'b0;
      addr_q <= '0;
    end else begin
      state_q <= state_d;
      if (done) begin
        step_pending_q <= 1'b0;
        addr_q <= (addr_q == LastAddr) ? '0 : addr_q + 1'b1;
      end else if (step_i && state_q != ScrubIdle) begin
        step_pending_q <= 1'b1;
      end
    end
  end

  // Keep the corrected word for the write-back
  always_ff @(posedge clk_i) begin
    if (state_q == ScrubCheck) begin
      fix_data_q <= rdata_i;
    end
  end

  assign addr_o  = addr_q;
  assign wdata_o = fix_data_q;
  assign check_o = state_q == ScrubCheck;

  `EBC_ASSERT_KNOWN(step_known_a, step_i, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(read_busy_port_a, read_o && user_req_i, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(write_busy_port_a, write_o && user_req_i, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(read_not_ready_a, read_o && !ready_i, clk_i, rst_ni)
  `EBC_ASSERT(check_follows_read_a, read_o |=> check_o, clk_i, rst_ni)
  `EBC_ASSERT(addr_range_a, 32'(addr_q) < Depth, clk_i, rst_ni)
  `EBC_ASSERT(fix_needs_sec_a, state_q == ScrubCheck && state_d == ScrubFix |-> sec_i && !ded_i,
              clk_i, rst_ni)
  `EBC_COVER(fix_written_c, write_o, clk_i, rst_ni)
  `EBC_COVER(fix_dropped_c, state_q == ScrubFix && user_hit, clk_i, rst_ni)
  `EBC_COVER(fix_dropped_check_c, state_q == ScrubCheck && sec_i && user_hit, clk_i, rst_ni)
  `EBC_COVER(step_while_busy_c, step_i && step_pending_q, clk_i, rst_ni)

endmodule
