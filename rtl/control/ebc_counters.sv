// Event counters

module ebc_counters #(
    parameter int unsigned NumStreams = 4
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                    [                     15:0] addr_i,
    input  logic                                                clear_i,
    input  ebc_pkg::ingest_status_t                             ingest_status_i,
    input  ebc_pkg::stream_events_t [           NumStreams-1:0] stream_events_i,
    input  ebc_pkg::ecc_event_t     [ebc_pkg::NumRamGroups-1:0] ecc_i,
    output logic                                                hit_o,
    output logic                    [                     31:0] rdata_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned NodeCounters = 5;
  localparam int unsigned StreamCounters = 5;
  localparam int unsigned RamCounters = 2;
  localparam int unsigned StreamFirst = NodeCounters;
  localparam int unsigned RamFirst = StreamFirst + StreamCounters * NumStreams;
  localparam int unsigned NumCounters = RamFirst + RamCounters * NumRamGroups;
  localparam logic [15:0] NodeBase = 16'h0100;
  localparam logic [15:0] StreamBase = 16'h0140;
  localparam logic [15:0] StreamStride = 16'h0020;
  localparam logic [15:0] RamBase = 16'h0300;
  localparam logic [15:0] RamStride = 16'h0008;

  // Address of counter k
  function automatic logic [15:0] counter_addr(int unsigned k);
    if (k < StreamFirst) begin
      return NodeBase + 16'(4 * k);
    end
    if (k < RamFirst) begin
      return StreamBase + StreamStride * 16'((k - StreamFirst) / StreamCounters)
             + 16'(4 * ((k - StreamFirst) % StreamCounters));
    end
    return RamBase + RamStride * 16'((k - RamFirst) / RamCounters) + 16'(4 * ((k - RamFirst) % RamCounters));
  endfunction

  logic [NumCounters-1:0][31:0] count_q;
  logic                         unused_locked;
  logic [NumCounters-1:0]       event_in;
  logic [NumCounters-1:0]       match;
  logic [NumCounters-1:0]       clear;

  // Gather the event pulses
  always_comb begin
    event_in[0] = ingest_status_i.filled;
    event_in[1] = ingest_status_i.stale;
    event_in[2] = ingest_status_i.out_of_window;
    event_in[3] = ingest_status_i.overflow;
    event_in[4] = ingest_status_i.loss_of_lock;
    for (int s = 0; s < NumStreams; s++) begin
      event_in[StreamFirst+StreamCounters*s+0] = stream_events_i[s].clamp;
      event_in[StreamFirst+StreamCounters*s+1] = stream_events_i[s].jump;
      event_in[StreamFirst+StreamCounters*s+2] = stream_events_i[s].fft_overflow;
      event_in[StreamFirst+StreamCounters*s+3] = stream_events_i[s].requant_sat;
      event_in[StreamFirst+StreamCounters*s+4] = stream_events_i[s].out_drop;
    end
    for (int g = 0; g < NumRamGroups; g++) begin
      event_in[RamFirst+RamCounters*g+0] = ecc_i[g].sec;
      event_in[RamFirst+RamCounters*g+1] = ecc_i[g].ded;
    end
  end

  // Match the address
  always_comb begin
    rdata_o = '0;
    for (int unsigned k = 0; k < NumCounters; k++) begin
      match[k] = addr_i == counter_addr(k);
      if (match[k]) begin
        rdata_o = rdata_o | count_q[k];
      end
    end
  end

  assign hit_o = |match;
  assign unused_locked = ingest_status_i.locked;
  assign clear = clear_i ? match : '0;

  // Count with saturation, an event in the clearing cycle counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int k = 0; k < NumCounters; k++) begin
        if (clear[k]) begin
          count_q[k] <= 32'(event_in[k]);
        end else if (event_in[k] && count_q[k] != '1) begin
          count_q[k] <= count_q[k] + 1'b1;
        end
      end
    end
  end

  for (genvar k = 0; k < NumCounters; k++) begin : gen_check
    `EBC_ASSERT(NeverWraps, !clear[k] |=> count_q[k] >= $past(count_q[k]), clk_i, rst_ni)
  end

  `EBC_ASSERT(OneMatch, $onehot0(match), clk_i, rst_ni)

endmodule
