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

  localparam int unsigned NumTargets = MaxStreams + NumBeams;
  localparam int unsigned DelayLimit = ring_delay_limit(MaxLog2N, SkewRows);

  // Stream and beam bank words
  localparam logic [4:0] StreamWordCtrl = 5'd0;
  localparam logic [4:0] StreamWordSpecCfg = 5'd3;
  localparam logic [4:0] StreamWordLast = 5'd19;
  localparam logic [4:0] BeamWordLaunch = 5'd2;
  localparam logic [4:0] BeamWordDeadline = 5'd3;
  localparam logic [4:0] BeamWordPhaseFirst = 5'd4;
  localparam logic [4:0] BeamWordPhaseLast = 5'd11;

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

  apb_state_e                   state_q;
  apb_state_e                   state_d;
  apb_req_t                     req_q;
  logic                         pslverr_q;
  logic                         pslverr_d;
  logic        [          31:0] prdata_q;
  logic        [          31:0] prdata_d;
  logic        [           8:0] tbl_sel_q;
  logic        [          15:0] tbl_index_q;

  logic                         strobe_error;
  logic                         aligned;
  logic                         global_sel;
  logic                         table_sel;
  logic                         stream_sel;
  logic                         beam_sel;
  logic        [           5:0] global_word;
  logic        [           1:0] table_word;
  logic        [           2:0] stream_index;
  logic        [           3:0] beam_index;
  logic                         global_hit;
  logic                         global_error;
  logic                         table_hit;
  logic                         counter_hit;
  logic                         stream_hit;
  logic                         beam_hit;
  logic                         hit;
  logic                         is_tbl_data;
  logic                         is_arm_cmd;
  logic                         arm_wait;
  logic                         must_wait;
  logic                         access_error;
  logic                         commit;
  logic                         commit_write;
  logic        [          31:0] global_rdata;
  logic        [          31:0] table_rdata;
  logic        [          31:0] counter_rdata;
  logic        [          31:0] stream_rdata;
  logic        [          31:0] beam_rdata;
  logic        [          31:0] read_data;
  logic        [          31:0] unit_rdata;

  logic        [           4:0] bank_word;
  logic                         bank_half;
  logic                         stream_word_hit;
  logic                         stream_in_bank;
  logic                         log2n_bad;
  logic        [           1:0] phase_stream;
  logic                         beam_word_hit;
  logic                         delay_bad;
  logic                         relock_ok;
  logic                         landing_near;

  logic        [NumStreams-1:0] stream_selected;
  logic        [NumStreams-1:0] stream_error_vec;
  logic        [          31:0] stream_rdata_vec  [NumStreams];
  logic        [NumStreams-1:0] stream_write;
  stream_cfg_t [NumStreams-1:0] stream_active;
  stream_cfg_t [NumStreams-1:0] stream_shadow;
  logic        [NumStreams-1:0] stream_running;
  logic        [NumStreams-1:0] stream_locked;
  log2n_t      [NumStreams-1:0] log2n_active;
  log2n_t      [NumStreams-1:0] log2n_shadow;
  logic        [NumStreams-1:0] enable_active;
  logic        [NumStreams-1:0] enable_shadow;
  logic        [NumStreams-1:0] gain_bank_active;
  logic        [NumStreams-1:0] gain_bank_shadow;
  logic        [  NumBeams-1:0] beam_error_vec;
  logic        [  NumBeams-1:0] beam_addressed;
  logic                         unused_prot;

  logic        [NumTargets-1:0] arm_targets;
  count_t                       arm_count;
  logic                         arm_busy;
  logic        [           4:0] arm_result;
  logic                         arm_reject;
  logic                         arm_landed;
  logic                         engine_landed;
  logic                         cmd_valid;
  logic        [NumTargets-1:0] target_active;
  logic        [NumTargets-1:0] target_armed;
  logic        [NumTargets-1:0] target_draining;
  logic        [NumTargets-1:0] target_locked;
  logic        [NumTargets-1:0] target_release;
  count_t      [NumTargets-1:0] target_at;

  logic                         tbl_error;
  logic                         tbl_push;
  logic                         tbl_read;
  logic                         tbl_full;
  logic                         tbl_empty;
  logic                         tbl_read_done;
  logic                         tbl_read_timeout;
  logic                         tbl_read_ded;
  logic        [          31:0] tbl_read_data;
  logic                         tbl_write_timeout;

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

  // Decode the bank word, which is the same in every stream and every beam
  assign bank_word = req_q.addr[6:2];
  assign bank_half = req_q.addr[7];
  assign stream_in_bank = req_q.addr[8];
  assign stream_word_hit = stream_in_bank ? (bank_word <= StreamWordLast &&
                                             (SpectrometerEnable || bank_word != StreamWordSpecCfg)) :
      req_q.addr[7:2] == '0;
  assign phase_stream = 2'((bank_word - BeamWordPhaseFirst) >> 1);
  assign beam_word_hit = bank_word < BeamWordPhaseFirst ||
      (bank_word <= BeamWordPhaseLast && 32'(phase_stream) < NumStreams);

  assign table_hit = table_sel && table_word <= WordTblData;
  assign stream_hit = stream_selected != '0 && stream_word_hit;
  assign beam_hit = BeamEnable && beam_sel && 32'(beam_index) < NumBeams && beam_word_hit;

  // Refuse the active bank, a locked shadow and a value out of range
  assign log2n_bad = bank_word == StreamWordCtrl &&
      (req_q.wdata[4:1] < log2n_t'(Log2NMin) || req_q.wdata[4:1] > log2n_t'(MaxLog2N));
  assign delay_bad = (bank_word == BeamWordLaunch || bank_word == BeamWordDeadline) &&
      32'(req_q.wdata[15:0]) > DelayLimit;

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      stream_error_vec[s] = req_q.write && stream_in_bank &&
          (bank_half == target_active[s] || target_locked[s] || log2n_bad);
    end
    for (int b = 0; b < NumBeams; b++) begin
      beam_error_vec[b] = req_q.write &&
          (bank_half == target_active[MaxStreams+b] || target_locked[MaxStreams+b] || delay_bad);
    end
  end

  assign hit = aligned && (global_hit || table_hit || counter_hit || stream_hit || beam_hit);
  assign is_tbl_data = table_sel && table_word == WordTblData;

  // Hold the transfer while its resource is busy
  always_comb begin
    must_wait = 1'b0;
    if ((is_tbl_data || is_arm_cmd) && !ram_ready_i) begin
      must_wait = 1'b1;
    end
    if (arm_wait && arm_busy) begin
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

  // Check the access
  always_comb begin
    access_error = 1'b0;
    if (global_error) begin
      access_error = 1'b1;
    end
    if (is_tbl_data && tbl_error) begin
      access_error = 1'b1;
    end
    if (stream_hit && |(stream_selected & stream_error_vec)) begin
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
          prdata_d = req_q.write ? '0 : (read_data | unit_rdata);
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

  // Form the requests to the banks, counters, table port and commit engine
  // from registered terms only. Each of them applies its own late inputs (the
  // active bank, the locks, the RAM and buffer state, its own hit), because a
  // gate here between a submodule pin and another would take two partition
  // budgets. The assertions at the end compare every request with the
  // sequencer above.
  logic                  value_error;
  logic                  relock_request;
  logic                  exec_ok;
  logic [NumStreams-1:0] stream_free;
  logic                  counter_clear;
  logic                  table_write;
  logic                  table_read;
  logic                  tbl_window_error;

  assign global_error = value_error || (relock_request && !relock_ok);
  assign exec_ok = state_q == StExec && !strobe_error && aligned;

  // Write a stream bank word, which the bank refuses when active or locked
  for (genvar s = 0; s < NumStreams; s++) begin : gen_stream_write
    assign stream_write[s] = exec_ok && stream_selected[s] && stream_word_hit && req_q.write &&
        stream_in_bank && !log2n_bad;
    assign stream_free[s] = bank_half != target_active[s] && !target_locked[s];
  end

  // Clear the counter that the counters' own copy of the address names. The
  // counters sit apart from every other register in the map and no wait or
  // check applies to them, so any committed write stands for the clear.
  assign counter_clear = exec_ok && req_q.write;

  // Push or read the table data word
  assign table_write = exec_ok && is_tbl_data && req_q.write && !tbl_window_error;
  assign table_read = exec_ok && is_tbl_data && !req_q.write && !tbl_window_error;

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

  // Merge the words that the counters and banks drive from their own flops
  assign unit_rdata = counter_rdata | stream_rdata | beam_rdata;

  assign pready_o   = state_q == StResp;
  assign pslverr_o  = pready_o && pslverr_q;
  assign prdata_o   = pready_o ? prdata_q : '0;

  // Global registers, status and interrupt
  ebc_control_regs #(
      .NumStreams        (NumStreams),
      .MaxLog2N          (MaxLog2N),
      .BeamEnable        (BeamEnable),
      .SpectrometerEnable(SpectrometerEnable)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .select_i        (global_sel),
      .word_i          (global_word),
      .write_i         (req_q.write),
      .wdata_i         (req_q.wdata),
      .commit_i        (commit),
      .time_i          (time_i),
      .ram_ready_i     (ram_ready_i),
      .relock_ok_i     (relock_ok),
      .arm_result_i    (arm_result),
      .armed_i         (target_armed),
      .draining_i      (target_draining),
      .active_i        (target_active),
      .arm_reject_i    (arm_reject),
      .arm_landed_i    (arm_landed),
      .table_timeout_i (tbl_write_timeout),
      .ingest_status_i (ingest_status_i),
      .stream_events_i (stream_events_i),
      .ecc_i           (ecc_i),
      .beam_drop_i     (beam_drop_i),
      .hit_o           (global_hit),
      .error_o         (value_error),
      .arm_cmd_o       (is_arm_cmd),
      .arm_wait_o      (arm_wait),
      .relock_request_o(relock_request),
      .rdata_o         (global_rdata),
      .irq_o           (irq_o),
      .ingest_cfg_o    (ingest_cfg_o),
      .node_id_o       (node_id_o),
      .inject_o        (inject_o),
      .scrub_rate_o    (scrub_rate_o),
      .ring_cfg_o      (ring_cfg_o),
      .arm_targets_o   (arm_targets),
      .arm_count_o     (arm_count)
  );

  assign unused_prot = ^pprot_i;

  // Table window checks, posted table writes and table reads
  ebc_control_table #(
      .NumStreams(NumStreams),
      .MaxLog2N  (MaxLog2N)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .select_i          (tbl_sel_q),
      .index_i           (tbl_index_q),
      .write_i           (req_q.write),
      .wdata_i           (req_q.wdata),
      .push_i            (table_write),
      .read_i            (table_read),
      .ram_ready_i       (ram_ready_i),
      .running_i         (stream_running),
      .locked_i          (stream_locked),
      .active_gain_bank_i(gain_bank_active),
      .shadow_gain_bank_i(gain_bank_shadow),
      .window_error_o    (tbl_window_error),
      .error_o           (tbl_error),
      .full_o            (tbl_full),
      .empty_o           (tbl_empty),
      .read_done_o       (tbl_read_done),
      .read_timeout_o    (tbl_read_timeout),
      .read_ded_o        (tbl_read_ded),
      .read_data_o       (tbl_read_data),
      .write_timeout_o   (tbl_write_timeout),
      .tbl_req_o         (tbl_req_o),
      .tbl_rsp_i         (tbl_rsp_i)
  );

  // Read the table window and select the read data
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
      stream_rdata = stream_rdata | stream_rdata_vec[s];
    end
  end

  assign read_data = global_sel ? global_rdata : (table_sel ? table_rdata : '0);

  // Write the table window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_sel_q <= 9'h010;
    end else begin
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

  // Counters
  logic   [NumStreams-1:0] counter_pending;
  count_t [NumStreams-1:0] counter_at;
  logic   [NumStreams-1:0] counter_enable_cur;
  logic   [NumStreams-1:0] counter_enable_next;

  for (genvar s = 0; s < NumStreams; s++) begin : gen_counter_stream
    assign counter_pending[s]     = target_armed[s];
    assign counter_at[s]          = target_at[s];
    assign counter_enable_cur[s]  = enable_active[s];
    assign counter_enable_next[s] = enable_shadow[s];
  end

  ebc_counters #(
      .NumStreams        (NumStreams),
      .BeamEnable        (BeamEnable),
      .SpectrometerEnable(SpectrometerEnable)
  ) u_counters (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .addr_i          (paddr_i),
      .clear_i         (counter_clear),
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

  // Commit engine. The arm command word always hits, and the engine takes it
  // when the wait ends, so only the value check remains here.
  assign cmd_valid = exec_ok && is_arm_cmd && !value_error && req_q.wdata[1:0] != '0;

  ebc_commit #(
      .NumStreams(NumStreams),
      .MaxLog2N  (MaxLog2N),
      .BeamEnable(BeamEnable)
  ) u_commit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .cmd_valid_i   (cmd_valid),
      .cmd_cancel_i  (req_q.wdata[1]),
      .cmd_targets_i (arm_targets),
      .cmd_count_i   (arm_count),
      .ram_ready_i   (ram_ready_i),
      .table_empty_i (tbl_empty),
      .relock_i      (ingest_cfg_o.relock),
      .log2n_active_i(log2n_active),
      .log2n_shadow_i(log2n_shadow),
      .busy_o        (arm_busy),
      .result_o      (arm_result),
      .reject_o      (arm_reject),
      .landed_o      (engine_landed),
      .landing_near_o(landing_near),
      .active_o      (target_active),
      .armed_o       (target_armed),
      .draining_o    (target_draining),
      .locked_o      (target_locked),
      .release_o     (target_release),
      .at_o          (target_at)
  );

  // Set STATUS.arm_landed from the release itself, so that it shows in the
  // same cycle as the flipped banks and the copy. The engine's landed_o is the
  // same pulse a cycle later.
  assign arm_landed = |target_release;

  // Allow a relock only while every stream is stopped and no stream arm starts one
  assign relock_ok = enable_active == '0 && !landing_near &&
      (target_armed[NumStreams-1:0] & enable_shadow) == '0;

  // Stream banks
  for (genvar s = 0; s < NumStreams; s++) begin : gen_stream
    logic [31:0] cur_rdata;
    logic [31:0] next_rdata;
    logic [ 5:0] status;

    assign stream_running[s] = stream_active[s].enable;
    assign log2n_active[s] = stream_active[s].log2n;
    assign log2n_shadow[s] = stream_shadow[s].log2n;
    assign enable_active[s] = stream_active[s].enable;
    assign enable_shadow[s] = stream_shadow[s].enable;
    assign gain_bank_active[s] = stream_active[s].gain_bank;
    assign gain_bank_shadow[s] = stream_shadow[s].gain_bank;
    assign stream_locked[s] = target_locked[s];

    ebc_stream_bank #(
        .MaxLog2N          (MaxLog2N),
        .SpectrometerEnable(SpectrometerEnable)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .offset_i    (paddr_i[8:2]),
        .write_i     (stream_write[s]),
        .wdata_i     (req_q.wdata),
        .active_i    (target_active[s]),
        .locked_i    (target_locked[s]),
        .armed_i     (target_armed[s]),
        .draining_i  (target_draining[s]),
        .release_i   (target_release[s]),
        .cur_rdata_o (cur_rdata),
        .next_rdata_o(next_rdata),
        .cur_o       (stream_active[s]),
        .next_o      (stream_shadow[s])
    );

    // Read the status from the arm state and both enables
    assign status[0] = enable_active[s];
    assign status[1] = target_armed[s] && enable_shadow[s] && !enable_active[s];
    assign status[2] = target_armed[s] && !enable_shadow[s] && enable_active[s];
    assign status[3] = target_active[s];
    assign status[4] = target_armed[s] && !target_draining[s];
    assign status[5] = target_draining[s];

    // Map the bank address to the current or the next register
    assign stream_rdata_vec[s] = !stream_selected[s] ? '0 : !stream_in_bank ? 32'(status) :
        (bank_half == target_active[s]) ? cur_rdata : next_rdata;

    assign stream_sw_o[s].pending = target_armed[s];
    assign stream_sw_o[s].at = target_at[s];
    assign stream_sw_o[s].cur = stream_active[s];
    assign stream_sw_o[s].next = stream_shadow[s];
  end

  // Targets of streams outside the build are never armed
  if (NumStreams < MaxStreams) begin : gen_absent_streams
    logic unused_stream_targets;
    assign unused_stream_targets = ^{
      target_release[MaxStreams-1:NumStreams],
      target_at[MaxStreams-1:NumStreams],
      target_locked[MaxStreams-1:NumStreams]
    };
  end

  // Beam banks
  if (BeamEnable) begin : gen_beams
    logic      [        31:0] beam_rdata_vec[NumBeams];
    logic      [NumBeams-1:0] beam_write;
    beam_cfg_t [NumBeams-1:0] beam_cur;
    beam_cfg_t [NumBeams-1:0] beam_next;
    logic      [NumBeams-1:0] beam_free;

    for (genvar b = 0; b < NumBeams; b++) begin : gen_beam
      logic [31:0] cur_rdata;
      logic [31:0] next_rdata;

      // Write a beam bank word, which the bank refuses when active or locked
      assign beam_write[b] = exec_ok && beam_addressed[b] && beam_hit && req_q.write && !delay_bad;
      assign beam_free[b] = bank_half != target_active[MaxStreams+b] &&
          !target_locked[MaxStreams+b];

      ebc_beam_bank #(
          .NumStreams(NumStreams),
          .MaxLog2N  (MaxLog2N),
          .SkewRows  (SkewRows)
      ) u_bank (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .offset_i    (paddr_i[7:2]),
          .write_i     (beam_write[b]),
          .wdata_i     (req_q.wdata),
          .active_i    (target_active[MaxStreams+b]),
          .locked_i    (target_locked[MaxStreams+b]),
          .armed_i     (target_armed[MaxStreams+b]),
          .draining_i  (target_draining[MaxStreams+b]),
          .release_i   (target_release[MaxStreams+b]),
          .at_i        (target_at[MaxStreams+b][Log2NLimit-1:0]),
          .cur_rdata_o (cur_rdata),
          .next_rdata_o(next_rdata),
          .cur_o       (beam_cur[b]),
          .next_o      (beam_next[b])
      );

      // Map the bank address to the current or the next register
      assign beam_rdata_vec[b] = !beam_addressed[b] ? '0 :
          (bank_half == target_active[MaxStreams+b]) ? cur_rdata : next_rdata;

      assign beam_sw_o[b].pending = target_armed[MaxStreams+b];
      assign beam_sw_o[b].at = target_at[MaxStreams+b];
      assign beam_sw_o[b].cur = beam_cur[b];
      assign beam_sw_o[b].next = beam_next[b];
    end

    always_comb begin
      beam_rdata = '0;
      for (int b = 0; b < NumBeams; b++) begin
        beam_rdata = beam_rdata | beam_rdata_vec[b];
      end
    end

    `EBC_ASSERT(BeamWriteMatches, (beam_write & beam_free) == (commit_write ? beam_addressed : '0),
                clk_i, rst_ni)
  end else begin : gen_no_beams
    logic unused_beam_targets;
    assign unused_beam_targets = ^{
      target_release[NumTargets-1:MaxStreams],
      target_at[NumTargets-1:MaxStreams],
      target_locked[NumTargets-1:MaxStreams]
    };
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
  `EBC_ASSERT(
      StreamWriteMatches,
      (stream_write & stream_free) == (commit_write && stream_in_bank ? stream_selected : '0),
      clk_i, rst_ni)
  `EBC_ASSERT(ClearMatches, (counter_clear && counter_hit) == (commit_write && counter_hit), clk_i,
              rst_ni)
  `EBC_ASSERT(
      ArmMatches,
      (cmd_valid && ram_ready_i && tbl_empty && !arm_busy) == (commit_write && is_arm_cmd && req_q.wdata[1:0] != '0),
      clk_i, rst_ni)
  `EBC_ASSERT(TablePushMatches,
              (table_write && ram_ready_i && !tbl_full && !tbl_error) == tbl_push, clk_i, rst_ni)
  `EBC_ASSERT(TableReadMatches, (table_read && ram_ready_i && tbl_empty) == tbl_read, clk_i, rst_ni)
  `EBC_ASSERT(LandedFollowsRelease, engine_landed == $past(arm_landed), clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(ReadyKnown, pready_o, clk_i, rst_ni)

endmodule
