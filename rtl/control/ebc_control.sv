// Control block

module ebc_control #(
    parameter int unsigned NumStreams         = 4,
    parameter int unsigned MaxLog2N           = 13,
    parameter int unsigned SkewRows           = 1024,
    parameter bit          BeamEnable         = 1'b1,
    parameter bit          SpectrometerEnable = 1'b1
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                psel_i,
    input  logic                                                penable_i,
    input  logic                                                pwrite_i,
    input  logic                    [                     15:0] paddr_i,
    input  logic                    [                     31:0] pwdata_i,
    input  logic                    [                      3:0] pstrb_i,
    input  logic                    [                      2:0] pprot_i,
    output logic                                                pready_o,
    output logic                    [                     31:0] prdata_o,
    output logic                                                pslverr_o,
    output logic                                                irq_o,
    input  ebc_pkg::timebase_t                                  time_i,
    input  logic                                                ram_ready_i,
    output ebc_pkg::ingest_cfg_t                                ingest_cfg_o,
    input  ebc_pkg::ingest_status_t                             ingest_status_i,
    output ebc_pkg::stream_sw_t     [           NumStreams-1:0] stream_sw_o,
    output ebc_pkg::beam_sw_t       [    ebc_pkg::NumBeams-1:0] beam_sw_o,
    output logic                    [                     15:0] node_id_o,
    output ebc_pkg::tbl_req_t                                   tbl_req_o,
    input  ebc_pkg::tbl_rsp_t                                   tbl_rsp_i,
    input  ebc_pkg::stream_events_t [           NumStreams-1:0] stream_events_i,
    input  ebc_pkg::ecc_event_t     [ebc_pkg::NumRamGroups-1:0] ecc_i,
    output ebc_pkg::ecc_inject_t                                inject_o,
    output logic                    [                      3:0] scrub_rate_o,
    output ebc_pkg::ring_cfg_t                                  ring_cfg_o,
    input  ebc_pkg::link_events_t   [    ebc_pkg::NumLinks-1:0] link_events_i,
    input  ebc_pkg::beam_events_t   [           NumStreams-1:0] beam_events_i,
    input  logic                    [    ebc_pkg::NumLinks-1:0] beam_drop_i
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned StatusBits = 12;
  localparam int unsigned NumTargets = MaxStreams + NumBeams;
  localparam int unsigned MaxLength = 2 ** MaxLog2N;
  localparam logic [16:0] GainEntries = 17'(7 * MaxLength / 8);
  localparam logic [16:0] ResamplerEntries = 17'(ResamplerPhases * ResamplerTaps);
  localparam logic [16:0] PrototypeEntries = 17'(8 * MaxLength);
  localparam logic [31:0] IdValue = 32'hebc0_0100;
  localparam logic [5:0] PlayoutLow = 6'd2;
  localparam logic [5:0] PlayoutLimit = 6'(PlayoutMax);
  localparam logic [NumStreams-1:0] AllStreams = '1;
  localparam int unsigned TableBuffer = 4;
  localparam int unsigned TableTimeout = 64;

  // Global register words
  localparam logic [5:0] WordId = 6'd0;
  localparam logic [5:0] WordNodeId = 6'd1;
  localparam logic [5:0] WordConfig = 6'd2;
  localparam logic [5:0] WordIngestCfg = 6'd3;
  localparam logic [5:0] WordRelock = 6'd4;
  localparam logic [5:0] WordStatus = 6'd5;
  localparam logic [5:0] WordIrqMask = 6'd6;
  localparam logic [5:0] WordLock = 6'd7;
  localparam logic [5:0] WordTimeLo = 6'd8;
  localparam logic [5:0] WordTimeHi = 6'd9;
  localparam logic [5:0] WordEccInject = 6'd10;
  localparam logic [5:0] WordEccCapture = 6'd11;
  localparam logic [5:0] WordRingCfg = 6'd12;
  localparam logic [5:0] WordScrubCfg = 6'd13;
  localparam logic [5:0] WordArmTargets = 6'd16;
  localparam logic [5:0] WordArmCountLo = 6'd17;
  localparam logic [5:0] WordArmCountHi = 6'd18;
  localparam logic [5:0] WordArmCmd = 6'd19;
  localparam logic [5:0] WordArmResult = 6'd20;
  localparam logic [5:0] WordArmPending = 6'd21;
  localparam logic [5:0] WordArmDraining = 6'd22;
  localparam logic [5:0] WordActiveBanks = 6'd23;

  // Table window words
  localparam logic [1:0] WordTblSel = 2'd0;
  localparam logic [1:0] WordTblIndex = 2'd1;
  localparam logic [1:0] WordTblData = 2'd2;

  typedef enum logic [1:0] {
    StIdle,
    StExec,
    StTable,
    StResp
  } apb_state_e;

  typedef struct packed {
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } apb_req_t;

  typedef struct packed {
    logic                      valid;
    logic [EccSourceWidth-1:0] source;
    logic [3:0]                group;
    logic [19:0]               addr;
  } ecc_capture_t;

  apb_state_e                    state_q;
  apb_state_e                    state_d;
  apb_req_t                      req_q;
  logic                          pslverr_q;
  logic                          pslverr_d;
  logic         [          31:0] prdata_q;
  logic         [          31:0] prdata_d;

  logic         [          15:0] node_id_q;
  logic         [           5:0] playout_q;
  logic         [          15:0] lol_limit_q;
  logic                          relock_q;
  logic         [StatusBits-1:0] status_q;
  logic         [StatusBits-1:0] irq_mask_q;
  logic                          irq_q;
  logic         [          31:0] time_hi_q;
  ecc_inject_t                   inject_q;
  ecc_capture_t                  capture_q;
  logic         [           8:0] tbl_sel_q;
  logic         [          15:0] tbl_index_q;
  logic         [           7:0] hop_limit_q;
  logic         [           3:0] scrub_rate_q;
  logic         [NumTargets-1:0] arm_targets_q;
  count_t                        arm_count_q;

  logic                          strobe_error;
  logic                          aligned;
  logic                          global_sel;
  logic                          table_sel;
  logic                          stream_sel;
  logic                          beam_sel;
  logic         [           5:0] global_word;
  logic         [           1:0] table_word;
  logic         [           2:0] stream_index;
  logic         [           3:0] beam_index;
  logic                          global_hit;
  logic                          table_hit;
  logic                          counter_hit;
  logic                          stream_hit;
  logic                          beam_hit;
  logic                          hit;
  logic                          is_tbl_data;
  logic                          is_arm_cmd;
  logic                          is_arm_result;
  logic                          is_relock;
  logic                          must_wait;
  logic                          access_error;
  logic                          commit;
  logic                          commit_write;
  logic         [          31:0] global_rdata;
  logic         [          31:0] table_rdata;
  logic         [          31:0] counter_rdata;
  logic         [          31:0] stream_rdata;
  logic         [          31:0] beam_rdata;
  logic         [          31:0] read_data;

  logic         [NumStreams-1:0] stream_hit_vec;
  logic         [NumStreams-1:0] stream_selected;
  logic         [NumStreams-1:0] stream_error_vec;
  logic         [          31:0] stream_rdata_vec  [NumStreams];
  logic         [NumStreams-1:0] stream_commit;
  stream_cfg_t  [NumStreams-1:0] stream_active;
  stream_cfg_t  [NumStreams-1:0] stream_shadow;
  logic         [NumStreams-1:0] stream_running;
  log2n_t       [NumStreams-1:0] log2n_active;
  log2n_t       [NumStreams-1:0] log2n_shadow;
  logic         [NumStreams-1:0] enable_active;
  logic         [NumStreams-1:0] enable_shadow;
  logic         [  NumBeams-1:0] beam_hit_vec;
  logic         [  NumBeams-1:0] beam_error_vec;
  logic         [  NumBeams-1:0] beam_addressed;
  logic                          unused_prot;

  logic                          arm_busy;
  logic         [           4:0] arm_result;
  logic                          arm_reject;
  logic                          arm_landed;
  logic                          relock_ok;
  logic                          cmd_valid;
  logic         [NumTargets-1:0] target_active;
  logic         [NumTargets-1:0] target_armed;
  logic         [NumTargets-1:0] target_draining;
  logic         [NumTargets-1:0] target_locked;
  logic         [NumTargets-1:0] target_release;
  count_t       [NumTargets-1:0] target_at;

  logic         [StatusBits-1:0] status_events;
  logic         [StatusBits-1:0] status_clear;
  logic                          ded_any;
  ecc_capture_t                  ded_capture;

  table_e                        tbl_id;
  logic         [MaxStreams-1:0] tbl_mask;
  logic                          tbl_bank;
  logic                          tbl_known;
  logic                          tbl_index_ok;
  logic                          tbl_mask_bad;
  logic                          tbl_write_busy;
  logic                          tbl_error;
  logic         [NumStreams-1:0] tbl_streams;
  logic                          tbl_push;
  logic                          tbl_read;
  logic                          tbl_full;
  logic                          tbl_empty;
  logic                          tbl_read_done;
  logic                          tbl_read_timeout;
  logic                          tbl_read_ded;
  logic         [          31:0] tbl_read_data;
  logic                          tbl_write_timeout;

  // Capture the setup phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (state_q == StIdle && psel_i) begin
      req_q.write <= pwrite_i;
      req_q.addr  <= paddr_i;
      req_q.wdata <= pwrite_i ? pwdata_i : '0;
      req_q.strb  <= pstrb_i;
    end
  end

  // Decode the captured address
  assign strobe_error = req_q.write && req_q.strb != 4'hf;
  assign aligned = req_q.addr[1:0] == 2'b00;
  assign global_sel = req_q.addr[15:8] == 8'h00;
  assign table_sel = req_q.addr[15:4] == 12'h020;
  assign stream_sel = req_q.addr[15:12] == 4'h1;
  assign beam_sel = req_q.addr[15:12] == 4'h2;
  assign global_word = req_q.addr[7:2];
  assign table_word = req_q.addr[3:2];
  assign stream_index = req_q.addr[11:9];
  assign beam_index = req_q.addr[11:8];

  // Select the addressed stream's and beam's bank
  always_comb begin
    stream_selected = '0;
    beam_addressed  = '0;
    for (int s = 0; s < NumStreams; s++) begin
      stream_selected[s] = stream_sel && 32'(stream_index) == s;
    end
    for (int b = 0; b < NumBeams; b++) begin
      beam_addressed[b] = beam_sel && 32'(beam_index) == b;
    end
  end

  assign global_hit = global_sel && (global_word <= WordScrubCfg ||
                                     (global_word >= WordArmTargets && global_word <= WordActiveBanks));
  assign table_hit = table_sel && table_word <= WordTblData;
  assign stream_hit = |(stream_selected & stream_hit_vec);
  assign beam_hit = BeamEnable && beam_sel && 32'(beam_index) < NumBeams && |beam_hit_vec;
  assign hit = aligned && (global_hit || table_hit || counter_hit || stream_hit || beam_hit);
  assign is_tbl_data = table_sel && table_word == WordTblData;
  assign is_arm_cmd = global_sel && req_q.write && global_word == WordArmCmd;
  assign is_arm_result = global_sel && !req_q.write && global_word == WordArmResult;
  assign is_relock = global_sel && req_q.write && global_word == WordRelock;

  // Hold the transfer while its resource is busy
  always_comb begin
    must_wait = 1'b0;
    if ((is_tbl_data || is_arm_cmd) && !ram_ready_i) begin
      must_wait = 1'b1;
    end
    if ((is_arm_cmd || is_arm_result || is_relock) && arm_busy) begin
      must_wait = 1'b1;
    end
    if (is_arm_cmd && !tbl_empty) begin
      must_wait = 1'b1;
    end
    if (is_tbl_data && req_q.write && tbl_full) begin
      must_wait = 1'b1;
    end
    if (is_tbl_data && !req_q.write && !tbl_empty) begin
      must_wait = 1'b1;
    end
  end

  // Check the table window
  assign tbl_id = table_e'(tbl_sel_q[3:0]);
  assign tbl_mask = tbl_sel_q[7:4];
  assign tbl_bank = tbl_sel_q[8];
  assign tbl_known = tbl_id == TblGain || tbl_id == TblResamplerCoef || tbl_id == TblPrototype;
  assign tbl_streams = tbl_mask[NumStreams-1:0];
  assign tbl_mask_bad = tbl_mask == '0 || (MaxStreams'(tbl_mask) & ~MaxStreams'(AllStreams)) != '0;

  always_comb begin
    unique case (tbl_id)
      TblGain: tbl_index_ok = 17'(tbl_index_q) < GainEntries;
      TblResamplerCoef: tbl_index_ok = 17'(tbl_index_q) < ResamplerEntries;
      default: tbl_index_ok = 17'(tbl_index_q) < PrototypeEntries;
    endcase
  end

  // Static tables need a stopped stream with no arm, gain banks follow the locks
  always_comb begin
    tbl_write_busy = 1'b0;
    for (int s = 0; s < NumStreams; s++) begin
      if (tbl_streams[s]) begin
        if (tbl_id != TblGain && (stream_running[s] || target_locked[s])) begin
          tbl_write_busy = 1'b1;
        end
        if (tbl_id == TblGain && tbl_bank == stream_active[s].gain_bank &&
            (stream_running[s] || target_locked[s])) begin
          tbl_write_busy = 1'b1;
        end
        if (tbl_id == TblGain && tbl_bank == stream_shadow[s].gain_bank && target_locked[s]) begin
          tbl_write_busy = 1'b1;
        end
      end
    end
  end

  assign tbl_error = !tbl_known || !tbl_index_ok || tbl_mask_bad || (req_q.write && tbl_write_busy);

  // Check the global registers
  always_comb begin
    access_error = 1'b0;
    if (global_sel && req_q.write) begin
      if (global_word == WordIngestCfg &&
          (req_q.wdata[5:0] < PlayoutLow || req_q.wdata[5:0] > PlayoutLimit)) begin
        access_error = 1'b1;
      end
      if (global_word == WordRelock && req_q.wdata[0] && !relock_ok) begin
        access_error = 1'b1;
      end
      if (global_word == WordArmCmd && req_q.wdata[1:0] == 2'b11) begin
        access_error = 1'b1;
      end
    end
    if (is_tbl_data && tbl_error) begin
      access_error = 1'b1;
    end
    // Every bank decodes the same offset, so only the addressed target's verdict counts
    if (stream_hit && |(stream_selected & stream_hit_vec & stream_error_vec)) begin
      access_error = 1'b1;
    end
    if (beam_hit && |(beam_addressed & beam_error_vec)) begin
      access_error = 1'b1;
    end
  end

  // Sequence the transfer
  always_comb begin
    state_d = state_q;
    pslverr_d = pslverr_q;
    prdata_d = prdata_q;
    commit = 1'b0;
    tbl_push = 1'b0;
    tbl_read = 1'b0;
    unique case (state_q)
      // Serve a transfer whose setup phase fell in reset as well
      StIdle: begin
        if (psel_i) begin
          state_d = StExec;
        end
      end
      StExec: begin
        prdata_d  = '0;
        pslverr_d = 1'b0;
        if (strobe_error || !hit) begin
          pslverr_d = 1'b1;
          state_d   = StResp;
        end else if (must_wait) begin
          state_d = StExec;
        end else if (access_error) begin
          pslverr_d = 1'b1;
          state_d   = StResp;
        end else if (is_tbl_data && req_q.write) begin
          tbl_push = 1'b1;
          state_d  = StResp;
        end else if (is_tbl_data) begin
          tbl_read = 1'b1;
          state_d  = StTable;
        end else begin
          commit   = 1'b1;
          prdata_d = req_q.write ? '0 : read_data;
          state_d  = StResp;
        end
      end
      StTable: begin
        if (tbl_read_done) begin
          prdata_d  = tbl_read_data;
          pslverr_d = tbl_read_ded || tbl_read_timeout;
          state_d   = StResp;
        end
      end
      StResp: begin
        state_d = StIdle;
      end
      default: begin
        state_d = StIdle;
      end
    endcase
  end

  assign commit_write = commit && req_q.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      state_q   <= state_d;
      pslverr_q <= pslverr_d;
      prdata_q  <= prdata_d;
    end
  end

  assign pready_o  = state_q == StResp;
  assign pslverr_o = pready_o && pslverr_q;
  assign prdata_o  = pready_o ? prdata_q : '0;

  // Posted table writes and table reads
  ebc_table_port #(
      .NumStreams   (NumStreams),
      .BufferDepth  (TableBuffer),
      .TimeoutCycles(TableTimeout)
  ) u_table_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (tbl_push),
      .read_i         (tbl_read),
      .table_i        (tbl_id),
      .bank_i         (tbl_bank),
      .index_i        (tbl_index_q),
      .wdata_i        (req_q.wdata),
      .streams_i      (tbl_streams),
      .full_o         (tbl_full),
      .empty_o        (tbl_empty),
      .read_done_o    (tbl_read_done),
      .read_timeout_o (tbl_read_timeout),
      .read_ded_o     (tbl_read_ded),
      .read_data_o    (tbl_read_data),
      .write_timeout_o(tbl_write_timeout),
      .tbl_req_o      (tbl_req_o),
      .tbl_rsp_i      (tbl_rsp_i)
  );

  // Read the global registers and the table window
  function automatic logic [31:0] target_word(logic [NumTargets-1:0] targets);
    return {6'd0, targets[NumTargets-1:MaxStreams], 12'd0, targets[MaxStreams-1:0]};
  endfunction

  always_comb begin
    global_rdata = '0;
    unique case (global_word)
      WordId: global_rdata = IdValue;
      WordNodeId: global_rdata[15:0] = node_id_q;
      WordConfig: begin
        global_rdata[2:0] = 3'(NumStreams);
        global_rdata[7:4] = 4'(MaxLog2N);
        global_rdata[8]   = BeamEnable;
        global_rdata[9]   = SpectrometerEnable;
      end
      WordIngestCfg: global_rdata = {lol_limit_q, 10'd0, playout_q};
      WordStatus: global_rdata[StatusBits-1:0] = status_q;
      WordIrqMask: global_rdata[StatusBits-1:0] = irq_mask_q;
      WordLock: global_rdata[1:0] = {ram_ready_i, time_i.locked};
      WordTimeLo: global_rdata = time_i.count[31:0];
      WordTimeHi: global_rdata = time_hi_q;
      WordEccInject: begin
        global_rdata[0] = inject_q.enable;
        global_rdata[4:1] = inject_q.group;
        global_rdata[5] = inject_q.double_bit;
        global_rdata[15:6] = inject_q.bit_a;
        global_rdata[25:16] = inject_q.bit_b;
      end
      WordEccCapture: begin
        global_rdata[31] = capture_q.valid;
        global_rdata[24+:EccSourceWidth] = capture_q.source;
        global_rdata[23:20] = capture_q.group;
        global_rdata[19:0] = capture_q.addr;
      end
      WordRingCfg: global_rdata[7:0] = hop_limit_q;
      WordScrubCfg: global_rdata[3:0] = scrub_rate_q;
      WordArmTargets: global_rdata = target_word(arm_targets_q);
      WordArmCountLo: global_rdata = arm_count_q[31:0];
      WordArmCountHi: global_rdata = arm_count_q[63:32];
      WordArmResult: global_rdata[4:0] = arm_result;
      WordArmPending: global_rdata = target_word(target_armed & ~target_draining);
      WordArmDraining: global_rdata = target_word(target_draining);
      WordActiveBanks: global_rdata = target_word(target_active);
      default: global_rdata = '0;
    endcase
  end

  always_comb begin
    table_rdata = '0;
    unique case (table_word)
      WordTblSel: table_rdata[8:0] = tbl_sel_q;
      WordTblIndex: table_rdata[15:0] = tbl_index_q;
      default: table_rdata = '0;
    endcase
  end

  always_comb begin
    stream_rdata = '0;
    for (int s = 0; s < NumStreams; s++) begin
      if (stream_selected[s]) begin
        stream_rdata = stream_rdata_vec[s];
      end
    end
  end

  always_comb begin
    read_data = '0;
    if (global_sel) begin
      read_data = global_rdata;
    end else if (table_sel) begin
      read_data = table_rdata;
    end else if (counter_hit) begin
      read_data = counter_rdata;
    end else if (stream_sel) begin
      read_data = stream_rdata;
    end else if (beam_sel) begin
      read_data = beam_rdata;
    end
  end

  // Write the global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_id_q <= '0;
      playout_q <= 6'(PlayoutDefault);
      lol_limit_q <= 16'(LossOfLockDefault);
      relock_q <= 1'b0;
      irq_mask_q <= '0;
      time_hi_q <= '0;
      inject_q <= '0;
      tbl_sel_q <= 9'h010;
      hop_limit_q <= 8'(HopLimitDefault);
      scrub_rate_q <= 4'(ScrubRateDefault);
      arm_targets_q <= '0;
      arm_count_q <= '0;
    end else begin
      relock_q <= 1'b0;
      if (commit && global_sel && !req_q.write && global_word == WordTimeLo) begin
        time_hi_q <= time_i.count[63:32];
      end
      if (commit_write && global_sel) begin
        unique case (global_word)
          WordNodeId: node_id_q <= req_q.wdata[15:0];
          WordIngestCfg: begin
            playout_q   <= req_q.wdata[5:0];
            lol_limit_q <= req_q.wdata[31:16];
          end
          WordRelock: relock_q <= req_q.wdata[0];
          WordIrqMask: irq_mask_q <= req_q.wdata[StatusBits-1:0];
          WordEccInject: begin
            inject_q.enable <= req_q.wdata[0];
            inject_q.group <= ram_group_e'(req_q.wdata[4:1]);
            inject_q.double_bit <= req_q.wdata[5];
            inject_q.bit_a <= req_q.wdata[15:6];
            inject_q.bit_b <= req_q.wdata[25:16];
          end
          WordRingCfg: hop_limit_q <= req_q.wdata[7:0];
          WordScrubCfg: scrub_rate_q <= req_q.wdata[3:0];
          WordArmTargets: arm_targets_q <= {req_q.wdata[25:16], req_q.wdata[3:0]};
          WordArmCountLo: arm_count_q[31:0] <= req_q.wdata;
          WordArmCountHi: arm_count_q[63:32] <= req_q.wdata;
          default: begin
          end
        endcase
      end
      if (commit_write && table_sel && table_word == WordTblSel) begin
        tbl_sel_q <= req_q.wdata[8:0];
      end
    end
  end

  // Step the table index after every accepted table access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_index_q <= '0;
    end else if (tbl_push || (state_q == StTable && tbl_read_done && !tbl_read_timeout)) begin
      tbl_index_q <= tbl_index_q + 1'b1;
    end else if (commit_write && table_sel && table_word == WordTblIndex) begin
      tbl_index_q <= req_q.wdata[15:0];
    end
  end

  // Collect the sticky status, an event in the clearing cycle stays set
  always_comb begin
    status_events = '0;
    status_events[0] = ingest_status_i.loss_of_lock;
    for (int g = 0; g < NumRamGroups; g++) begin
      status_events[1] = status_events[1] | ecc_i[g].sec;
      status_events[2] = status_events[2] | ecc_i[g].ded;
    end
    for (int s = 0; s < NumStreams; s++) begin
      status_events[3] = status_events[3] | stream_events_i[s].fft_overflow;
      status_events[4] = status_events[4] | stream_events_i[s].requant_sat;
      status_events[5] = status_events[5] | stream_events_i[s].out_drop |
          stream_events_i[s].spec_drop;
      status_events[6] = status_events[6] | stream_events_i[s].clamp;
      status_events[7] = status_events[7] | stream_events_i[s].jump;
    end
    status_events[8]  = ingest_status_i.overflow;
    status_events[9]  = arm_reject;
    status_events[10] = arm_landed;
    status_events[11] = tbl_write_timeout;
  end

  assign status_clear = (commit_write && global_sel && global_word == WordStatus)
                        ? req_q.wdata[StatusBits-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_events;
      irq_q <= |(status_q & irq_mask_q);
    end
  end

  assign irq_o = irq_q;

  // Capture the last double-bit error, the lowest group first
  always_comb begin
    ded_any = 1'b0;
    ded_capture = '0;
    for (int g = NumRamGroups - 1; g >= 0; g--) begin
      if (ecc_i[g].ded) begin
        ded_any = 1'b1;
        ded_capture.valid = 1'b1;
        ded_capture.source = ecc_i[g].source;
        ded_capture.group = 4'(g);
        ded_capture.addr = ecc_i[g].addr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
    end else if (ded_any) begin
      capture_q <= ded_capture;
    end else if (commit_write && global_sel && global_word == WordEccCapture) begin
      capture_q <= '0;
    end
  end

  // Drive the ingest, ring and injection settings
  assign unused_prot = ^pprot_i;
  assign ingest_cfg_o.relock = relock_q;
  assign ingest_cfg_o.playout = playout_q;
  assign ingest_cfg_o.lol_limit = lol_limit_q;
  assign node_id_o = node_id_q;
  assign inject_o = inject_q;
  assign scrub_rate_o = scrub_rate_q;
  assign ring_cfg_o.hop_limit = hop_limit_q;

  // Counters
  logic   [NumStreams-1:0] counter_pending;
  count_t [NumStreams-1:0] counter_at;
  logic   [NumStreams-1:0] counter_enable_cur;
  logic   [NumStreams-1:0] counter_enable_next;

  for (genvar s = 0; s < NumStreams; s++) begin : gen_counter_stream
    assign counter_pending[s]     = stream_sw_o[s].pending;
    assign counter_at[s]          = stream_sw_o[s].at;
    assign counter_enable_cur[s]  = stream_sw_o[s].cur.enable;
    assign counter_enable_next[s] = stream_sw_o[s].next.enable;
  end

  ebc_counters #(
      .NumStreams        (NumStreams),
      .BeamEnable        (BeamEnable),
      .SpectrometerEnable(SpectrometerEnable)
  ) u_counters (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .addr_i          (req_q.addr),
      .clear_i         (commit_write),
      .time_i          (time_i),
      .stream_pending_i(counter_pending),
      .stream_at_i     (counter_at),
      .enable_cur_i    (counter_enable_cur),
      .enable_next_i   (counter_enable_next),
      .arm_reject_i    (arm_reject),
      .ingest_status_i (ingest_status_i),
      .stream_events_i (stream_events_i),
      .ecc_i           (ecc_i),
      .link_events_i   (link_events_i),
      .beam_events_i   (beam_events_i),
      .beam_drop_i     (beam_drop_i),
      .hit_o           (counter_hit),
      .rdata_o         (counter_rdata)
  );

  // Commit engine
  assign cmd_valid = commit_write && global_sel && global_word == WordArmCmd && req_q.wdata[1:0] != '0;

  ebc_commit #(
      .NumStreams(NumStreams),
      .MaxLog2N  (MaxLog2N),
      .BeamEnable(BeamEnable)
  ) u_commit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_i),
      .cmd_valid_i    (cmd_valid),
      .cmd_cancel_i   (req_q.wdata[1]),
      .cmd_targets_i  (arm_targets_q),
      .cmd_count_i    (arm_count_q),
      .relock_i       (relock_q),
      .log2n_active_i (log2n_active),
      .log2n_shadow_i (log2n_shadow),
      .enable_active_i(enable_active),
      .enable_shadow_i(enable_shadow),
      .busy_o         (arm_busy),
      .result_o       (arm_result),
      .reject_o       (arm_reject),
      .landed_o       (arm_landed),
      .relock_ok_o    (relock_ok),
      .active_o       (target_active),
      .armed_o        (target_armed),
      .draining_o     (target_draining),
      .locked_o       (target_locked),
      .release_o      (target_release),
      .at_o           (target_at)
  );

  // Stream banks
  for (genvar s = 0; s < NumStreams; s++) begin : gen_stream
    assign stream_commit[s]  = commit && stream_selected[s];
    assign stream_running[s] = stream_active[s].enable;
    assign log2n_active[s]   = stream_active[s].log2n;
    assign log2n_shadow[s]   = stream_shadow[s].log2n;
    assign enable_active[s]  = stream_active[s].enable;
    assign enable_shadow[s]  = stream_shadow[s].enable;

    ebc_stream_bank #(
        .MaxLog2N          (MaxLog2N),
        .SpectrometerEnable(SpectrometerEnable)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .offset_i    (req_q.addr[8:2]),
        .write_i     (req_q.write),
        .wdata_i     (req_q.wdata),
        .commit_i    (stream_commit[s]),
        .active_i    (target_active[s]),
        .armed_i     (target_armed[s]),
        .draining_i  (target_draining[s]),
        .locked_i    (target_locked[s]),
        .release_i   (target_release[s]),
        .at_i        (target_at[s]),
        .hit_o       (stream_hit_vec[s]),
        .error_o     (stream_error_vec[s]),
        .rdata_o     (stream_rdata_vec[s]),
        .active_cfg_o(stream_active[s]),
        .shadow_cfg_o(stream_shadow[s]),
        .sw_o        (stream_sw_o[s])
    );
  end

  // Targets of streams outside the build are never armed
  if (NumStreams < MaxStreams) begin : gen_absent_streams
    logic unused_stream_targets;
    assign unused_stream_targets = ^{
      target_release[MaxStreams-1:NumStreams], target_at[MaxStreams-1:NumStreams]
    };
  end

  // Beam banks
  if (BeamEnable) begin : gen_beams
    logic [        31:0] beam_rdata_vec[NumBeams];
    logic [NumBeams-1:0] beam_commit;

    for (genvar b = 0; b < NumBeams; b++) begin : gen_beam
      assign beam_commit[b] = commit && beam_addressed[b];

      ebc_beam_bank #(
          .NumStreams(NumStreams),
          .MaxLog2N  (MaxLog2N),
          .SkewRows  (SkewRows)
      ) u_bank (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .offset_i  (req_q.addr[7:2]),
          .write_i   (req_q.write),
          .wdata_i   (req_q.wdata),
          .commit_i  (beam_commit[b]),
          .active_i  (target_active[MaxStreams+b]),
          .armed_i   (target_armed[MaxStreams+b]),
          .draining_i(target_draining[MaxStreams+b]),
          .locked_i  (target_locked[MaxStreams+b]),
          .release_i (target_release[MaxStreams+b]),
          .at_i      (target_at[MaxStreams+b]),
          .hit_o     (beam_hit_vec[b]),
          .error_o   (beam_error_vec[b]),
          .rdata_o   (beam_rdata_vec[b]),
          .sw_o      (beam_sw_o[b])
      );
    end

    always_comb begin
      beam_rdata = '0;
      for (int b = 0; b < NumBeams; b++) begin
        if (beam_addressed[b]) begin
          beam_rdata = beam_rdata_vec[b];
        end
      end
    end
  end else begin : gen_no_beams
    logic unused_beam_targets;
    assign unused_beam_targets = ^{
      target_release[NumTargets-1:MaxStreams], target_at[NumTargets-1:MaxStreams]
    };
    assign beam_hit_vec = '0;
    assign beam_error_vec = '0;
    assign beam_rdata = '0;
    assign beam_sw_o = '0;
  end

  // Protocol and handshake checks
  `EBC_ASSERT_INIT(StreamsInRange, NumStreams >= 1 && NumStreams <= MaxStreams)
  `EBC_ASSERT_INIT(LengthInRange, MaxLog2N >= Log2NMin && MaxLog2N <= Log2NLimit)
  `EBC_ASSERT(EnableNeedsSelect, penable_i |-> psel_i, clk_i, rst_ni)
  `EBC_ASSERT(AccessHeld, state_q != StIdle |-> psel_i && penable_i, clk_i, rst_ni)
  `EBC_ASSERT(
      AccessStable,
      state_q != StIdle |-> paddr_i == req_q.addr && pwrite_i == req_q.write && pstrb_i == req_q.strb && (!pwrite_i || pwdata_i == req_q.wdata),
      clk_i, rst_ni)
  `EBC_ASSERT(RelockAllowed, ingest_cfg_o.relock |-> $past(relock_ok), clk_i, rst_ni)
  `EBC_ASSERT(PlayoutInRange,
              ingest_cfg_o.playout >= PlayoutLow && ingest_cfg_o.playout <= PlayoutLimit, clk_i,
              rst_ni)
  `EBC_ASSERT(IrqFollowsStatus, irq_o == $past(|(status_q & irq_mask_q)), clk_i, rst_ni)
  `EBC_ASSERT(ArmNotDuringTable, cmd_valid |-> tbl_empty, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(ReadyKnown, pready_o, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(TableKnown, tbl_req_o, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(IrqKnown, irq_o, clk_i, rst_ni)

endmodule
