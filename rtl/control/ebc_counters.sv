// Event counters

module ebc_counters #(
    parameter int unsigned NumStreams         = 4,
    parameter bit          BeamEnable         = 1'b1,
    parameter bit          SpectrometerEnable = 1'b1
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                    [                     15:0] addr_i,
    input  logic                                                clear_i,
    input  ebc_pkg::ingest_status_t                             ingest_status_i,
    input  ebc_pkg::stream_events_t [           NumStreams-1:0] stream_events_i,
    input  ebc_pkg::ecc_event_t     [ebc_pkg::NumRamGroups-1:0] ecc_i,
    input  ebc_pkg::link_events_t   [    ebc_pkg::NumLinks-1:0] link_events_i,
    input  ebc_pkg::beam_events_t   [           NumStreams-1:0] beam_events_i,
    input  logic                    [    ebc_pkg::NumLinks-1:0] beam_drop_i,
    output logic                                                hit_o,
    output logic                    [                     31:0] rdata_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned NodeCounters = 5;
  localparam int unsigned StreamCounters = 5;
  localparam int unsigned RamCounters = 2;
  localparam int unsigned RingStreamCounters = BeamEnable ? 3 : 0;
  localparam int unsigned LinkCounters = BeamEnable ? 11 : 0;
  localparam int unsigned StreamFirst = NodeCounters;
  localparam int unsigned RamFirst = StreamFirst + StreamCounters * NumStreams;
  localparam int unsigned RingStreamFirst = RamFirst + RamCounters * NumRamGroups;
  localparam int unsigned LinkFirst = RingStreamFirst + RingStreamCounters * NumStreams;
  localparam int unsigned SpecCounters = SpectrometerEnable ? 2 : 0;
  localparam int unsigned SpecFirst = LinkFirst + LinkCounters * NumLinks;
  localparam int unsigned NumCounters = SpecFirst + SpecCounters * NumStreams;
  localparam int unsigned RingCounters = RingStreamCounters * NumStreams;
  localparam int unsigned RingWidth = (SpecFirst > RingStreamFirst) ? SpecFirst - RingStreamFirst : 1;
  localparam logic [15:0] NodeBase = 16'h0100;
  localparam logic [15:0] StreamBase = 16'h0140;
  localparam logic [15:0] StreamStride = 16'h0020;
  localparam logic [15:0] RingStreamBase = 16'h0154;
  localparam logic [15:0] RamBase = 16'h0300;
  localparam logic [15:0] RamStride = 16'h0008;
  localparam logic [15:0] LinkBase = 16'h0400;
  localparam logic [15:0] LinkStride = 16'h0040;
  localparam logic [15:0] SpecBase = 16'h01C0;
  localparam logic [15:0] SpecStride = 16'h0008;
  localparam int unsigned TxFlitsOffset = 8;
  localparam int unsigned CyclesOffset = 9;

  // Address of counter k
  function automatic logic [15:0] counter_addr(int unsigned k);
    if (k < StreamFirst) begin
      return NodeBase + 16'(4 * k);
    end
    if (k < RamFirst) begin
      return StreamBase + StreamStride * 16'((k - StreamFirst) / StreamCounters)
             + 16'(4 * ((k - StreamFirst) % StreamCounters));
    end
    if (k < RingStreamFirst) begin
      return RamBase + RamStride * 16'((k - RamFirst) / RamCounters) + 16'(4 * ((k - RamFirst) % RamCounters));
    end
    if (k < LinkFirst) begin
      return RingStreamBase + StreamStride * 16'((k - RingStreamFirst) / RingStreamCounters)
             + 16'(4 * ((k - RingStreamFirst) % RingStreamCounters));
    end
    if (k < SpecFirst) begin
      return LinkBase + LinkStride * 16'((k - LinkFirst) / LinkCounters)
             + 16'(4 * ((k - LinkFirst) % LinkCounters));
    end
    return SpecBase + SpecStride * 16'((k - SpecFirst) / 2) + 16'(4 * ((k - SpecFirst) % 2));
  endfunction

  // Partner of a counter that clears with it, or the counter itself
  function automatic int unsigned clear_partner(int unsigned k);
    if (k >= LinkFirst && (k - LinkFirst) % LinkCounters == TxFlitsOffset) begin
      return k + 1;
    end
    if (k >= LinkFirst && (k - LinkFirst) % LinkCounters == CyclesOffset) begin
      return k - 1;
    end
    return k;
  endfunction

  logic [NumCounters-1:0][31:0] count_q;
  logic                         unused_locked;
  logic                         unused_ring;
  logic [  RingWidth-1:0]       ring_events;
  logic [NumCounters-1:0]       event_in;
  logic [NumCounters-1:0]       match;
  logic [NumCounters-1:0]       clear;

  // Gather the ring event pulses of the builds that have the ring
  if (BeamEnable) begin : gen_ring_events
    always_comb begin
      for (int s = 0; s < NumStreams; s++) begin
        ring_events[RingStreamCounters*s+0] = beam_events_i[s].blank;
        ring_events[RingStreamCounters*s+1] = beam_events_i[s].tag_miss;
        ring_events[RingStreamCounters*s+2] = beam_events_i[s].beam_sat;
      end
      for (int l = 0; l < NumLinks; l++) begin
        for (int cause = 0; cause < NumDropCauses; cause++) begin
          ring_events[RingCounters+LinkCounters*l+cause] = link_events_i[l].drop[cause];
        end
        ring_events[RingCounters+LinkCounters*l+6] = link_events_i[l].skip_sent;
        ring_events[RingCounters+LinkCounters*l+7] = link_events_i[l].generated;
        ring_events[RingCounters+LinkCounters*l+TxFlitsOffset] = link_events_i[l].tx_flit;
        ring_events[RingCounters+LinkCounters*l+CyclesOffset] = 1'b1;
        ring_events[RingCounters+LinkCounters*l+10] = beam_drop_i[l];
      end
    end
    assign unused_ring = 1'b0;
  end else begin : gen_no_ring_events
    assign ring_events = '0;
    assign unused_ring = ^{link_events_i, beam_events_i, beam_drop_i};
  end

  // Gather the event pulses, ring events on top
  always_comb begin
    event_in = NumCounters'({ring_events, RingStreamFirst'(0)});
    for (int s = 0; s < NumStreams; s++) begin
      if (SpectrometerEnable) begin
        event_in[SpecFirst+2*s+0] = stream_events_i[s].spec_dump;
        event_in[SpecFirst+2*s+1] = stream_events_i[s].spec_drop;
      end
    end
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

  // Clear the addressed counter, and the load pair together
  always_comb begin
    for (int unsigned k = 0; k < NumCounters; k++) begin
      clear[k] = clear_i && (match[k] || match[clear_partner(k)]);
    end
  end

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
