// Eburonia-BC shared types

package ebc_pkg;

  // Sizes fixed by the specification
  localparam int unsigned MaxStreams = 4;
  localparam int unsigned NumBeams = 10;
  localparam int unsigned CountWidth = 64;
  localparam int unsigned IndexWidth = 13;
  localparam int unsigned Log2NMin = 8;
  localparam int unsigned Log2NLimit = 13;
  localparam int unsigned SlotCycles = 7;
  localparam int unsigned SlotsPerPeriod = 4;

  // Ingest and time base
  localparam int unsigned IngestFifoDepth = 64;
  localparam int unsigned PlayoutDefault = 32;
  localparam int unsigned PlayoutMax = 48;
  localparam int unsigned LockWindow = 64;
  localparam int unsigned LossOfLockDefault = 256;

  // Model evaluator
  localparam int unsigned ModelStepLog2 = 6;
  localparam int unsigned DiffWidth = 48;
  localparam int unsigned DelayWidth = 56;
  localparam int unsigned DelayFracBits = 40;
  localparam int unsigned PhaseWidth = 32;

  // Resampler
  localparam int unsigned ResamplerLatency = 144;
  localparam int unsigned WindowSamples = 512;
  localparam int unsigned ResamplerTaps = 24;
  localparam int unsigned ResamplerPhases = 1024;
  localparam int unsigned JumpFlagOutputs = 24;
  localparam int signed DelayIntMin = -128;
  localparam int signed DelayIntMax = 127;

  // Channelizer
  localparam int unsigned PfbTaps = 8;
  localparam int unsigned PfbShift = 16;
  localparam int unsigned CoefWidth = 18;
  localparam int unsigned FftWidth = 18;
  localparam int unsigned RefillFrames = 7;

  // Channel stage, rows and chunks
  localparam int unsigned GainWidth = 16;
  localparam int unsigned GainShift8 = 18;
  localparam int unsigned GainShift4 = 22;
  localparam int unsigned RowSamples = 16;
  localparam int unsigned RowChannels = 14;
  localparam int unsigned ChunkRows = 32;
  localparam int unsigned ChunkSamples = 512;
  localparam int unsigned ChunkChannels = 448;

  // Output stream
  localparam int unsigned OutWidth = 512;
  localparam int unsigned OutFifoBeats = 256;
  localparam int unsigned AntennaBeatsC8 = 14;
  localparam int unsigned AntennaBeatsC4 = 7;

  // Ring link
  localparam int unsigned FlitWidth = 512;
  localparam int unsigned RingPayloadFlits = 32;
  localparam int unsigned RingPacketFlits = 33;
  localparam int unsigned BeamWidth = 18;
  localparam int unsigned NumLinks = 2;
  localparam int unsigned NumFlows = NumBeams * MaxStreams;

  // Ring timing in samples, a unit is ready at t + 2 Nmax + RingReadyMargin
  localparam int unsigned RingReadyMargin = 1024;
  localparam int unsigned DeadlineDefault = 12000;
  localparam int unsigned DeadlineCap = 15000;
  localparam int unsigned HopLimitDefault = 15;

  // Old bank of an arm kept until C + ReleaseLengths Nmax
  localparam int unsigned ReleaseLengths = 8;

  // Longest wait of a due unit from its deadline to the start of its job,
  // behind 40 received packets, 39 scan candidates and 8 queued jobs of 33
  // cycles. The delay limit keeps this wait before the release of the old bank.
  localparam int unsigned RingWaitCycles = 3000;
  localparam int unsigned RingWaitSamples = (RingWaitCycles * SlotsPerPeriod + SlotCycles - 1) /
      SlotCycles;

  // Keep the ready margin, the wait and the first row read of a unit due at
  // the largest deadline inside the skew buffer
  localparam int unsigned DeadlineRowMargin = RingReadyMargin + RingWaitSamples + 1;

  // Largest launch delay and deadline of a build
  function automatic int unsigned ring_delay_limit(int unsigned max_log2n, int unsigned skew_rows);
    int unsigned row_limit;
    int unsigned bank_limit;
    int unsigned limit;
    row_limit = RowSamples * skew_rows - DeadlineRowMargin;
    bank_limit = (ReleaseLengths - 2) * (1 << max_log2n) - (RingReadyMargin - ChunkSamples) -
        RingWaitSamples - 1;
    limit = DeadlineCap;
    if (row_limit < limit) limit = row_limit;
    if (bank_limit < limit) limit = bank_limit;
    return limit;
  endfunction

  // Scrubber step interval is 2^rate cycles, 0 stops it
  localparam int unsigned ScrubRateDefault = 10;

  // Ring queues
  localparam int unsigned RxQueuePackets = 4;
  localparam int unsigned TxQueueFlits = 128;

  // Fixed latencies between the ring units, in cycles
  localparam int unsigned SkewStatLatency = 2;
  localparam int unsigned SkewReadLatency = 4;
  localparam int unsigned BeamLaneLatency = 8;

  // Beam arithmetic
  localparam int unsigned BeamLanes = 14;
  localparam int unsigned BeamShift = 12;
  localparam int unsigned BeamOutShift8 = 10;
  localparam int unsigned BeamOutShift4 = 14;

  // APB
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [3:0] log2n_t;

  // Complex samples, real part in the low half
  typedef struct packed {
    logic signed [7:0] im;
    logic signed [7:0] re;
  } cplx8_t;

  typedef struct packed {
    logic signed [3:0] im;
    logic signed [3:0] re;
  } cplx4_t;

  typedef struct packed {
    logic signed [15:0] im;
    logic signed [15:0] re;
  } cplx16_t;

  typedef struct packed {
    logic signed [FftWidth-1:0] im;
    logic signed [FftWidth-1:0] re;
  } cplx18_t;

  // Per-sample flags
  typedef struct packed {
    logic delay;
    logic fill;
  } smp_flags_t;

  // Per-frame flags, also the low bits of the output header flags
  typedef struct packed {
    logic ecc;
    logic overflow;
    logic delay;
    logic fill;
    logic refill;
  } frame_flags_t;

  // One stream sample between units, index is the count modulo 8,192
  typedef struct packed {
    index_t     index;
    smp_flags_t flags;
    cplx16_t    data;
  } smp16_t;

  // One polyphase output or FFT sample with its frame sideband
  typedef struct packed {
    index_t       index;
    frame_flags_t flags;
    cplx18_t      data;
  } smp18_t;

  // One kept channel leaving the FFT, flags valid on every channel
  typedef struct packed {
    index_t       frame_index;
    logic [12:0]  channel;
    frame_flags_t flags;
    cplx18_t      data;
  } bin18_t;

  typedef enum logic {
    FmtC8 = 1'b0,
    FmtC4 = 1'b1
  } out_fmt_e;

  // One kept channel leaving the channel stage
  typedef struct packed {
    index_t       chunk_index;
    logic [3:0]   log2n;
    out_fmt_e     fmt;
    logic [15:0]  epoch;
    logic         chunk_first;
    logic         chunk_last;
    logic [12:0]  channel;
    frame_flags_t flags;
    logic         saturated;
    cplx8_t       c8;
    cplx4_t       c4;
  } chan_t;

  // Time base from the ingest, valid in the core domain
  typedef struct packed {
    logic   locked;
    logic   slot;
    count_t count;
  } timebase_t;

  // Four samples taken by the ingest in one slot
  typedef struct packed {
    logic                    fill;
    cplx8_t [MaxStreams-1:0] samples;
  } ingest_slot_t;

  // Model evaluator output for one step of one stream
  typedef struct packed {
    count_t                       start;
    logic signed [DelayWidth-1:0] delay;
    logic signed [DiffWidth-1:0]  delay_inc;
    logic [PhaseWidth-1:0]        phase;
    logic [PhaseWidth-1:0]        phase_inc;
  } model_step_t;

  typedef logic signed [DiffWidth-1:0] diff_t;

  // Settings bank of a stream
  typedef struct packed {
    logic        enable;
    log2n_t      log2n;
    out_fmt_e    out_fmt;
    logic        dither;
    logic        model_load;
    logic        gain_bank;
    logic [12:0] fft_scale;
    logic [15:0] epoch;
    diff_t [3:0] delay_diff;
    diff_t [3:0] phase_diff;
    logic        spec_enable;
    logic [15:0] spec_frames;
  } stream_cfg_t;

  // Active settings and the pending switch of a stream
  typedef struct packed {
    logic        pending;
    count_t      at;
    stream_cfg_t next;
    stream_cfg_t cur;
  } stream_sw_t;

  typedef enum logic [1:0] {
    RoleOff    = 2'd0,
    RoleHead   = 2'd1,
    RoleMiddle = 2'd2,
    RoleTail   = 2'd3
  } beam_role_e;

  typedef enum logic {
    DirEast = 1'b0,
    DirWest = 1'b1
  } ring_dir_e;

  // Settings bank of a beam
  typedef struct packed {
    beam_role_e                  role;
    ring_dir_e                   dir;
    out_fmt_e                    out_fmt;
    logic [15:0]                 epoch;
    logic [15:0]                 launch_delay;
    logic [15:0]                 deadline;
    logic [MaxStreams-1:0][31:0] phase_step;
    logic [MaxStreams-1:0][31:0] phase;
  } beam_cfg_t;

  typedef struct packed {
    logic      pending;
    count_t    at;
    beam_cfg_t next;
    beam_cfg_t cur;
  } beam_sw_t;

  // Ingest settings and status
  typedef struct packed {
    logic        relock;
    logic [5:0]  playout;
    logic [15:0] lol_limit;
  } ingest_cfg_t;

  typedef struct packed {
    logic locked;
    logic loss_of_lock;
    logic filled;
    logic stale;
    logic out_of_window;
    logic overflow;
  } ingest_status_t;

  // Per-stream event pulses, counted by the control block
  typedef struct packed {
    logic spec_drop;
    logic spec_dump;
    logic clamp;
    logic jump;
    logic fft_overflow;
    logic requant_sat;
    logic out_drop;
  } stream_events_t;

  // Indirect table access from the control block
  typedef enum logic [3:0] {
    TblGain          = 4'd0,
    TblResamplerCoef = 4'd1,
    TblPrototype     = 4'd2,
    TblBeam          = 4'd3
  } table_e;

  // Refuse a table write to a running or locked stream's static table or gain bank in use
  function automatic logic table_write_busy(
      table_e table_id, logic bank, logic [MaxStreams-1:0] streams, logic [MaxStreams-1:0] running,
      logic [MaxStreams-1:0] locked, logic [MaxStreams-1:0] active_gain_bank,
      logic [MaxStreams-1:0] shadow_gain_bank);
    logic busy;
    busy = 1'b0;
    for (int s = 0; s < MaxStreams; s++) begin
      if (streams[s]) begin
        if (table_id != TblGain && (running[s] || locked[s])) begin
          busy = 1'b1;
        end
        if (table_id == TblGain && bank == active_gain_bank[s] && (running[s] || locked[s])) begin
          busy = 1'b1;
        end
        if (table_id == TblGain && bank == shadow_gain_bank[s] && locked[s]) begin
          busy = 1'b1;
        end
      end
    end
    return busy;
  endfunction

  typedef struct packed {
    logic                  req;
    logic                  write;
    table_e                table_id;
    logic [MaxStreams-1:0] streams;
    logic                  bank;
    logic [15:0]           index;
    logic [31:0]           wdata;
  } tbl_req_t;

  typedef struct packed {
    logic        ack;
    logic        ded;
    logic [31:0] rdata;
  } tbl_rsp_t;

  // RAM groups for error counting and injection
  typedef enum logic [3:0] {
    RamWindow    = 4'd0,
    RamResCoef   = 4'd1,
    RamHistory   = 4'd2,
    RamPrototype = 4'd3,
    RamFftDelay  = 4'd4,
    RamReorder   = 4'd5,
    RamGain      = 4'd6,
    RamOutFifo   = 4'd7,
    RamSkew      = 4'd8,
    RamTxQueue   = 4'd9,
    RamSpectrum  = 4'd10
  } ram_group_e;

  localparam int unsigned NumRamGroups = 11;

  typedef struct packed {
    logic       enable;
    ram_group_e group;
    logic       double_bit;
    logic [9:0] bit_a;
    logic [9:0] bit_b;
  } ecc_inject_t;

  // Instance of a RAM within its group (stream or link, else 0)
  localparam int unsigned EccSourceWidth = $clog2(MaxStreams);

  typedef struct packed {
    logic                      sec;
    logic                      ded;
    logic [EccSourceWidth-1:0] source;
    logic [19:0]               addr;
  } ecc_event_t;

  typedef enum logic [3:0] {
    PktAntenna  = 4'd0,
    PktBeam     = 4'd1,
    PktSpectrum = 4'd2
  } pkt_kind_e;

  // Spectrometer
  localparam int unsigned SpecPowerWidth = 32;
  localparam int unsigned SpecCountWidth = 16;
  localparam int unsigned SpecMinSamples = 8192;
  localparam int unsigned SpecWordBits = 64;
  localparam int unsigned SpecWordsPerBeat = OutWidth / SpecWordBits;
  localparam int unsigned SpecBeatsFull = ChunkChannels / SpecWordsPerBeat;
  localparam int unsigned SpecFlagRamError = 4;
  localparam int unsigned SpecFlagShort = 5;

  // One accumulator word, also one word of a dump
  typedef struct packed {
    logic                      incomplete;
    logic [SpecCountWidth-1:0] saturations;
    logic [SpecPowerWidth-1:0] power;
  } spec_word_t;

  // Header fields of a dump, the same on every word of it but the chunk
  typedef struct packed {
    count_t      timestamp;
    log2n_t      log2n;
    logic [3:0]  chunk;
    logic [15:0] epoch;
    logic [7:0]  flags;
    logic [15:0] frames;
    logic [15:0] left_out;
  } spec_hdr_t;

  typedef struct packed {
    logic       chunk_first;
    logic       chunk_last;
    spec_hdr_t  header;
    spec_word_t word;
  } spec_out_t;

  // Output header beat, kind in the lowest bits
  typedef struct packed {
    logic [319:0] reserved;
    logic [31:0]  frames;
    logic [7:0]   payload_beats;
    logic [7:0]   contributors;
    logic [7:0]   flags;
    logic [7:0]   chunk;
    logic [15:0]  node;
    logic [15:0]  epoch;
    count_t       timestamp;
    logic [7:0]   log2n;
    logic [7:0]   beam;
    logic [7:0]   stream;
    logic [3:0]   format;
    pkt_kind_e    kind;
  } out_hdr_t;

  // Ring header flit, CRC-32 in the top word
  typedef enum logic [1:0] {
    RingData = 2'd0,
    RingSkip = 2'd1
  } ring_kind_e;

  typedef struct packed {
    logic [31:0]  crc;
    logic [319:0] reserved;
    logic [7:0]   hops;
    logic [7:0]   flags;
    logic [7:0]   contributors;
    logic [15:0]  stream_epoch;
    logic [15:0]  beam_epoch;
    logic [7:0]   chunk;
    logic [7:0]   log2n;
    count_t       timestamp;
    logic [7:0]   stream;
    logic [7:0]   beam;
    logic [7:0]   kind;
  } ring_hdr_t;

  typedef struct packed {
    logic                 valid;
    logic                 sop;
    logic [FlitWidth-1:0] data;
  } ring_flit_t;

  // Ring header flags, the RAM error flag and those beyond the frame flags
  localparam int unsigned RingFlagRamError = 4;
  localparam int unsigned RingFlagBlank = 5;
  localparam int unsigned RingFlagSaturated = 6;
  localparam int unsigned RingFlagSkip = 7;

  // One payload row of 14 partial sums
  typedef cplx18_t [BeamLanes-1:0] beam_row_t;
  typedef cplx8_t [BeamLanes-1:0] local_row_t;

  // Skew buffer row read, one per engine
  typedef struct packed {
    logic                          valid;
    logic [$clog2(MaxStreams)-1:0] stream;
    count_t                        count;
  } skew_rd_req_t;

  typedef struct packed {
    logic       valid;
    logic       ok;
    logic       ded;
    logic       tag_miss;
    local_row_t row;
  } skew_rd_rsp_t;

  // Local chunk state, looked up when a unit is decided
  typedef struct packed {
    logic [$clog2(MaxStreams)-1:0] stream;
    count_t                        timestamp;
  } skew_stat_req_t;

  typedef struct packed {
    logic         complete;
    frame_flags_t flags;
  } skew_stat_rsp_t;

  // One row into the beam lanes
  typedef struct packed {
    logic [$clog2(MaxStreams)-1:0] stream;
    log2n_t                        log2n;
    logic [7:0]                    chunk;
    logic [4:0]                    row;
    logic [31:0]                   phase;
    logic [31:0]                   step;
    logic                          local_ok;
    local_row_t                    local_row;
    logic                          up_valid;
    beam_row_t                     up_row;
  } lane_in_t;

  // Flit toward the tail output, with the beam's output format
  typedef struct packed {
    logic                 valid;
    logic                 sop;
    out_fmt_e             fmt;
    logic [FlitWidth-1:0] data;
  } tail_flit_t;

  // Reserved bit of a tail row flit, set on a row that the staging buffer lost
  localparam int unsigned TailRowLostBit = $bits(beam_row_t);

  // Ring drop causes, counted per link
  typedef enum logic [2:0] {
    DropCrc      = 3'd0,
    DropLate     = 3'd1,
    DropEarly    = 3'd2,
    DropMismatch = 3'd3,
    DropHops     = 3'd4,
    DropOverflow = 3'd5
  } ring_drop_e;

  localparam int unsigned NumDropCauses = 6;

  // Ring event pulses per link, counted by the control block. Blanked rows and
  // tag misses belong to the output link of the engine that read the row.
  typedef struct packed {
    logic [NumDropCauses-1:0] drop;
    logic                     skip_sent;
    logic                     generated;
    logic                     tx_flit;
    logic                     blank;
    logic                     tag_miss;
  } link_events_t;

  // Ring event pulses per stream
  typedef struct packed {
    logic blank;
    logic tag_miss;
    logic beam_sat;
  } beam_events_t;

  // Ring settings from the control block
  typedef struct packed {logic [7:0] hop_limit;} ring_cfg_t;

  // Advance a reflected CRC-32 over the low bits of a word, bit 0 first
  localparam logic [31:0] Crc32Poly = 32'hEDB8_8320;
  localparam logic [31:0] Crc32Init = 32'hFFFF_FFFF;

  function automatic logic [31:0] crc32_update(logic [31:0] crc, logic [FlitWidth-1:0] data,
                                               int unsigned bits);
    logic [31:0] state;
    state = crc;
    for (int unsigned bit_index = 0; bit_index < FlitWidth && bit_index < bits; bit_index++) begin
      state = (state >> 1) ^ ((state[0] ^ data[bit_index]) ? Crc32Poly : 32'h0);
    end
    return state;
  endfunction

  // CRC-32 of one flit as 32 parity masks over {state, flit}, one column per
  // input bit from crc32_update, which holds because the CRC is linear. Use
  // these in logic, because Yosys without ABC keeps the bitwise loop of
  // crc32_update as a path of over 200 gates per flit, and the masks as a
  // tree of 10.
  typedef logic [FlitWidth+31:0] crc_mask_t;
  typedef crc_mask_t [31:0] crc_masks_t;

  function automatic crc_masks_t crc_masks(int unsigned bits);
    crc_masks_t masks;
    crc_mask_t input_bit;
    logic [31:0] column;
    for (int index = 0; index < FlitWidth + 32; index++) begin
      input_bit = '0;
      input_bit[index] = 1'b1;
      column = crc32_update(input_bit[FlitWidth+:32], input_bit[FlitWidth-1:0], bits);
      for (int out = 0; out < 32; out++) begin
        masks[out][index] = column[out];
      end
    end
    return masks;
  endfunction

  function automatic logic [31:0] crc_apply(crc_masks_t masks, logic [31:0] state,
                                            logic [FlitWidth-1:0] data);
    logic [31:0] crc;
    for (int out = 0; out < 32; out++) begin
      crc[out] = ^(masks[out] &{state, data});
    end
    return crc;
  endfunction

  // Count of a sample from its low bits and a reference at or after it
  function automatic count_t expand_count(count_t ref_count, index_t low);
    index_t back;
    back = ref_count[IndexWidth-1:0] - low;
    return ref_count - count_t'(back);
  endfunction

  // Samples the resampler's tap line takes from its feed queue, out of the
  // wanted count (0 to 2) and the queue level
  function automatic logic [1:0] feed_pop(logic [1:0] want, int unsigned level);
    if (want == 2'd2 && level >= 2) begin
      return 2'd2;
    end
    if (want != 2'd0 && level != 0) begin
      return 2'd1;
    end
    return 2'd0;
  endfunction

  // Round half up and drop shift bits
  function automatic logic signed [63:0] round_shift(logic signed [63:0] value, int unsigned shift);
    if (shift == 0) begin
      return value;
    end
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  // Saturate symmetrically to width bits
  function automatic logic signed [63:0] sat_sym(logic signed [63:0] value, int unsigned width);
    logic signed [63:0] limit;
    limit = (64'sd1 <<< (width - 1)) - 64'sd1;
    if (value > limit) begin
      return limit;
    end
    if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

endpackage
