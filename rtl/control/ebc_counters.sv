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
    input  ebc_pkg::timebase_t                                  time_i,
    input  logic                    [           NumStreams-1:0] stream_pending_i,
    input  ebc_pkg::count_t         [           NumStreams-1:0] stream_at_i,
    input  logic                    [           NumStreams-1:0] enable_cur_i,
    input  logic                    [           NumStreams-1:0] enable_next_i,
    input  logic                                                arm_reject_i,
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

  localparam int unsigned CountBits = 32;

  // Lay out the counter indices, oldest registers first
  localparam int unsigned NodeCounters = 5;
  localparam int unsigned StreamCounters = 5;
  localparam int unsigned RamCounters = 2;
  localparam int unsigned RingStreamCounters = BeamEnable ? 3 : 0;
  localparam int unsigned LinkCounters = BeamEnable ? 13 : 0;
  localparam int unsigned SpecCounters = SpectrometerEnable ? 2 : 0;
  localparam int unsigned IngestKinds = 3;
  localparam int unsigned StreamFirst = NodeCounters;
  localparam int unsigned RamFirst = StreamFirst + StreamCounters * NumStreams;
  localparam int unsigned RingStreamFirst = RamFirst + RamCounters * NumRamGroups;
  localparam int unsigned LinkFirst = RingStreamFirst + RingStreamCounters * NumStreams;
  localparam int unsigned SpecFirst = LinkFirst + LinkCounters * NumLinks;
  localparam int unsigned ArmRejectIndex = SpecFirst + SpecCounters * NumStreams;
  localparam int unsigned StreamIngestFirst = ArmRejectIndex + 1;
  localparam int unsigned NumCounters = StreamIngestFirst + IngestKinds * NumStreams;
  localparam int unsigned RingCounters = RingStreamCounters * NumStreams;
  localparam int unsigned RingWidth = (SpecFirst > RingStreamFirst) ? SpecFirst - RingStreamFirst : 1;

  // Place the registers
  localparam logic [15:0] NodeBase = 16'h0100;
  localparam logic [15:0] ArmRejectAddr = 16'h0114;
  localparam logic [15:0] StreamBase = 16'h0140;
  localparam logic [15:0] StreamStride = 16'h0020;
  localparam logic [15:0] RingStreamBase = 16'h0154;
  localparam logic [15:0] RamBase = 16'h0300;
  localparam logic [15:0] RamStride = 16'h0008;
  localparam logic [15:0] StreamIngestBase = 16'h0380;
  localparam logic [15:0] StreamIngestStride = 16'h0010;
  localparam logic [15:0] LinkBase = 16'h0400;
  localparam logic [15:0] LinkStride = 16'h0040;
  localparam logic [15:0] SpecBase = 16'h01C0;
  localparam logic [15:0] SpecStride = 16'h0008;
  localparam int unsigned SkipSentOffset = 6;
  localparam int unsigned GeneratedOffset = 7;
  localparam int unsigned TxFlitsOffset = 8;
  localparam int unsigned CyclesOffset = 9;
  localparam int unsigned BeamOutDropOffset = 10;
  localparam int unsigned BlankOffset = 11;
  localparam int unsigned TagMissOffset = 12;

  function automatic logic [15:0] block_addr(logic [15:0] base, logic [15:0] stride,
                                             int unsigned first, int unsigned size, int unsigned k);
    return base + stride * 16'((k - first) / size) + 16'(4 * ((k - first) % size));
  endfunction

  // Map counter k to its address
  function automatic logic [15:0] counter_addr(int unsigned k);
    if (k < StreamFirst) begin
      return NodeBase + 16'(4 * k);
    end
    if (k < RamFirst) begin
      return block_addr(StreamBase, StreamStride, StreamFirst, StreamCounters, k);
    end
    if (k < RingStreamFirst) begin
      return block_addr(RamBase, RamStride, RamFirst, RamCounters, k);
    end
    if (k < LinkFirst) begin
      return block_addr(RingStreamBase, StreamStride, RingStreamFirst, RingStreamCounters, k);
    end
    if (k < SpecFirst) begin
      return block_addr(LinkBase, LinkStride, LinkFirst, LinkCounters, k);
    end
    if (k < ArmRejectIndex) begin
      return block_addr(SpecBase, SpecStride, SpecFirst, SpecCounters, k);
    end
    if (k == ArmRejectIndex) begin
      return ArmRejectAddr;
    end
    return block_addr(StreamIngestBase, StreamIngestStride, StreamIngestFirst, IngestKinds, k);
  endfunction

  // Pair TX_FLITS with CYCLES so that one write clears both
  function automatic int unsigned clear_partner(int unsigned k);
    if (k >= LinkFirst && k < SpecFirst && (k - LinkFirst) % LinkCounters == TxFlitsOffset) begin
      return k + 1;
    end
    if (k >= LinkFirst && k < SpecFirst && (k - LinkFirst) % LinkCounters == CyclesOffset) begin
      return k - 1;
    end
    return k;
  endfunction

  logic [NumCounters-1:0][CountBits-1:0] count_q;
  logic [  RingWidth-1:0]                ring_events;
  logic [NumCounters-1:0]                event_in;
  logic [NumCounters-1:0]                match;
  logic [           15:0]                addr_q;
  logic [  CountBits-1:0]                rdata;
  logic [NumCounters-1:0]                clear;
  logic                                  unused_ring;
  logic                                  unused_time;

  logic [IngestKinds-1:0]                ingest_events;
  logic [IngestKinds-1:0]                ingest_q;
  logic [IngestKinds-1:0]                ingest_late_q;
  logic [ NumStreams-1:0]                running;

  assign ingest_events = {
    ingest_status_i.out_of_window, ingest_status_i.stale, ingest_status_i.filled
  };

  // Delay the ingest events to meet the compare of T with each landing count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingest_q      <= '0;
      ingest_late_q <= '0;
    end else begin
      ingest_q      <= ingest_events;
      ingest_late_q <= ingest_q;
    end
  end

  // Pick the enable of the bank that holds count T
  for (genvar s = 0; s < NumStreams; s++) begin : g_running
    logic       compare_valid_unused;
    logic       use_next;
    logic [1:0] enables;

    ebc_count_cmp #(
        .PayloadWidth(2)
    ) u_cmp (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (1'b1),
        .count_i   (time_i.count),
        .pending_i (stream_pending_i[s]),
        .at_i      (stream_at_i[s]),
        .payload_i ({enable_next_i[s], enable_cur_i[s]}),
        .valid_o   (compare_valid_unused),
        .use_next_o(use_next),
        .payload_o (enables)
    );

    assign running[s] = use_next ? enables[1] : enables[0];
  end

  assign unused_time = ^{time_i.locked, time_i.slot, ingest_status_i.locked};

  // Gather the ring events of the builds that have the ring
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
        ring_events[RingCounters+LinkCounters*l+SkipSentOffset] = link_events_i[l].skip_sent;
        ring_events[RingCounters+LinkCounters*l+GeneratedOffset] = link_events_i[l].generated;
        ring_events[RingCounters+LinkCounters*l+TxFlitsOffset] = link_events_i[l].tx_flit;
        ring_events[RingCounters+LinkCounters*l+CyclesOffset] = 1'b1;
        ring_events[RingCounters+LinkCounters*l+BeamOutDropOffset] = beam_drop_i[l];
        ring_events[RingCounters+LinkCounters*l+BlankOffset] = link_events_i[l].blank;
        ring_events[RingCounters+LinkCounters*l+TagMissOffset] = link_events_i[l].tag_miss;
      end
    end
    assign unused_ring = 1'b0;
  end else begin : gen_no_ring_events
    assign ring_events = '0;
    assign unused_ring = ^{link_events_i, beam_events_i, beam_drop_i};
  end

  // Gather every event pulse
  always_comb begin
    event_in = NumCounters'({ring_events, RingStreamFirst'(0)});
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
      if (SpectrometerEnable) begin
        event_in[SpecFirst+SpecCounters*s+0] = stream_events_i[s].spec_dump;
        event_in[SpecFirst+SpecCounters*s+1] = stream_events_i[s].spec_drop;
      end
      for (int kind = 0; kind < IngestKinds; kind++) begin
        event_in[StreamIngestFirst+IngestKinds*s+kind] = ingest_late_q[kind] && running[s];
      end
    end
    for (int g = 0; g < NumRamGroups; g++) begin
      event_in[RamFirst+RamCounters*g+0] = ecc_i[g].sec;
      event_in[RamFirst+RamCounters*g+1] = ecc_i[g].ded;
    end
    event_in[ArmRejectIndex] = arm_reject_i;
  end

  // Hold the bus address, which is stable from the setup phase to PREADY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
    end else begin
      addr_q <= addr_i;
    end
  end

  // Decode the address and read
  always_comb begin
    rdata = '0;
    for (int unsigned k = 0; k < NumCounters; k++) begin
      match[k] = addr_q == counter_addr(k);
      if (match[k]) begin
        rdata = rdata | count_q[k];
      end
    end
  end

  assign hit_o   = |match;
  assign rdata_o = rdata;

  // Clear the addressed counter and its partner on a committed write
  always_comb begin
    for (int unsigned k = 0; k < NumCounters; k++) begin
      clear[k] = clear_i && (match[k] || match[clear_partner(k)]);
    end
  end

  // Count up to all ones, keeping an event of the clearing cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int k = 0; k < NumCounters; k++) begin
        if (clear[k]) begin
          count_q[k] <= CountBits'(event_in[k]);
        end else if (event_in[k] && count_q[k] != '1) begin
          count_q[k] <= count_q[k] + 1'b1;
        end
      end
    end
  end

  for (genvar k = 0; k < NumCounters; k++) begin : gen_check
    `EBC_ASSERT(NeverWraps, !clear[k] |=> count_q[k] >= $past(count_q[k]), clk_i, rst_ni)
    `EBC_ASSERT(
        StepsByOne,
        !clear[k] |=> count_q[k] == $past(count_q[k]) || count_q[k] == $past(count_q[k]) + 1'b1,
        clk_i, rst_ni)
  end

  `EBC_ASSERT(OneMatch, $onehot0(match), clk_i, rst_ni)
  `EBC_ASSERT_INIT(AddressesFit,
                   StreamIngestBase + StreamIngestStride * 16'(NumStreams) <= LinkBase)

endmodule
