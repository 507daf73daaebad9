// RAM error event merge

module ebc_ecc_merge #(
    parameter int unsigned NumSources = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  ebc_pkg::ecc_event_t [NumSources-1:0] events_i,
    output ebc_pkg::ecc_event_t                  event_o
);

  `include "ebc_assert.svh"

  localparam int unsigned PendingWidth = 4;
  localparam int unsigned SumWidth = PendingWidth + 1;
  localparam logic [SumWidth-1:0] PendingMax = SumWidth'((1 << PendingWidth) - 1);
  localparam int unsigned SourceWidth = ebc_pkg::EccSourceWidth;

  logic                [PendingWidth-1:0] sec_pending_q;
  logic                [PendingWidth-1:0] ded_pending_q;
  logic                [            19:0] ded_addr_q;
  logic                [ SourceWidth-1:0] ded_source_q;
  logic                [    SumWidth-1:0] sec_total;
  logic                [    SumWidth-1:0] ded_total;
  logic                [    SumWidth-1:0] sec_left;
  logic                [    SumWidth-1:0] ded_left;
  logic                                   ded_now;
  logic                [            19:0] sec_addr;
  logic                [            19:0] ded_addr;
  logic                [ SourceWidth-1:0] sec_source;
  logic                [ SourceWidth-1:0] ded_source;
  ebc_pkg::ecc_event_t                    event_d;
  ebc_pkg::ecc_event_t                    event_q;

  // Count the events of this cycle, the lowest source gives the address
  always_comb begin
    sec_total  = SumWidth'(sec_pending_q);
    ded_total  = SumWidth'(ded_pending_q);
    ded_now    = 1'b0;
    sec_addr   = '0;
    ded_addr   = '0;
    sec_source = '0;
    ded_source = '0;
    for (int source = NumSources - 1; source >= 0; source--) begin
      sec_total += SumWidth'(events_i[source].sec);
      ded_total += SumWidth'(events_i[source].ded);
      if (events_i[source].sec) begin
        sec_addr   = events_i[source].addr;
        sec_source = SourceWidth'(source);
      end
      if (events_i[source].ded) begin
        ded_now    = 1'b1;
        ded_addr   = events_i[source].addr;
        ded_source = SourceWidth'(source);
      end
    end
  end

  // Pass one event of each kind per cycle and keep the rest
  assign event_d.sec = sec_total != '0;
  assign event_d.ded = ded_total != '0;
  assign event_d.addr = ded_now ? ded_addr : (ded_pending_q != '0) ? ded_addr_q : sec_addr;
  assign event_d.source = ded_now ? ded_source : (ded_pending_q != '0) ? ded_source_q : sec_source;

  assign sec_left = event_d.sec ? sec_total - 1'b1 : '0;
  assign ded_left = event_d.ded ? ded_total - 1'b1 : '0;

  // Register the merged event, because its source and its sink sit in other units
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  assign event_o = event_q;

  // Saturate the backlog, events beyond it are lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_pending_q <= '0;
      ded_pending_q <= '0;
      ded_addr_q <= '0;
      ded_source_q <= '0;
    end else begin
      sec_pending_q <= PendingWidth'((sec_left > PendingMax) ? PendingMax : sec_left);
      ded_pending_q <= PendingWidth'((ded_left > PendingMax) ? PendingMax : ded_left);
      if (ded_now) begin
        ded_addr_q   <= ded_addr;
        ded_source_q <= ded_source;
      end
    end
  end

  `EBC_ASSERT_INIT(sources_a, NumSources >= 1 && NumSources < (1 << PendingWidth))
  `EBC_ASSERT_INIT(source_width_a, NumSources <= (1 << SourceWidth))
  `EBC_ASSERT_KNOWN(event_known_a, {event_o.sec, event_o.ded}, clk_i, rst_ni)
  `EBC_COVER(backlog_c, sec_pending_q != '0 || ded_pending_q != '0, clk_i, rst_ni)

endmodule
